// Front end and analysis bank testbench

module tb_anly;
  import tbx_pkg::*;
  import tb_unit_pkg::*;

  localparam cfg_t CFG = CFG_BUILD;
  localparam int unsigned MAX_CYCLES = 8192;
  localparam int unsigned MAX_OUTPUTS = 4096;
  localparam int unsigned MAX_SEGMENTS = 16;
  localparam int unsigned MAX_POINTS = 512;
  localparam int unsigned RESET_CYCLES = 6;
  localparam int unsigned STIM_BITS = 302;
  localparam int unsigned EXPECT_BITS = 513;
  localparam int unsigned EVENT_BIT = 301;
  // Timing of the front end's own outputs, which the datapath chapter leaves open
  localparam int unsigned EVENT_LAG = 2;
  localparam int unsigned ESTIMATE_LAG = 3;
  localparam int unsigned FIRST_OUTPUT = 16;
  localparam int unsigned REPORT_LIMIT = 10;
  localparam int unsigned WATCHDOG_CYCLES = 40000;
  localparam int unsigned SWEEP_AMPLITUDE = 7000;
  localparam real FLATNESS_LIMIT_DB = 0.1;

  logic                                clk;
  logic                                rst_n = 1'b0;
  tick_t                               tick;
  fe_cfg_t                             fe_cfg;
  conv_word_t                          adc;
  logic        [SAMPLES_PER_CYCLE-1:0] adc_ovr;
  conv_word_t                          loopback;
  fe_out_t                             fe_out;
  fe_status_t                          status;
  logic                                ovr_event;
  anly_out_t                           anly_out;

  logic        [        STIM_BITS-1:0] stim_mem                [  MAX_CYCLES];
  logic        [      EXPECT_BITS-1:0] expect_mem              [ MAX_OUTPUTS];
  logic        [                 63:0] estimate_mem            [  MAX_CYCLES];
  anly_out_t                           seen_mem                [ MAX_OUTPUTS];

  int unsigned                         seg_count = 0;
  int unsigned                         seg_stim_base           [MAX_SEGMENTS];
  int unsigned                         seg_cycles              [MAX_SEGMENTS];
  int unsigned                         seg_expect_base         [MAX_SEGMENTS];
  int unsigned                         seg_outputs             [MAX_SEGMENTS];
  int unsigned                         seg_estimate_base       [MAX_SEGMENTS];
  string                               seg_name                [MAX_SEGMENTS];

  int unsigned                         point_count = 0;
  int unsigned                         point_segment           [  MAX_POINTS];
  int unsigned                         point_channel           [  MAX_POINTS];
  int unsigned                         point_first             [  MAX_POINTS];
  int unsigned                         point_measured          [  MAX_POINTS];
  int                                  point_offset_khz        [  MAX_POINTS];

  string                               vectors;
  int unsigned                         errors = 0;
  int unsigned                         outputs_checked = 0;
  int unsigned                         flags_checked = 0;
  int unsigned                         events_seen = 0;
  real                                 worst_flatness_db = 0.0;

  // Run the clock
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tbx_adcfe #(
      .CFG  (CFG),
      .req_t(fe_cfg_t),
      .rsp_t(fe_out_t)
  ) u_adcfe (
      .clk      (clk),
      .rst_n    (rst_n),
      .tick     (tick),
      .cfg      (fe_cfg),
      .adc      (adc),
      .adc_ovr  (adc_ovr),
      .loopback (loopback),
      .out      (fe_out),
      .status   (status),
      .ovr_event(ovr_event)
  );

  tbx_anly #(
      .CFG  (CFG),
      .req_t(fe_out_t),
      .rsp_t(anly_out_t)
  ) u_anly (
      .clk  (clk),
      .rst_n(rst_n),
      .tick (tick),
      .in   (fe_out),
      .out  (anly_out)
  );

  // Stop a run that hangs
  tb_watchdog #(
      .BENCH ("tb_anly"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail(""),
      .cycle ()
  );

  function automatic void report(string what);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR tb_anly: %s", what);
    end
  endfunction

  // Read the vector files
  task automatic load_vectors();
    int fd;
    int fields;
    int unsigned stim_base;
    int unsigned seg_length;
    int unsigned expect_base;
    int unsigned outputs;
    int unsigned estimate_base;
    string name;
    int unsigned segment;
    int unsigned channel;
    int unsigned first;
    int unsigned measured;
    int offset_khz;

    vectors = vector_folder("tb_anly");
    $readmemh({vectors, "/stim.hex"}, stim_mem);
    $readmemh({vectors, "/expect.hex"}, expect_mem);
    $readmemh({vectors, "/estimate.hex"}, estimate_mem);

    fd = open_vectors("tb_anly", {vectors, "/segments.txt"});
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(
          fd,
          "%d %d %d %d %d %s\n",
          stim_base,
          seg_length,
          expect_base,
          outputs,
          estimate_base,
          name
      );
      if (fields == 6) begin
        seg_stim_base[seg_count]     = stim_base;
        seg_cycles[seg_count]        = seg_length;
        seg_expect_base[seg_count]   = expect_base;
        seg_outputs[seg_count]       = outputs;
        seg_estimate_base[seg_count] = estimate_base;
        seg_name[seg_count]          = name;
        seg_count++;
      end
    end
    $fclose(fd);

    fd = open_vectors("tb_anly", {vectors, "/sweep.txt"});
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%d %d %d %d %d\n", segment, channel, first, measured, offset_khz);
      if (fields == 5) begin
        point_segment[point_count]    = segment;
        point_channel[point_count]    = channel;
        point_first[point_count]      = first;
        point_measured[point_count]   = measured;
        point_offset_khz[point_count] = offset_khz;
        point_count++;
      end
    end
    $fclose(fd);
    $display("tb_anly: %0d segments and %0d sweep points from %s", seg_count, point_count, vectors);
  endtask

  // Present one cycle of stimulus
  task automatic drive(int unsigned segment, int unsigned cycle);
    logic [STIM_BITS-1:0] row;
    row           = stim_mem[seg_stim_base[segment]+cycle];
    adc           = row[127:0];
    loopback      = row[255:128];
    adc_ovr       = row[259:256];
    fe_cfg        = fe_cfg_t'(row[300:260]);
    tick.count    = TIME_BITS'(SAMPLES_PER_CYCLE * cycle);
    tick.cs_first = (cycle % 2 == 0);
    tick.parity   = ((cycle / 2) % 2 == 1);
    tick.load     = 1'b0;
    tick.settled  = (cycle >= 2 * SETTLE_SAMPLES);
  endtask

  // Hold reset with junk on the ports, which must be ignored
  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      adc           = 'x;
      loopback      = 'x;
      adc_ovr       = '1;
      fe_cfg        = fe_cfg_t'({$urandom, $urandom});
      tick.count    = '0;
      tick.cs_first = 1'b1;
      tick.parity   = 1'b0;
      tick.load     = 1'b0;
      tick.settled  = 1'b0;
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Compare the outputs seen in one cycle
  task automatic check(int unsigned segment, int unsigned cycle);
    int unsigned channel_sample;
    int output_index;
    logic [EXPECT_BITS-1:0] want;
    logic want_flag;
    logic want_event;
    logic [63:0] want_estimate;
    cplx_t want_chan;
    cplx_t got_chan;
    int got_re;
    int got_im;
    int want_re;
    int want_im;
    string where;

    channel_sample = cycle / 2;
    output_index = int'(channel_sample) - int'(LAT_ANLY);
    where = $sformatf("%s cycle %0d", seg_name[segment], cycle);

    if (output_index >= int'(FIRST_OUTPUT) && output_index < int'(seg_outputs[segment])) begin
      want = expect_mem[seg_expect_base[segment]+output_index];
      want_flag = want[EXPECT_BITS-1];
      for (int chan = 0; chan < CHANNELS; chan++) begin
        want_chan = want[2*SAMPLE_BITS*chan+:2*SAMPLE_BITS];
        got_chan  = anly_out.chan[chan];
        if (got_chan !== want_chan) begin
          got_re  = int'(got_chan.re);
          got_im  = int'(got_chan.im);
          want_re = int'(want_chan.re);
          want_im = int'(want_chan.im);
          report($sformatf(
                 "%s output %0d channel %0d: got %0d %0d, want %0d %0d",
                 where,
                 output_index,
                 chan,
                 got_re,
                 got_im,
                 want_re,
                 want_im
                 ));
        end
      end
      if (anly_out.ovr !== want_flag) begin
        report($sformatf(
               "%s output %0d: flag %b, want %b", where, output_index, anly_out.ovr, want_flag));
      end
      if (cycle % 2 == 0) begin
        seen_mem[output_index] = anly_out;
        outputs_checked++;
        flags_checked += int'(want_flag);
      end
    end else if (output_index < int'(FIRST_OUTPUT) && anly_out.ovr !== 1'b0) begin
      report($sformatf("%s: flag %b before the first output", where, anly_out.ovr));
    end

    want_event = 1'b0;
    if (cycle >= EVENT_LAG) begin
      want_event = stim_mem[seg_stim_base[segment]+cycle-EVENT_LAG][EVENT_BIT];
    end
    if (ovr_event !== want_event) begin
      report($sformatf("%s: over-range event %b, want %b", where, ovr_event, want_event));
    end
    events_seen += int'(ovr_event === 1'b1);

    want_estimate = '0;
    if (channel_sample >= ESTIMATE_LAG) begin
      want_estimate = estimate_mem[seg_estimate_base[segment]+channel_sample-ESTIMATE_LAG];
    end
    if ({status.dc_im, status.dc_re} !== want_estimate) begin
      report($sformatf(
             "%s: estimate %0d %0d, want %0d %0d",
             where,
             status.dc_re,
             status.dc_im,
             $signed(
                 want_estimate[31:0]
             ),
             $signed(
                 want_estimate[63:32]
             )
             ));
    end
  endtask

  // Flatness of the channel response over the swept tone offsets
  task automatic measure_flatness(int unsigned segment);
    real level_db;
    real magnitude;
    real re;
    real im;
    real lowest_db[CHANNELS];
    real highest_db[CHANNELS];
    int lowest_khz[CHANNELS];
    int highest_khz[CHANNELS];
    bit measured[CHANNELS];
    int unsigned chan;
    anly_out_t seen;

    measured = '{default: 1'b0};
    for (int point = 0; point < int'(point_count); point++) begin
      if (point_segment[point] == segment) begin
        chan = point_channel[point];
        magnitude = 0.0;
        for (int index = 0; index < int'(point_measured[point]); index++) begin
          seen = seen_mem[point_first[point]+index];
          re   = real'(seen.chan[chan].re);
          im   = real'(seen.chan[chan].im);
          magnitude += $sqrt(re * re + im * im);
        end
        magnitude /= real'(point_measured[point]);
        level_db = 20.0 * $log10(magnitude / real'(SWEEP_AMPLITUDE));
        if (!measured[chan] || level_db < lowest_db[chan]) begin
          lowest_db[chan]  = level_db;
          lowest_khz[chan] = point_offset_khz[point];
        end
        if (!measured[chan] || level_db > highest_db[chan]) begin
          highest_db[chan]  = level_db;
          highest_khz[chan] = point_offset_khz[point];
        end
        measured[chan] = 1'b1;
      end
    end
    for (int index = 0; index < CHANNELS; index++) begin
      if (measured[index]) begin
        $display(
            "tb_anly: channel %0d from %.4f dB at %.1f MHz to %.4f dB at %.1f MHz, flatness %.4f dB",
            index, lowest_db[index], real'(lowest_khz[index]) / 1000.0, highest_db[index],
            real'(highest_khz[index]) / 1000.0, highest_db[index] - lowest_db[index]);
        if (highest_db[index] - lowest_db[index] > worst_flatness_db) begin
          worst_flatness_db = highest_db[index] - lowest_db[index];
        end
      end
    end
  endtask

  // Run every segment from reset
  initial begin
    int unsigned errors_at_start;

    load_vectors();
    for (int unsigned segment = 0; segment < seg_count; segment++) begin
      errors_at_start = errors;
      reset_dut();
      for (int unsigned cycle = 0; cycle < seg_cycles[segment]; cycle++) begin
        drive(segment, cycle);
        check(segment, cycle);
        @(negedge clk);
      end
      $display("tb_anly: segment %s done, %0d cycles, %0d outputs checked, %0d errors",
               seg_name[segment], seg_cycles[segment], outputs_checked, errors - errors_at_start);
      measure_flatness(segment);
    end

    $display("tb_anly: %0d outputs checked, %0d of them flagged, %0d over-range events",
             outputs_checked, flags_checked, events_seen);
    $display("tb_anly: measured flatness over +/-84 MHz %.4f dB (limit %.1f dB)",
             worst_flatness_db, FLATNESS_LIMIT_DB);
    if (worst_flatness_db > FLATNESS_LIMIT_DB) begin
      report("flatness above the limit");
    end
    if (worst_flatness_db == 0.0) begin
      report("no flatness sweep was measured");
    end
    if (errors != 0) begin
      $fatal(1, "tb_anly: %0d errors", errors);
    end
    $display("PASS tb_anly");
    $finish;
  end

endmodule

// Channel sum and synthesis bank testbench

module tb_synth;
  import tbx_pkg::*;
  import tb_unit_pkg::*;

  localparam cfg_t CFG = CFG_BUILD;
  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned LANES = TONES / 2;
  localparam int unsigned MAX_INDICES = 512;
  localparam int unsigned MAX_LOAD_CYCLES = 1024;
  localparam int unsigned FFT_VECTORS = 200;
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned SETTLE_CYCLES = 2 * SETTLE_SAMPLES;
  localparam int unsigned WATCHDOG_CYCLES = 2 * MAX_INDICES + MAX_LOAD_CYCLES + 1000;
  localparam int unsigned CSUM_CHAN_LAG = LAT_TONE + LAT_CSUM;
  localparam int unsigned CSUM_CLIP_LAG = CSUM_CHAN_LAG + 1;
  localparam int unsigned HEADROOM_LAG = CSUM_CHAN_LAG - 1;
  localparam int unsigned DAC_LAG = LAT_TONE + LAT_CSUM + LAT_SYNTH;
  localparam int unsigned SYNTH_CLIP_LAG = DAC_LAG + 1;
  localparam int unsigned LOOPBACK_CYCLES = 2;

  typedef lane_value_t [LANES-1:0] lanes_t;

  logic clk;
  logic rst_n;
  tick_t tick;
  logic [HEADROOM_BITS-1:0] headroom;
  lanes_t lane_values;
  csum_out_t csum_out;
  synth_out_t synth_out;

  string vectors;
  string bank_dir;
  int unsigned index_count;
  int unsigned csum_clip_total;
  int unsigned synth_clip_total;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned fft_done = 0;
  int unsigned load_cycles;
  int unsigned load_csum_total;
  int unsigned load_synth_total;

  logic [2*LANE_VALUE_BITS-1:0] lane_mem[MAX_INDICES*TONES];
  logic [3:0] headroom_mem[MAX_INDICES];
  logic [2*SAMPLE_BITS-1:0] chan_mem[MAX_INDICES*CHANNELS];
  logic [3:0] csum_clip_mem[MAX_INDICES];
  logic [2*SAMPLE_BITS-1:0] dac_mem[MAX_INDICES*DECIMATION];
  logic [3:0] synth_clip_mem[MAX_INDICES];

  // The load run, cycle by cycle
  logic [$bits(tick_t)-1:0] load_tick_mem[MAX_LOAD_CYCLES];
  logic [3:0] load_headroom_mem[MAX_LOAD_CYCLES];
  logic [2*LANE_VALUE_BITS-1:0] load_lane_mem[MAX_LOAD_CYCLES*LANES];
  logic [2*SAMPLE_BITS-1:0] load_dac_mem[MAX_LOAD_CYCLES*SAMPLES_PER_CYCLE];
  logic [3:0] load_flag_mem[MAX_LOAD_CYCLES];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tbx_csum #(
      .CFG  (CFG),
      .req_t(lanes_t),
      .rsp_t(csum_out_t)
  ) u_csum (
      .clk     (clk),
      .rst_n   (rst_n),
      .tick    (tick),
      .headroom(headroom),
      .lanes   (lane_values),
      .out     (csum_out)
  );

  tbx_synth #(
      .CFG  (CFG),
      .req_t(csum_out_t),
      .rsp_t(synth_out_t)
  ) u_synth (
      .clk  (clk),
      .rst_n(rst_n),
      .tick (tick),
      .in   (csum_out),
      .out  (synth_out)
  );

  // Stop a hung run, or one that has already failed many times over
  tb_watchdog #(
      .BENCH ("tb_synth"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail(""),
      .cycle ()
  );

  always @(posedge clk) begin
    if (errors > 100) begin
      $fatal(1, "tb_synth: stopping after %0d errors", errors);
    end
  end

  // Check the transform at both input widths, one vector every other cycle
  for (genvar w = 0; w < 2; w++) begin : g_fft
    localparam int unsigned IN_BITS = (w == 0) ? 16 : 18;
    localparam int unsigned OUT_BITS = IN_BITS + 5;

    logic in_valid = 1'b0;
    logic signed [IN_BITS-1:0] in_re[16];
    logic signed [IN_BITS-1:0] in_im[16];
    logic out_valid;
    logic signed [OUT_BITS-1:0] out_re[16];
    logic signed [OUT_BITS-1:0] out_im[16];
    logic [2*IN_BITS-1:0] in_mem[FFT_VECTORS*16];
    logic [2*OUT_BITS-1:0] out_mem[FFT_VECTORS*16];
    logic [2*OUT_BITS-1:0] float_mem[FFT_VECTORS*16];
    int tolerance;
    int largest;
    int unsigned checked;

    tbx_fft16 #(
        .CFG     (CFG),
        .IN_BITS (IN_BITS),
        .OUT_BITS(OUT_BITS)
    ) u_fft16 (
        .clk      (clk),
        .rst_n    (rst_n),
        .tick     (tick),
        .in_valid (in_valid),
        .in_re    (in_re),
        .in_im    (in_im),
        .out_valid(out_valid),
        .out_re   (out_re),
        .out_im   (out_im)
    );

    // Drive the vectors
    initial begin
      int file;
      int unsigned vector;
      wait (vectors.len() > 0);
      $readmemh($sformatf("%s/fft%0d_in.hex", vectors, IN_BITS), in_mem);
      $readmemh($sformatf("%s/fft%0d_out.hex", vectors, IN_BITS), out_mem);
      $readmemh($sformatf("%s/fft%0d_float.hex", vectors, IN_BITS), float_mem);
      file = $fopen($sformatf("%s/fft%0d_tolerance.txt", vectors, IN_BITS), "r");
      if (file == 0 || $fscanf(file, "%d", tolerance) != 1) begin
        $fatal(1, "tb_synth: cannot read the transform tolerance");
      end
      $fclose(file);
      for (int p = 0; p < 16; p++) begin
        in_re[p] = '0;
        in_im[p] = '0;
      end
      wait (rst_n);
      for (vector = 0; vector < FFT_VECTORS; vector++) begin
        @(negedge clk);
        for (int p = 0; p < 16; p++) begin
          {in_im[p], in_re[p]} = in_mem[vector*16+p];
        end
        in_valid = 1'b1;
        @(negedge clk);
        in_valid = 1'b0;
      end
    end

    // Compare with the rounded model exactly and with numpy.fft within the tolerance
    initial begin
      logic signed [OUT_BITS-1:0] want_re;
      logic signed [OUT_BITS-1:0] want_im;
      logic signed [OUT_BITS-1:0] float_re;
      logic signed [OUT_BITS-1:0] float_im;
      int difference;
      checked = 0;
      largest = 0;
      wait (rst_n);
      while (checked < FFT_VECTORS) begin
        @(negedge clk);
        if (out_valid) begin
          for (int p = 0; p < 16; p++) begin
            {want_im, want_re}   = out_mem[checked*16+p];
            {float_im, float_re} = float_mem[checked*16+p];
            if (out_re[p] !== want_re || out_im[p] !== want_im) begin
              $error("tb_synth: fft%0d vector %0d point %0d is (%0d, %0d), expected (%0d, %0d)",
                     IN_BITS, checked, p, out_re[p], out_im[p], want_re, want_im);
              errors++;
            end
            difference = int'(out_re[p]) - int'(float_re);
            largest = (difference > largest) ? difference : (-difference > largest) ? -difference : largest;
            difference = int'(out_im[p]) - int'(float_im);
            largest = (difference > largest) ? difference : (-difference > largest) ? -difference : largest;
          end
          checked++;
        end
      end
      $display(
          "tb_synth: fft%0d %0d vectors exact, largest difference from numpy.fft %0d (limit %0d)",
          IN_BITS, checked, largest, tolerance);
      if (largest > tolerance) begin
        $error("tb_synth: fft%0d outside the numpy.fft tolerance", IN_BITS);
        errors++;
      end
      fft_done++;
    end
  end

  // Present the time base as the sequencer does, with no load
  task automatic set_tick(input int unsigned at_cycle, input bit in_reset);
    if (in_reset) begin
      tick = '{count: '0, cs_first: 1'b1, parity: 1'b0, load: 1'b0, settled: 1'b0};
    end else begin
      tick.count = TIME_BITS'(SAMPLES_PER_CYCLE) * TIME_BITS'(at_cycle);
      tick.cs_first = (at_cycle % 2 == 0);
      tick.parity = ((at_cycle / 2) % 2 == 1);
      tick.load = 1'b0;
      tick.settled = (at_cycle >= SETTLE_CYCLES);
    end
  endtask

  // Drive lanes and headroom for one cycle
  task automatic drive_inputs(input int unsigned at_cycle);
    int index;
    int half;
    index = int'(at_cycle / 2) - int'(LAT_TONE);
    half  = at_cycle % 2;
    for (int l = 0; l < LANES; l++) begin
      if (index >= 0 && index < int'(index_count)) begin
        lane_values[l] = lane_mem[index*TONES+2*l+half];
      end else begin
        lane_values[l] = '0;
      end
    end
    index = int'(at_cycle / 2) - int'(HEADROOM_LAG);
    headroom = (index >= 0 && index < int'(index_count)) ? HEADROOM_BITS'(headroom_mem[index]) : '0;
  endtask

  function automatic logic [2*SAMPLE_BITS-1:0] expected_sample(input longint sample);
    if (sample < 0 || sample >= longint'(index_count * DECIMATION)) begin
      return '0;
    end
    return dac_mem[int'(sample)];
  endfunction

  // Compare every output of one cycle
  int unsigned csum_events = 0;
  int unsigned synth_events = 0;
  int unsigned csum_events_sample = 0;
  int unsigned synth_events_sample = 0;

  task automatic check_outputs(input int unsigned at_cycle);
    int index;
    logic want_clip;
    logic [2*SAMPLE_BITS-1:0] want;
    longint sample;

    if (at_cycle % 2 == 0) begin
      csum_events_sample  = 0;
      synth_events_sample = 0;
    end

    index = int'(at_cycle / 2) - int'(CSUM_CHAN_LAG);
    if (index >= 0 && index < int'(index_count)) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (csum_out.chan[c] !== chan_mem[index*CHANNELS+c]) begin
          $error("tb_synth: cycle %0d index %0d channel %0d sum is %h, expected %h", at_cycle,
                 index, c, csum_out.chan[c], chan_mem[index*CHANNELS+c]);
          errors++;
        end
      end
    end

    index = int'(at_cycle / 2) - int'(CSUM_CLIP_LAG);
    want_clip = (index >= 0 && index < int'(index_count)) ? csum_clip_mem[index][0] : 1'b0;
    if (csum_out.clip !== want_clip) begin
      $error("tb_synth: cycle %0d csum clip is %b for index %0d, expected %b", at_cycle,
             csum_out.clip, index, want_clip);
      errors++;
    end
    if (csum_out.clip_event) begin
      csum_events++;
      csum_events_sample++;
    end
    if (at_cycle % 2 == 1 && csum_events_sample != 32'(want_clip)) begin
      $error("tb_synth: cycle %0d %0d csum clip events for index %0d", at_cycle,
             csum_events_sample, index);
      errors++;
    end

    for (int i = 0; i < SAMPLES_PER_CYCLE; i++) begin
      sample = longint'(SAMPLES_PER_CYCLE * at_cycle) + longint'(i) - longint'(DECIMATION * DAC_LAG);
      want = expected_sample(sample);
      if (synth_out.dac[i] !== want) begin
        $error("tb_synth: cycle %0d DAC lane %0d is %h, expected y[%0d] = %h", at_cycle, i,
               synth_out.dac[i], sample, want);
        errors++;
      end
      want = (at_cycle < LOOPBACK_CYCLES) ? '0 :
          expected_sample(sample - SAMPLES_PER_CYCLE * LOOPBACK_CYCLES);
      if (synth_out.loopback[i] !== want) begin
        $error("tb_synth: cycle %0d loopback lane %0d is %h, expected %h", at_cycle, i,
               synth_out.loopback[i], want);
        errors++;
      end
    end

    index = int'(at_cycle / 2) - int'(SYNTH_CLIP_LAG);
    want_clip = (index >= 0 && index < int'(index_count)) ? synth_clip_mem[index][0] : 1'b0;
    if (synth_out.clip !== want_clip) begin
      $error("tb_synth: cycle %0d synth clip is %b for index %0d, expected %b", at_cycle,
             synth_out.clip, index, want_clip);
      errors++;
    end
    if (synth_out.clip_event) begin
      synth_events++;
      synth_events_sample++;
    end
    if (at_cycle % 2 == 1 && synth_events_sample != 32'(want_clip)) begin
      $error("tb_synth: cycle %0d %0d synth clip events for index %0d", at_cycle,
             synth_events_sample, index);
      errors++;
    end
  endtask

  // Compare every output of one cycle of the load run
  task automatic check_load_outputs(input int unsigned at_cycle);
    logic [3:0] want_flags;
    logic [2*SAMPLE_BITS-1:0] want;
    logic [3:0] got_flags;

    for (int i = 0; i < SAMPLES_PER_CYCLE; i++) begin
      want = load_dac_mem[at_cycle*SAMPLES_PER_CYCLE+i];
      if (synth_out.dac[i] !== want) begin
        $error("tb_synth: load run cycle %0d DAC lane %0d is %h, expected %h", at_cycle, i,
               synth_out.dac[i], want);
        errors++;
      end
      want = (at_cycle < LOOPBACK_CYCLES) ? '0 :
          load_dac_mem[(at_cycle-LOOPBACK_CYCLES)*SAMPLES_PER_CYCLE+i];
      if (synth_out.loopback[i] !== want) begin
        $error("tb_synth: load run cycle %0d loopback lane %0d is %h, expected %h", at_cycle, i,
               synth_out.loopback[i], want);
        errors++;
      end
    end

    want_flags = load_flag_mem[at_cycle];
    got_flags = {synth_out.clip, synth_out.clip_event, csum_out.clip, csum_out.clip_event};
    if (got_flags !== want_flags) begin
      $error("tb_synth: load run cycle %0d synth clip %b event %b, csum clip %b event %b, expected %b",
             at_cycle, got_flags[3], got_flags[2], got_flags[1], got_flags[0], want_flags);
      errors++;
    end
    csum_events += int'(csum_out.clip_event === 1'b1);
    synth_events += int'(synth_out.clip_event === 1'b1);
  endtask

  // Check that outputs rest in reset
  task automatic check_reset_outputs();
    if (synth_out.dac !== '0 || synth_out.loopback !== '0 || synth_out.clip !== 1'b0 ||
        synth_out.clip_event !== 1'b0 || csum_out.clip !== 1'b0 || csum_out.clip_event !== 1'b0) begin
      $error("tb_synth: outputs not at rest in reset");
      errors++;
    end
  endtask

  task automatic load_bank();
    int file;
    bank_dir = $sformatf("%s/t%0d", vectors, TONES);
    file = $fopen({bank_dir, "/counts.txt"}, "r");
    if (file == 0 || $fscanf(
            file, "%d %d %d", index_count, csum_clip_total, synth_clip_total
        ) != 3) begin
      $fatal(1, "tb_synth: cannot read %s/counts.txt", bank_dir);
    end
    $fclose(file);
    if (index_count > MAX_INDICES) begin
      $fatal(1, "tb_synth: %0d indices is more than the testbench holds", index_count);
    end
    $readmemh({bank_dir, "/lanes.hex"}, lane_mem, 0, index_count * TONES - 1);
    $readmemh({bank_dir, "/headroom.hex"}, headroom_mem, 0, index_count - 1);
    $readmemh({bank_dir, "/chan.hex"}, chan_mem, 0, index_count * CHANNELS - 1);
    $readmemh({bank_dir, "/csum_clip.hex"}, csum_clip_mem, 0, index_count - 1);
    $readmemh({bank_dir, "/dac.hex"}, dac_mem, 0, index_count * DECIMATION - 1);
    $readmemh({bank_dir, "/synth_clip.hex"}, synth_clip_mem, 0, index_count - 1);
    $display(
        "tb_synth: %0d tones, %0d generator indices, expecting %0d csum and %0d synth clip events",
        TONES, index_count, csum_clip_total, synth_clip_total);
  endtask

  task automatic load_load_run();
    int file;
    string load_dir;
    load_dir = $sformatf("%s/t%0d/load", vectors, TONES);
    file = $fopen({load_dir, "/counts.txt"}, "r");
    if (file == 0 || $fscanf(
            file, "%d %d %d", load_cycles, load_csum_total, load_synth_total
        ) != 3) begin
      $fatal(1, "tb_synth: cannot read %s/counts.txt", load_dir);
    end
    $fclose(file);
    if (load_cycles > MAX_LOAD_CYCLES) begin
      $fatal(1, "tb_synth: %0d load run cycles is more than the testbench holds", load_cycles);
    end
    $readmemh({load_dir, "/tick.hex"}, load_tick_mem, 0, load_cycles - 1);
    $readmemh({load_dir, "/headroom.hex"}, load_headroom_mem, 0, load_cycles - 1);
    $readmemh({load_dir, "/lanes.hex"}, load_lane_mem, 0, load_cycles * LANES - 1);
    $readmemh({load_dir, "/dac.hex"}, load_dac_mem, 0, load_cycles * SAMPLES_PER_CYCLE - 1);
    $readmemh({load_dir, "/flags.hex"}, load_flag_mem, 0, load_cycles - 1);
    $display("tb_synth: load run of %0d cycles, expecting %0d csum and %0d synth clip events",
             load_cycles, load_csum_total, load_synth_total);
  endtask

  // Measure the prototype response from the coefficient package
  task automatic measure_prototype();
    localparam real PI = 3.141592653589793;
    localparam real RATE_MHZ = 1800.0;
    localparam real STEP_MHZ = 0.25;
    real total;
    real flat_high;
    real flat_low;
    real stop_high;
    real level;
    real sum_re;
    real sum_im;
    real freq;
    total = 0.0;
    for (int n = 0; n < tbx_proto_pkg::PROTO_TAPS; n++) begin
      total += real'(tbx_proto_pkg::PROTO[n]);
    end
    flat_high = -1000.0;
    flat_low  = 1000.0;
    stop_high = -1000.0;
    for (int k = 0; real'(k) * STEP_MHZ <= RATE_MHZ / 2.0; k++) begin
      freq   = real'(k) * STEP_MHZ;
      sum_re = 0.0;
      sum_im = 0.0;
      for (int n = 0; n < tbx_proto_pkg::PROTO_TAPS; n++) begin
        sum_re += real'(tbx_proto_pkg::PROTO[n]) * $cos(2.0 * PI * freq * real'(n) / RATE_MHZ);
        sum_im -= real'(tbx_proto_pkg::PROTO[n]) * $sin(2.0 * PI * freq * real'(n) / RATE_MHZ);
      end
      level = 10.0 * $log10((sum_re * sum_re + sum_im * sum_im) / (total * total) + 1.0e-30);
      if (freq <= 84.0) begin
        flat_high = (level > flat_high) ? level : flat_high;
        flat_low  = (level < flat_low) ? level : flat_low;
      end
      if (freq >= 141.0) begin
        stop_high = (level > stop_high) ? level : stop_high;
      end
    end
    $display(
        "tb_synth: prototype flatness over +/-84 MHz %0.4f dB, rejection beyond +/-141 MHz %0.2f dB",
        flat_high - flat_low, -stop_high);
    if (flat_high - flat_low > 0.1 || -stop_high < 60.0) begin
      $error("tb_synth: prototype misses its response limits");
      errors++;
    end
  endtask

  initial begin
    int unsigned last_cycle;
    vectors = vector_folder("tb_synth");
    load_bank();
    load_load_run();
    measure_prototype();

    // Reset with idle inputs
    rst_n = 1'b0;
    set_tick(0, 1'b1);
    drive_inputs(0);
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_reset_outputs();
    end

    // Run every index through and compare each cycle
    // The outputs of a cycle are read at the clock edge that ends it, after the time base of
    // the cycle is set, because the DAC port follows tick.settled without a register.
    last_cycle = 2 * (index_count + SYNTH_CLIP_LAG + 2);
    for (cycle = 0; cycle < last_cycle; cycle++) begin
      if (cycle > 0) begin
        @(negedge clk);
      end
      rst_n = 1'b1;
      set_tick(cycle, 1'b0);
      drive_inputs(cycle);
      @(posedge clk);
      check_outputs(cycle);
      if (cycle % 200 == 0) begin
        $display("tb_synth: cycle %0d, index %0d, %0d errors", cycle, cycle / 2, errors);
      end
    end

    wait (fft_done == 2);
    $display("tb_synth: %0d csum clip events (expected %0d), %0d synth clip events (expected %0d)",
             csum_events, csum_clip_total, synth_events, synth_clip_total);
    if (csum_events != csum_clip_total || synth_events != synth_clip_total) begin
      errors++;
    end

    // Reset again and run through two counter loads
    @(negedge clk);
    rst_n = 1'b0;
    set_tick(0, 1'b1);
    for (int l = 0; l < LANES; l++) begin
      lane_values[l] = '0;
    end
    headroom = '0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_reset_outputs();
    end

    csum_events  = 0;
    synth_events = 0;
    for (cycle = 0; cycle < load_cycles; cycle++) begin
      if (cycle > 0) begin
        @(negedge clk);
      end
      rst_n = 1'b1;
      tick = tick_t'(load_tick_mem[cycle]);
      headroom = HEADROOM_BITS'(load_headroom_mem[cycle]);
      for (int l = 0; l < LANES; l++) begin
        lane_values[l] = load_lane_mem[cycle*LANES+l];
      end
      if (tick.load) begin
        $display("tb_synth: load run cycle %0d loads the counter with %0d, %0d errors", cycle,
                 tick.count, errors);
      end
      @(posedge clk);
      check_load_outputs(cycle);
    end

    $display(
        "tb_synth: load run %0d csum clip events (expected %0d), %0d synth clip events (expected %0d)",
        csum_events, load_csum_total, synth_events, load_synth_total);
    if (csum_events != load_csum_total || synth_events != load_synth_total) begin
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "tb_synth: %0d errors", errors);
    end
    $display("PASS tb_synth");
    $finish;
  end

endmodule

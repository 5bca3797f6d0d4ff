// Top-level testbench

`ifndef TBX_TONES
`define TBX_TONES 64
`endif

module tb_top;
  import tb_pkg::*;

  localparam int TONES = `TBX_TONES;
  localparam int BEATS = 3 + 3 * TONES / 4;
  localparam int WATCHDOG = 100000;
  localparam int PROGRESS = 10000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // DUT ports
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [15:0]  paddr;
  logic [31:0]  pwdata;
  logic [3:0]   pstrb;
  logic [2:0]   pprot;
  logic [31:0]  prdata;
  logic         pready;
  logic         pslverr;
  logic [127:0] dac_data;
  logic [127:0] adc_data;
  logic [3:0]   adc_ovr;
  logic [127:0] axis_tdata;
  logic [15:0]  axis_tkeep;
  logic         axis_tlast;
  logic         axis_tvalid;
  logic         axis_tready;
  logic         pps = 1'b0;

  // Cycle numbering
  // The counting flops mirror the block's two-flop reset synchronizer, so
  // cycle 0 is the first cycle with the internal reset released.
  logic [1:0] high_samples = 2'd0;
  logic       active = 1'b0;
  int         cycle;
  int         next_cycle;
  logic       reset_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_samples <= 2'd0;
      active <= 1'b0;
      cycle <= 0;
    end else if (!active) begin
      if (high_samples == 2'd1) begin
        active <= 1'b1;
        cycle <= 0;
      end
      high_samples <= high_samples + 2'd1;
    end else begin
      cycle <= cycle + 1;
    end
  end

  assign next_cycle = (active === 1'b1) ? cycle + 1 : (rst_n === 1'b1 && high_samples === 2'd1) ? 0 : -1;

  // Run settings
  string  name;
  string  case_text;
  int     run_length;
  longint reset_cycle;
  longint reset_length;
  logic   final_segment = 1'b0;

  initial begin
    automatic string dir = case_dir();
    string line;
    int    fd;
    int    lines;
    longint tones;

    lines = 0;
    name = case_name();
    case_text = case_json();

    // Check the build size
    tones = plusarg_int("tones", json_int(case_text, "tones", longint'(TONES)));
    if (tones != longint'(TONES)) $fatal(1, "tb_top: the case needs %0d tones, the build has %0d", tones, TONES);

    // Take the run length from the ready pattern
    fd = $fopen({dir, "/ready.txt"}, "r");
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) if (!blank_line(line)) lines++;
      $fclose(fd);
    end
    run_length = int'(plusarg_int("cycles", lines > 0 ? longint'(lines) : json_int(case_text, "cycles", 0)));
    if (run_length <= 0) $fatal(1, "tb_top: no run length, ready.txt is missing and +cycles is not given");

    // Find a reset pulse in mid-traffic
    reset_cycle = json_int(case_text, "reset_cycle", -1);
    reset_length = json_int(case_text, "reset_length", 4);
    fd = $fopen({dir, "/reset.txt"}, "r");
    if (fd != 0) begin
      string words[$];
      while ($fgets(line, fd) > 0) begin
        if (blank_line(line)) continue;
        split_words(line, words);
        reset_cycle = parse_int(words[0]);
        if (words.size() > 1) reset_length = parse_int(words[1]);
        break;
      end
      $fclose(fd);
    end
    reset_cycle = plusarg_int("reset_cycle", reset_cycle);
    reset_length = plusarg_int("reset_length", reset_length);
    if (reset_cycle >= longint'(run_length)) $fatal(1, "tb_top: reset in cycle %0d is past the run length", reset_cycle);
    if (reset_length < 1) reset_length = 1;

    $display("tb_top: case %s, %0d tones, %0d cycles", name, TONES, run_length);
    if (reset_cycle >= 0)
      $display("tb_top: reset pulse of %0d cycles in cycle %0d, then the case runs again", reset_length, reset_cycle);
  end

  // Drive reset
  // rst_n starts high and falls before the first clock edge, so the block's
  // asynchronous reset sees an edge even from a random two-state start. After
  // that it moves on the falling clock edge, clear of the sampling edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    if (reset_cycle >= 0) begin
      wait (active && longint'(cycle) == reset_cycle);
      @(negedge clk);
      $display("tb_top: reset asserted in cycle %0d", cycle);
      rst_n = 1'b0;
      repeat (int'(reset_length)) @(negedge clk);
      rst_n = 1'b1;
    end
    final_segment = 1'b1;
  end

`ifndef TB_NO_RECORD_PROBE
  // Hold the synchronized reset high for the first half nanosecond
  // A random start can leave the synchronizer's output low already, and then no flop behind it
  // would see a falling edge before the first clock edge. Silicon resets on the level, so the
  // forced edge stands in for that.
  initial begin
    force dut.rst_sync_n = 1'b1;
    #0.5 release dut.rst_sync_n;
  end
`endif

  // Drive PPS from pps.txt
  // Each line is <cycle> <width>. The pulses restart with the cycle count
  // after a reset, and pps is low while the block is in reset.
  longint pps_first[$];
  longint pps_width[$];
  int     pps_position = 0;

  initial begin
    automatic string dir = case_dir();
    string line;
    string words[$];
    int fd;

    fd = $fopen({dir, "/pps.txt"}, "r");
    if (fd != 0) begin
      while ($fgets(line, fd) > 0) begin
        if (blank_line(line)) continue;
        split_words(line, words);
        if (words.size() < 2) $fatal(1, "tb_top: pps.txt line %s", line);
        if (pps_first.size() > 0 && parse_int(words[0]) < pps_first[$] + pps_width[$])
          $fatal(1, "tb_top: pps.txt pulse at cycle %s overlaps the one before", words[0]);
        pps_first.push_back(parse_int(words[0]));
        pps_width.push_back(parse_int(words[1]));
      end
      $fclose(fd);
    end
    if (pps_first.size() > 0) $display("tb_top: %0d PPS pulses", pps_first.size());
  end

  always @(posedge clk) begin
    int position;
    if (next_cycle < 0) begin
      pps <= 1'b0;
      pps_position <= 0;
    end else begin
      position = pps_position;
      while (position < pps_first.size() && longint'(next_cycle) >= pps_first[position] + pps_width[position])
        position++;
      pps <= position < pps_first.size() && longint'(next_cycle) >= pps_first[position];
      pps_position <= position;
    end
  end

  // Check the reset state from the first rising edge in reset
  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    else if (active) reset_seen <= 1'b0;
  end

  // DUT
  tbx_top #(
    .CFG(TONES == 1024 ? tbx_pkg::CFG_PRODUCT : tbx_pkg::CFG_SMALL)
  ) dut (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pprot       (pprot),
    .prdata      (prdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .dac_data    (dac_data),
    .adc_data    (adc_data),
    .adc_ovr     (adc_ovr),
    .axis_tdata  (axis_tdata),
    .axis_tkeep  (axis_tkeep),
    .axis_tlast  (axis_tlast),
    .axis_tvalid (axis_tvalid),
    .axis_tready (axis_tready),
    .pps         (pps)
  );

  // Testbench pieces
  logic       apb_done;
  logic       drops_valid;
  logic [31:0] drops_value;
  logic       capture_drops_valid;
  logic [31:0] capture_drops_value;
  int         apb_errors;
  int         apb_transfers;
  logic       frame_strobe;
  int         frame_cycle;
  int         frame_beats;
  logic [7:0] frame_bytes[16 * BEATS];
  int         sink_errors;
  int         sink_frames;
  longint     sink_beats;
  logic       finish = 1'b0;
  logic       check_done;
  logic       latency_done;
  int         check_errors;
  int         latency_errors;
  int         converter_errors;
  int         reset_errors = 0;

  tb_apb #(.TONES(TONES)) apb (
    .clk           (clk),
    .active        (active),
    .cycle         (cycle),
    .next_cycle    (next_cycle),
    .run_length    (run_length),
    .final_segment (final_segment),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .prdata        (prdata),
    .pready        (pready),
    .pslverr       (pslverr),
    .done          (apb_done),
    .drops_valid   (drops_valid),
    .drops_value   (drops_value),
    .capture_drops_valid (capture_drops_valid),
    .capture_drops_value (capture_drops_value),
    .errors        (apb_errors),
    .transfers     (apb_transfers)
  );

  tb_converter converter (
    .clk      (clk),
    .active   (active),
    .cycle    (cycle),
    .dac_data (dac_data),
    .adc_data (adc_data),
    .adc_ovr  (adc_ovr),
    .errors   (converter_errors)
  );

  tb_axis_sink #(.TONES(TONES)) sink (
    .clk          (clk),
    .active       (active),
    .cycle        (cycle),
    .next_cycle   (next_cycle),
    .axis_tdata   (axis_tdata),
    .axis_tkeep   (axis_tkeep),
    .axis_tlast   (axis_tlast),
    .axis_tvalid  (axis_tvalid),
    .axis_tready  (axis_tready),
    .frame_strobe (frame_strobe),
    .frame_cycle  (frame_cycle),
    .frame_beats  (frame_beats),
    .frame_bytes  (frame_bytes),
    .errors       (sink_errors),
    .frames       (sink_frames),
    .beats        (sink_beats)
  );

  tb_frame_check #(.TONES(TONES)) frame_check (
    .clk           (clk),
    .active        (active),
    .final_segment (final_segment),
    .frame_strobe  (frame_strobe),
    .frame_cycle   (frame_cycle),
    .frame_beats   (frame_beats),
    .frame_bytes   (frame_bytes),
    .drops_valid   (drops_valid),
    .drops_value   (drops_value),
    .capture_drops_valid (capture_drops_valid),
    .capture_drops_value (capture_drops_value),
    .finish        (finish),
    .final_done    (check_done),
    .errors        (check_errors)
  );

  tb_latency #(.TONES(TONES)) latency (
    .clk           (clk),
    .active        (active),
    .final_segment (final_segment),
    .frame_strobe  (frame_strobe),
    .frame_cycle   (frame_cycle),
    .frame_bytes   (frame_bytes),
    .finish        (finish),
    .final_done    (latency_done),
    .errors        (latency_errors)
  );

  // Connect the loop's and capture's cover signals only on the RTL
  // They are internal, so a netlist run, which defines TB_NO_RECORD_PROBE, leaves them open.
  tb_cover #(.TONES(TONES)) cover_points (
    .clk          (clk),
    .active       (active),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .adc_ovr      (adc_ovr),
    .axis_tvalid  (axis_tvalid),
    .axis_tready  (axis_tready),
    .axis_tlast   (axis_tlast),
    .frame_strobe (frame_strobe),
    .frame_bytes  (frame_bytes)
`ifndef TB_NO_RECORD_PROBE
    ,
    .drain            (dut.drain),
    .discard          (dut.track_discard),
    .track_ctl        (dut.track_ctl),
    .track_status     (dut.track_status),
    .gen_ctl          (dut.gen_ctl),
    .counter_load     (dut.tick.load),
    .start_first      (dut.u_time.present_first),
    .start_settle     (dut.u_time.present_settle),
    .loop_on          (dut.time_rsp.track_on),
    .track_landed     (dut.time_rsp.track_landed),
    .landing_count    (dut.u_time.track_count),
    .planned_count    (dut.u_track.landing_count_q),
    .change_cancel    (dut.time_req.change_cancel),
    .pass_busy        (dut.u_regs.change_rsp.stage_busy),
    .write_return     (dut.u_regs.track_page_ctl.write_return),
    .write_setting    (dut.u_regs.track_page_ctl.write_setting),
    .setting_on       (dut.u_regs.track_page_ctl.setting_on),
    .settings_pending (dut.u_regs.change_rsp.settings_pending),
    .write_valid      (dut.u_track.mark_q[16].valid),
    .write_decided    (dut.u_track.window_q.decided),
    .max_step         (dut.u_track.window_q.cfg.step),
    .applied          ({dut.u_track.applied_16[1], dut.u_track.applied_16[0]}),
    .decided          ({dut.u_track.decided_16[1], dut.u_track.decided_16[0]}),
    .estimate         ({dut.u_track.estimate_16[1], dut.u_track.estimate_16[0]}),
    .drain_hdr        (dut.drain_hdr),
    .capture_write    (dut.u_pulse.mark_q[dut.u_pulse.STAGE_WRITE].valid && dut.u_pulse.window_q.on),
    .capture_pair     (dut.u_pulse.mark_q[dut.u_pulse.STAGE_WRITE].pair),
    .capture_phase    ({dut.u_pulse.write_state[1].phase, dut.u_pulse.write_state[0].phase}),
    .event_status     (dut.event_status),
    .event_veto       (dut.u_event.window_veto_q),
    .monitor_pulse    (dut.demod_rec.valid && dut.demod_rec.pulse)
`endif
  );

  // Log monitor entries and completed writes
  // A case that writes monitor settings while frames flow is judged after the
  // run from these cycles: each frame's first and last record as they leave
  // the result buffer into the monitor, and each write as it completes. The
  // probe reads an internal stream, so a netlist run must define
  // TB_NO_RECORD_PROBE.
  int     records_log = 0;
  int     writes_log = 0;
  int     probed_records = 0;
  int     probed_frames = 0;

  initial begin
    automatic string dir = case_dir();
    string path;
    if (!$value$plusargs("writes_out=%s", path)) path = {dir, "/writes.txt"};
    writes_log = $fopen(path, "w");
    if (writes_log == 0) $fatal(1, "tb_top: cannot write %s", path);
`ifndef TB_NO_RECORD_PROBE
    if (!$value$plusargs("records_out=%s", path)) path = {dir, "/records.txt"};
    records_log = $fopen(path, "w");
    if (records_log == 0) $fatal(1, "tb_top: cannot write %s", path);
`endif
  end

  always @(posedge clk) begin
    if (active && final_segment && writes_log != 0 && psel && penable && pready === 1'b1 && pwrite)
      $fwrite(writes_log, "%0d %04h %08h %h %0d\n", cycle, paddr, pwdata, pstrb, pslverr);
  end

`ifndef TB_NO_RECORD_PROBE
  tbx_pkg::rec_t monitor_entry;
  assign monitor_entry = dut.demod_rec;

  always @(posedge clk) begin
    if (!active) begin
      probed_records <= 0;
    end else if (final_segment && records_log != 0 && monitor_entry.valid === 1'b1) begin
      if (monitor_entry.first) begin
        $fwrite(records_log, "%0d first %0d %0d\n", cycle, monitor_entry.hdr.seq, monitor_entry.hdr.epoch);
        probed_frames <= probed_frames + 1;
      end
      if (monitor_entry.last)
        $fwrite(records_log, "%0d last %0d %0d\n", cycle, monitor_entry.hdr.seq,
                monitor_entry.first ? 1 : probed_records + 1);
      probed_records <= monitor_entry.last ? 0 : monitor_entry.first ? 1 : probed_records + 1;
    end
  end
`endif

  // Check the ports held in reset
  // The check starts at the first rising edge after rst_n falls, so a block
  // whose internal reset acts on that edge is accepted.
  always @(negedge clk) begin
    if (reset_seen && !active) begin
      if (axis_tvalid !== 1'b0 || pready !== 1'b0 || dac_data !== '0) begin
        reset_errors++;
        $display("ERROR tb_top: in reset, tvalid %b, pready %b, dac_data 0x%032h", axis_tvalid, pready, dac_data);
      end
    end
  end

  // Compare the DAC port with the model
  // dac.txt holds the model's word for every cycle of the run, with x in any
  // digit the model leaves open. The run before a reset in mid-traffic is the
  // same run from cycle 0, so it is compared with the same words until rst_n
  // falls. The compare runs at the falling edge, which also holds for a
  // zero-delay netlist.
  logic [127:0] dac_words[$];
  logic [127:0] dac_known[$];
  int           dac_open = 0;
  longint       dac_compared = 0;
  longint       dac_compared_before_reset = 0;
  int           dac_differ = 0;
  int           dac_errors = 0;

  initial begin
    automatic string dir = case_dir();
    string        line;
    string        words[$];
    string        digits;
    logic [127:0] word;
    logic [127:0] known;
    int           fd;

    fd = $fopen({dir, "/dac.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_top: cannot open %s/dac.txt", dir);
    while ($fgets(line, fd) > 0) begin
      if (blank_line(line)) continue;
      split_words(line, words);
      if (words.size() != 1 || words[0].len() != 32)
        $fatal(1, "tb_top: dac.txt line %0d is malformed", dac_words.size() + 1);

      // Mask the open digits and read the rest
      digits = words[0];
      known = '1;
      for (int i = 0; i < 32; i++) begin
        if (digits[i] == "x" || digits[i] == "X") begin
          digits[i] = "0";
          known[4 * (31 - i) +: 4] = 4'h0;
        end
      end
      if ($sscanf(digits, "%h", word) != 1)
        $fatal(1, "tb_top: dac.txt line %0d is malformed", dac_words.size() + 1);
      if (known != '1) dac_open++;
      dac_words.push_back(word);
      dac_known.push_back(known);
    end
    $fclose(fd);
    $display("tb_top: %0d DAC words from the model, %0d with open digits", dac_words.size(), dac_open);
  end

  always @(negedge clk) begin
    if (active === 1'b1 && rst_n === 1'b1 && cycle < dac_words.size()) begin
      if (final_segment) dac_compared++;
      else dac_compared_before_reset++;
      if (((dac_data ^ dac_words[cycle]) & dac_known[cycle]) !== 128'h0) begin
        dac_differ++;
        dac_errors++;
        if (dac_differ <= 8)
          $display("ERROR tb_top: cycle %0d%s: DAC 0x%032h, model 0x%032h under mask 0x%032h", cycle,
                   final_segment ? "" : " before the reset", dac_data, dac_words[cycle], dac_known[cycle]);
      end
    end
  end

  // Check that the whole run was compared
  task automatic check_dac_count();
    if (dac_compared == 0 || dac_compared < dac_words.size()) begin
      dac_errors++;
      $display("ERROR tb_top: %0d of the model's %0d DAC words compared", dac_compared, dac_words.size());
    end
    if (reset_cycle >= 0 && dac_compared_before_reset < reset_cycle) begin
      dac_errors++;
      $display("ERROR tb_top: %0d DAC words compared before the reset in cycle %0d", dac_compared_before_reset,
               reset_cycle);
    end
    $display("tb_top: %0d DAC words compared, %0d before the reset, %0d with open digits, %0d differ",
             dac_compared, dac_compared_before_reset, dac_open, dac_differ);
  endtask

  // Count every fault
  function automatic int total_errors();
    return apb_errors + sink_errors + check_errors + latency_errors + reset_errors + dac_errors + converter_errors;
  endfunction

  // Report progress and guard the run
  always @(posedge clk) begin
    if (active && cycle > 0 && cycle % PROGRESS == 0)
      $display("tb_top: cycle %0d, %0d transfers, %0d frames, %0d faults",
               cycle, apb_transfers, sink_frames, total_errors());
    if (active && cycle > run_length + WATCHDOG)
      $fatal(1, "tb_top: watchdog, cycle %0d is %0d past the run length", cycle, WATCHDOG);
    if (total_errors() >= 20)
      $fatal(1, "tb_top: %0d faults in case %s, stopping", total_errors(), name);
  end

  // End the run
  initial begin
    wait (final_segment && apb_done);
    @(posedge clk);
    finish = 1'b1;
    wait (check_done && latency_done);
    @(posedge clk);
    $display("tb_top: %0d cycles, %0d transfers, %0d frames, %0d beats", cycle, apb_transfers, sink_frames, sink_beats);
    check_dac_count();
    converter.check_adc_count();
    if (records_log != 0) begin
      $display("tb_top: %0d frames entered the monitor", probed_frames);
      $fclose(records_log);
    end
    if (writes_log != 0) $fclose(writes_log);
    if (total_errors() != 0)
      $fatal(1, "tb_top: %0d faults in case %s (APB %0d, stream %0d, frames %0d, latency %0d, reset %0d, DAC %0d, ADC %0d)",
             total_errors(), name, apb_errors, sink_errors, check_errors, latency_errors, reset_errors, dac_errors,
             converter_errors);
    $display("PASS tb_top %s", name);
    $finish;
  end

endmodule

// Output path test environment

module tb_pkt_env
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_SMALL,
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    output logic done
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned WINDOW_PERIOD = 2 * TONES;
  localparam int unsigned FAST_PERIOD = TONES + 64;
  localparam int unsigned STALL_WINDOWS = 6;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned MAX_TAKE_DELAY = 7;
  localparam int unsigned QMON_LATENCY = 10;
  localparam int unsigned RANDOM_FRAMES = (TONES < 256) ? 12 : 5;
  localparam int unsigned LATENCY_LIMIT = 3000;

  // Beats the stream register and its queue hold beyond the frame store
  localparam int unsigned OUTPUT_SLACK = 4;

  typedef logic [AXIS_BITS-1:0] beat_t;

  // Stimulus and expected frames
  frame_hdr_t stim_hdr[$];
  logic [ACC_BITS-1:0] stim_i[$];
  logic [ACC_BITS-1:0] stim_q[$];
  logic [7:0] stim_flags[$];
  logic [RECORD_OFFSET_BITS-1:0] stim_offset[$];
  beat_t expect_beat[$];
  int unsigned frame_first_beat[$];
  int unsigned frame_length[$];
  int unsigned frame_total;

  // DUT
  logic rst_n;
  logic frame_ready;
  logic frame_take;
  rec_t demod_rec;
  rec_t qmon_rec;
  mon_events_t mon_events;
  axis_t axis;
  logic tready;
  logic frame_event;

  tbx_qmon #(
      .CFG  (CFG),
      .req_t(rec_t),
      .rsp_t(rec_t)
  ) u_qmon (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   ('0),
      .in    (demod_rec),
      .out   (qmon_rec),
      .events(mon_events)
  );

  tbx_pkt #(
      .CFG  (CFG),
      .req_t(rec_t),
      .rsp_t(axis_t)
  ) u_pkt (
      .clk        (clk),
      .rst_n      (rst_n),
      .frame_ready(frame_ready),
      .frame_take (frame_take),
      .rec        (qmon_rec),
      .axis       (axis),
      .tready     (tready),
      .frame_event(frame_event)
  );

  // Test knobs
  int unsigned window_period;
  int unsigned windows_left;
  int unsigned ready_percent;
  bit          stall_phase;

  // Demodulator model state
  int unsigned rng_state;
  int unsigned window_timer;
  int unsigned next_frame;
  bit          pending;
  int unsigned pending_frame;
  bit          sending;
  int unsigned send_frame;
  int unsigned send_tone;
  int unsigned send_wait;
  int unsigned taken           [$];

  // Stream checker state
  int unsigned beat_index;
  bit          was_stalled;
  beat_t       stalled_data;
  bit          stalled_last;

  // Monitor checker state
  rec_t        qmon_expect     [$];

  // Counts
  int unsigned takes;
  int unsigned drops;
  int unsigned frames_checked;
  int unsigned frame_events;
  int unsigned lost_in_reset;
  int unsigned stall_takes;
  int unsigned records_checked;
  int unsigned max_take_gap;
  int unsigned cycle;
  int unsigned ready_cycle     [int unsigned];
  int unsigned latency_max;

  function automatic int unsigned random_next();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random_next() % limit;
  endfunction

  // Split a vector line into its hex fields
  function automatic void split_fields(string text, ref logic [63:0] field[$]);
    logic [63:0] value;
    logic [ 7:0] character;
    bit          inside_field;
    field.delete();
    value = '0;
    inside_field = 1'b0;
    for (int index = 0; index <= text.len(); index++) begin
      character = (index < text.len()) ? text[index] : 8'h20;
      if (character >= "0" && character <= "9") begin
        value = {value[59:0], 4'(character - "0")};
        inside_field = 1'b1;
      end else if ((character >= "a" && character <= "f") || (character >= "A" && character <= "F")) begin
        value = {value[59:0], 4'((character | 8'h20) - "a" + 10)};
        inside_field = 1'b1;
      end else if (character == 8'h20 || character == 8'h09 || character == 8'h0a || character == 8'h0d) begin
        if (inside_field) begin
          field.push_back(value);
        end
        value = '0;
        inside_field = 1'b0;
      end else begin
        $fatal(1, "tb_pkt: bad character in vector line: %s", text);
      end
    end
  endfunction

  // Read the vectors of this build
  // A header line may end with the record format and a record line with the offset, both zero
  // when left out.
  task automatic load_vectors();
    string dir;
    string path;
    string text;
    int fd;
    int count;
    int unsigned beats;
    frame_hdr_t header;
    logic [63:0] field[$];
    beat_t beat;

    if (!$value$plusargs("vectors=%s", dir)) begin
      $fatal(1, "tb_pkt: no +vectors=DIR given");
    end
    path = $sformatf("%s/stim_%0d.txt", dir, TONES);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_pkt: cannot open %s", path);
    end
    frame_total = 0;
    beats = 0;
    while ($fgets(text, fd) > 0) begin
      split_fields(text, field);
      if (field.size() == 0) begin
        continue;
      end
      if (field.size() != 7 && field.size() != 8) begin
        $fatal(1, "tb_pkt: header of frame %0d in %s has %0d fields", frame_total, path, field.size());
      end
      field.push_back('0);
      header = '{
          seq: field[0][SEQ_BITS-1:0],
          epoch: field[1][EPOCH_BITS-1:0],
          timestamp: field[2],
          n: field[3][WINDOW_BITS-1:0],
          win_flags: field[4][7:0],
          sweep: field[5][SWEEP_BITS-1:0],
          first: field[6][0],
          format: field[7][0]
      };
      stim_hdr.push_back(header);
      frame_first_beat.push_back(beats);
      frame_length.push_back(header.format ? frame_beats_tracked(TONES) : frame_beats(TONES));
      beats += frame_length[frame_total];
      for (int unsigned tone = 0; tone < TONES; tone++) begin
        count = $fgets(text, fd);
        split_fields(text, field);
        if (count <= 0 || (field.size() != 3 && field.size() != 4)) begin
          $fatal(1, "tb_pkt: %s ends inside frame %0d or has a bad record line", path, frame_total);
        end
        field.push_back('0);
        stim_i.push_back(field[0][ACC_BITS-1:0]);
        stim_q.push_back(field[1][ACC_BITS-1:0]);
        stim_flags.push_back(field[2][7:0]);
        stim_offset.push_back(field[3][RECORD_OFFSET_BITS-1:0]);
      end
      frame_total++;
    end
    $fclose(fd);

    path = $sformatf("%s/expect_%0d.txt", dir, TONES);
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "tb_pkt: cannot open %s", path);
    end
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%h\n", beat);
      if (count != 1) begin
        break;
      end
      expect_beat.push_back(beat);
    end
    $fclose(fd);

    if (frame_total == 0 || expect_beat.size() != beats) begin
      $fatal(1, "tb_pkt: %0d frames but %0d expected beats", frame_total, expect_beat.size());
    end
    $display("tb_pkt[%0d]: loaded %0d frames from %s", TONES, frame_total, dir);
  endtask

  // Check every accepted beat against the expected frame
  task automatic check_stream();
    beat_t expected;

    if (!rst_n) begin
      if (axis.tvalid !== 1'b0) begin
        $fatal(1, "tb_pkt[%0d]: tvalid %b in reset", TONES, axis.tvalid);
      end
      if (taken.size() != 0) begin
        lost_in_reset += taken.size();
      end
      taken.delete();
      qmon_expect.delete();
      beat_index  = 0;
      was_stalled = 1'b0;
      return;
    end

    if ($isunknown({axis.tvalid, frame_event})) begin
      $fatal(1, "tb_pkt[%0d]: tvalid %b, frame event %b", TONES, axis.tvalid, frame_event);
    end

    if (was_stalled) begin
      if (!axis.tvalid || axis.tdata !== stalled_data || axis.tlast !== stalled_last) begin
        $fatal(1, "tb_pkt[%0d]: beat changed under backpressure", TONES);
      end
    end
    was_stalled  = axis.tvalid && !tready;
    stalled_data = axis.tdata;
    stalled_last = axis.tlast;

    if (frame_event) begin
      frame_events++;
    end

    if (axis.tvalid && tready) begin
      if (taken.size() == 0) begin
        $fatal(1, "tb_pkt[%0d]: beat with no frame taken", TONES);
      end
      if (axis.tkeep !== '1) begin
        $fatal(1, "tb_pkt[%0d]: tkeep %h", TONES, axis.tkeep);
      end
      expected = expect_beat[frame_first_beat[taken[0]]+beat_index];
      if (axis.tdata !== expected) begin
        $fatal(1, "tb_pkt[%0d]: frame %0d beat %0d is %h, expected %h", TONES, taken[0],
               beat_index, axis.tdata, expected);
      end
      if (axis.tlast !== (beat_index == frame_length[taken[0]] - 1)) begin
        $fatal(1, "tb_pkt[%0d]: tlast %0b on beat %0d of frame %0d", TONES, axis.tlast, beat_index,
               taken[0]);
      end
      if (axis.tlast) begin
        if (cycle - ready_cycle[taken[0]] > latency_max) begin
          latency_max = cycle - ready_cycle[taken[0]];
        end
        void'(taken.pop_front());
        beat_index = 0;
        frames_checked++;
      end else begin
        beat_index++;
      end
    end
  endtask

  // Check the monitor record by record
  task automatic check_monitor();
    rec_t expected;

    if (!rst_n) begin
      return;
    end
    if ($isunknown(qmon_rec.valid)) begin
      $fatal(1, "tb_pkt[%0d]: monitor record valid unknown", TONES);
    end
    if (qmon_rec.valid) begin
      if (qmon_expect.size() < QMON_LATENCY) begin
        $fatal(1, "tb_pkt[%0d]: monitor record came early", TONES);
      end
      expected = qmon_expect.pop_front();
      if (!expected.valid) begin
        $fatal(1, "tb_pkt[%0d]: monitor record from nowhere", TONES);
      end
      expected.flags = {
        expected.flags[FLAG_RETUNE],
        3'b000,
        expected.flags[FLAG_SATURATED],
        expected.hdr.win_flags[2:0]
      };
      if (qmon_rec !== expected) begin
        $fatal(1, "tb_pkt[%0d]: monitor gave %h, expected %h", TONES, qmon_rec, expected);
      end
      records_checked++;
    end else if (qmon_expect.size() >= QMON_LATENCY) begin
      expected = qmon_expect.pop_front();
      if (expected.valid) begin
        $fatal(1, "tb_pkt[%0d]: monitor lost a record", TONES);
      end
    end
    qmon_expect.push_back(demod_rec);
  endtask

  // Release windows, hand frames over on a take and drive their records
  task automatic model_step();
    rec_t record;
    int unsigned index;
    int unsigned queued;

    if (!rst_n) begin
      if (pending) begin
        lost_in_reset++;
      end
      pending = 1'b0;
      sending = 1'b0;

      // Complete a window in the first cycle after reset
      window_timer = 1;
      frame_ready <= 1'b0;
      demod_rec   <= '0;
      return;
    end

    if (frame_take) begin
      if (!pending || !frame_ready) begin
        $fatal(1, "tb_pkt[%0d]: take without a ready frame", TONES);
      end
      if (sending) begin
        $fatal(1, "tb_pkt[%0d]: take while records are still sent", TONES);
      end
      queued = 0;
      foreach (taken[entry]) begin
        queued += frame_length[taken[entry]];
      end
      if (queued > beat_index + OUTPUT_SLACK) begin
        $fatal(1, "tb_pkt[%0d]: take with %0d beats still queued", TONES, queued - beat_index);
      end
      taken.push_back(pending_frame);
      pending    = 1'b0;
      sending    = 1'b1;
      send_frame = pending_frame;
      send_tone  = 0;
      send_wait  = random_below(MAX_TAKE_DELAY + 1);
      takes++;
      if (stall_phase) begin
        stall_takes++;
      end
    end

    if (windows_left != 0) begin
      if (window_timer > 1) begin
        window_timer--;
      end else begin
        window_timer = window_period;
        if (pending) begin
          drops++;
        end
        pending                 = 1'b1;
        pending_frame           = next_frame;
        ready_cycle[next_frame] = cycle;
        next_frame++;
        windows_left--;
      end
    end

    record = '0;
    if (sending) begin
      if (send_wait != 0) begin
        send_wait--;
      end else begin
        index        = send_frame * TONES + send_tone;
        record.valid = 1'b1;
        record.first = (send_tone == 0);
        record.last  = (send_tone == TONES - 1);
        record.hdr   = stim_hdr[send_frame];
        record.i     = stim_i[index];
        record.q     = stim_q[index];
        record.flags = stim_flags[index];
        record.offset = stim_offset[index];
        send_tone++;
        if (record.last) begin
          sending = 1'b0;
        end
      end
    end

    frame_ready <= pending;
    demod_rec   <= record;
  endtask

  // Drive ready for the next cycle
  task automatic sink_step();
    if (ready_percent >= 100) begin
      tready <= 1'b1;
    end else begin
      tready <= random_below(100) < ready_percent;
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    check_stream();
    check_monitor();
    model_step();
    sink_step();
  end

  // Wait until every released frame is sent or dropped
  task automatic drain();
    while (windows_left != 0 || pending || sending || taken.size() != 0) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic run_phase(string name, int unsigned frames, int unsigned period,
                           int unsigned percent);
    int unsigned drops_before;
    int unsigned checked_before;

    if (next_frame + frames > frame_total) begin
      $fatal(1, "tb_pkt[%0d]: phase %s needs more frames", TONES, name);
    end
    $display("tb_pkt[%0d]: %s, %0d windows every %0d cycles, ready %0d%%", TONES, name, frames,
             period, percent);
    drops_before   = drops;
    checked_before = frames_checked;
    latency_max    = 0;
    window_period  = period;
    ready_percent  = percent;
    windows_left   = frames;
    drain();
    if (drops != drops_before) begin
      $fatal(1, "tb_pkt[%0d]: %s dropped %0d frames", TONES, name, drops - drops_before);
    end
    if (frames_checked - checked_before != frames) begin
      $fatal(1, "tb_pkt[%0d]: %s sent %0d of %0d frames", TONES, name,
             frames_checked - checked_before, frames);
    end
    if (latency_max > LATENCY_LIMIT) begin
      $fatal(1, "tb_pkt[%0d]: %s took %0d cycles from ready to the last beat", TONES, name,
             latency_max);
    end
    $display(
        "tb_pkt[%0d]: %s passed, %0d frames checked, at most %0d cycles from ready to last beat",
        TONES, name, frames, latency_max);
  endtask

  // Hold ready low across several windows, then release it
  task automatic run_stall();
    int unsigned drops_before;
    int unsigned checked_before;
    int unsigned takes_before;

    $display("tb_pkt[%0d]: long stall over %0d windows", TONES, STALL_WINDOWS);
    drops_before   = drops;
    checked_before = frames_checked;
    takes_before   = takes;
    window_period  = WINDOW_PERIOD;
    ready_percent  = 0;
    stall_phase    = 1'b1;
    stall_takes    = 0;
    windows_left   = STALL_WINDOWS;
    while (windows_left != 0) begin
      @(posedge clk);
    end
    repeat (WINDOW_PERIOD) @(posedge clk);
    stall_phase   = 1'b0;
    ready_percent = 100;
    drain();
    if (stall_takes > 1) begin
      $fatal(1, "tb_pkt[%0d]: %0d takes while the stream was stalled", TONES, stall_takes);
    end
    if (drops == drops_before) begin
      $fatal(1, "tb_pkt[%0d]: the stall dropped nothing", TONES);
    end
    if (frames_checked - checked_before != takes - takes_before) begin
      $fatal(1, "tb_pkt[%0d]: stall took %0d frames but sent %0d", TONES, takes - takes_before,
             frames_checked - checked_before);
    end
    if (takes - takes_before + drops - drops_before != STALL_WINDOWS) begin
      $fatal(1, "tb_pkt[%0d]: stall windows not accounted for", TONES);
    end
    $display("tb_pkt[%0d]: stall passed, %0d sent whole, %0d dropped whole", TONES,
             takes - takes_before, drops - drops_before);
  endtask

  // Reset in the middle of a frame on the stream
  task automatic run_reset();
    int unsigned checked_before;

    $display("tb_pkt[%0d]: reset in mid-frame", TONES);
    window_period = WINDOW_PERIOD;
    ready_percent = 50;
    windows_left  = 3;
    while (!(taken.size() != 0 && beat_index == frame_length[taken[0]] / 2)) begin
      @(posedge clk);
    end
    @(negedge clk);
    if (!axis.tvalid && !frame_take) begin
      $display("tb_pkt[%0d]: stream idle at the reset point", TONES);
    end
    rst_n = 1'b0;
    #1;
    if (axis.tvalid) begin
      $fatal(1, "tb_pkt[%0d]: tvalid stayed high after reset", TONES);
    end
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    checked_before = frames_checked;
    drain();
    if (frames_checked == checked_before) begin
      $fatal(1, "tb_pkt[%0d]: no frame after the reset", TONES);
    end
    $display("tb_pkt[%0d]: reset passed, %0d frames lost to reset, %0d sent whole after it", TONES,
             lost_in_reset, frames_checked - checked_before);
  endtask

  initial begin
    done          = 1'b0;
    rst_n         = 1'b0;
    rng_state     = SEED;
    window_period = WINDOW_PERIOD;
    windows_left  = 0;
    ready_percent = 100;
    stall_phase   = 1'b0;
    next_frame    = 0;
    pending       = 1'b0;
    sending       = 1'b0;
    beat_index    = 0;
    was_stalled   = 1'b0;
    tready        = 1'b0;
    frame_ready   = 1'b0;
    demod_rec     = '0;
    load_vectors();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    run_phase("always ready", 4, FAST_PERIOD, 100);
    run_phase("random 50% ready", RANDOM_FRAMES, WINDOW_PERIOD, 50);
    run_stall();
    run_reset();
    run_phase("after reset", 3, WINDOW_PERIOD, 50);

    if (frame_events != frames_checked) begin
      $fatal(1, "tb_pkt[%0d]: %0d frame events for %0d frames", TONES, frame_events,
             frames_checked);
    end
    $display("tb_pkt[%0d]: %0d frames checked, %0d dropped, %0d records through the monitor",
             TONES, frames_checked, drops, records_checked);
    done = 1'b1;
  end

endmodule

// Output path test environment

module tb_pkt_env
  import tbx_pkg::*;
  import tb_unit_pkg::*;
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
  localparam int unsigned MIXED_WINDOWS = (TONES < 256) ? 24 : 10;
  localparam int unsigned FULL_WINDOWS = (TONES < 256) ? 6 : 4;
  localparam int unsigned BOTH_WINDOWS = 6;
  localparam int unsigned SUPPRESSED_WINDOWS = 4;
  localparam int unsigned RAPID_WINDOWS = (TONES < 256) ? 48 : 16;
  localparam int unsigned RAPID_PERIOD = 4;
  localparam int unsigned RAPID_JITTER = 12;
  localparam int unsigned CHOICE_TRIALS = 16;
  localparam int unsigned CHOICE_PERIOD = TONES + 128;
  localparam int unsigned BEHIND_TRIALS = 4;
  localparam int unsigned LATENCY_LIMIT = 3000;

  // Event store as the capture unit keeps it, and the pace of its event stream
  localparam int unsigned EVENT_BANKS = 3;
  localparam int unsigned MAX_HEAD_DELAY = 2;
  localparam int unsigned MAX_ITEM_GAP = 3;
  localparam int unsigned MAX_OFFER_DELAY = 1;

  // Cycles a suppressed frame may wait once it is ready and the records before it have passed
  // the monitor, which is the reader the frame builder sees
  localparam int unsigned SUPPRESSED_WAIT_LIMIT = 2;

  // Beats the stream register and its queue hold beyond the frame store
  localparam int unsigned OUTPUT_SLACK = 4;

  typedef logic [AXIS_BITS-1:0] beat_t;

  // Frame kinds on the stream, coded with the window index as 2 x window + kind
  localparam int unsigned KIND_WINDOW = 0;
  localparam int unsigned KIND_EVENT = 1;

  // Stimulus and expected frames
  frame_hdr_t stim_hdr[$];
  logic [ACC_BITS-1:0] stim_i[$];
  logic [ACC_BITS-1:0] stim_q[$];
  logic [7:0] stim_flags[$];
  logic [RECORD_OFFSET_BITS-1:0] stim_offset[$];
  logic [EVENT_COUNT_BITS-1:0] stim_events[$];
  logic [EVENT_COUNT_BITS-1:0] stim_lost[$];
  logic [EVENT_COUNT_BITS-1:0] stim_vetoed[$];
  logic [EVENT_COUNT_BITS-1:0] stim_triggers[$];
  int unsigned stim_event_first[$];
  beat_t stim_event_beat[$];
  beat_t expect_beat[$];
  int unsigned frame_first_beat[$];
  int unsigned frame_length[$];
  int unsigned frame_total;

  // DUT
  logic rst_n;
  logic frame_ready;
  frame_hdr_t frame_hdr;
  logic frame_take;
  rec_t demod_rec;
  rec_t qmon_rec;
  mon_events_t mon_events;
  logic event_ready;
  logic [SEQ_BITS-1:0] event_seq;
  logic event_take;
  event_stream_t event_in;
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
      .frame_hdr  (frame_hdr),
      .frame_take (frame_take),
      .rec        (qmon_rec),
      .event_ready(event_ready),
      .event_seq  (event_seq),
      .event_take (event_take),
      .event_in   (event_in),
      .axis       (axis),
      .tready     (tready),
      .frame_event(frame_event)
  );

  // Test knobs
  int unsigned                window_period;
  int unsigned                period_jitter;
  bit                         stall_on_event;
  int unsigned                release_lead;
  int unsigned                release_cycle;
  int unsigned                windows_left;
  int unsigned                ready_percent;
  bit                         stall_phase;
  bit                         hold_at_tail;

  // Demodulator model state
  int unsigned                rng_state;
  int unsigned                window_timer;
  int unsigned                next_frame;
  bit                         pending;
  int unsigned                pending_frame;
  bit                         sending;
  int unsigned                send_frame;
  int unsigned                send_tone;
  int unsigned                send_wait;
  int unsigned                last_record_cycle;

  // Event store model state
  int unsigned                event_waiting        [$];
  bit                         event_streaming;
  int unsigned                event_frame;
  bit                         event_head_sent;
  int unsigned                event_next;
  int unsigned                event_wait;
  int unsigned                event_offer_wait;

  // Frames on the stream in take order, and the last one started
  int unsigned                taken                [$];
  bit                         started_any;
  logic        [SEQ_BITS-1:0] started_seq;
  int unsigned                started_kind;

  // Stream checker state
  int unsigned                beat_index;
  bit                         was_stalled;
  beat_t                      stalled_data;
  bit                         stalled_last;

  // Monitor checker state
  rec_t                       qmon_expect          [$];

  // Counts
  int unsigned                takes;
  int unsigned                drops;
  int unsigned                suppressed_released;
  int unsigned                suppressed_takes;
  int unsigned                event_released;
  int unsigned                event_takes;
  int unsigned                event_drops;
  int unsigned                frames_checked;
  int unsigned                event_frames_checked;
  int unsigned                frame_events;
  int unsigned                lost_in_reset;
  int unsigned                stall_takes;
  int unsigned                records_checked;
  int unsigned                cycle;
  int unsigned                ready_cycle          [int unsigned];
  int unsigned                latency_max;
  int unsigned                suppressed_wait_max;
  int unsigned                order_waits;
  int unsigned                offers_behind;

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

  // Tell whether sequence number a comes before b
  function automatic bit seq_before(logic [SEQ_BITS-1:0] a, logic [SEQ_BITS-1:0] b);
    return $signed(a - b) < 0;
  endfunction

  function automatic bit suppressed(int unsigned window);
    return stim_hdr[window].capture.output_sel == OUTPUT_EVENTS;
  endfunction

  function automatic int unsigned first_beat_of(int unsigned code);
    return frame_first_beat[code];
  endfunction

  function automatic int unsigned length_of(int unsigned code);
    return frame_length[code];
  endfunction

  function automatic string name_of(int unsigned code);
    return $sformatf("%s frame of window %0d", (code % 2 == KIND_EVENT) ? "event" : "window",
                     code / 2);
  endfunction

  // Read the vectors of this build
  // A header line may end with the record format and the output select, and a record line with
  // the offset, all zero when left out.
  task automatic load_vectors();
    string dir;
    string path;
    string text;
    int fd;
    int count;
    int unsigned beats;
    int unsigned length;
    frame_hdr_t header;
    logic [63:0] field[$];
    beat_t beat;

    dir  = vector_folder("tb_pkt");
    path = $sformatf("%s/stim_%0d.txt", dir, TONES);
    fd   = open_vectors("tb_pkt", path);
    frame_total = 0;
    beats = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      split_fields(text, field);
      if (field.size() == 0) begin
        continue;
      end
      if (field.size() < 7 || field.size() > 9) begin
        $fatal(1, "tb_pkt: header of window %0d in %s has %0d fields", frame_total, path,
               field.size());
      end
      while (field.size() < 9) begin
        field.push_back('0);
      end
      header = '{
          seq: field[0][SEQ_BITS-1:0],
          epoch: field[1][EPOCH_BITS-1:0],
          timestamp: field[2],
          n: field[3][WINDOW_BITS-1:0],
          win_flags: field[4][7:0],
          sweep: field[5][SWEEP_BITS-1:0],
          first: field[6][0],
          format: field[7][0],
          capture: '{on: field[8][1:0] != '0, output_sel: output_sel_e'(field[8][1:0])}
      };
      stim_hdr.push_back(header);

      // Window frame, none when suppressed
      length = (header.capture.output_sel == OUTPUT_EVENTS) ? 0
             : header.format ? frame_beats_tracked(TONES) : frame_beats(TONES);
      frame_first_beat.push_back(beats);
      frame_length.push_back(length);
      beats += length;

      for (int unsigned tone = 0; tone < TONES; tone++) begin
        count = $fgets(text, fd);
        split_fields(text, field);
        if (count <= 0 || (field.size() != 3 && field.size() != 4)) begin
          $fatal(1, "tb_pkt: %s ends inside window %0d or has a bad record line", path,
                 frame_total);
        end
        field.push_back('0);
        stim_i.push_back(field[0][ACC_BITS-1:0]);
        stim_q.push_back(field[1][ACC_BITS-1:0]);
        stim_flags.push_back(field[2][7:0]);
        stim_offset.push_back(field[3][RECORD_OFFSET_BITS-1:0]);
      end

      // Event frame while capture is on
      stim_event_first.push_back(stim_event_beat.size());
      if (header.capture.on) begin
        count = $fgets(text, fd);
        split_fields(text, field);
        if (count <= 0 || field.size() != 4 || field[0] > CFG.event_max) begin
          $fatal(1, "tb_pkt: bad event line after window %0d in %s", frame_total, path);
        end
        stim_events.push_back(field[0][EVENT_COUNT_BITS-1:0]);
        stim_lost.push_back(field[1][EVENT_COUNT_BITS-1:0]);
        stim_vetoed.push_back(field[2][EVENT_COUNT_BITS-1:0]);
        stim_triggers.push_back(field[3][EVENT_COUNT_BITS-1:0]);
        for (int unsigned item = 0; item < stim_events[frame_total]; item++) begin
          count = $fgets(text, fd);
          split_fields(text, field);
          if (count <= 0 || field.size() != 2) begin
            $fatal(1, "tb_pkt: bad event beat in window %0d in %s", frame_total, path);
          end
          stim_event_beat.push_back({field[0], field[1]});
        end
        length = event_frame_beats(stim_events[frame_total]);
      end else begin
        stim_events.push_back('0);
        stim_lost.push_back('0);
        stim_vetoed.push_back('0);
        stim_triggers.push_back('0);
        length = 0;
      end
      frame_first_beat.push_back(beats);
      frame_length.push_back(length);
      beats += length;
      frame_total++;
    end
    $fclose(fd);

    path = $sformatf("%s/expect_%0d.txt", dir, TONES);
    fd   = open_vectors("tb_pkt", path);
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
      $fatal(1, "tb_pkt: %0d beats in the windows but %0d expected beats", beats,
             expect_beat.size());
    end
    $display("tb_pkt[%0d]: loaded %0d windows and %0d event beats from %s", TONES, frame_total,
             stim_event_beat.size(), dir);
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

    if ($isunknown({axis.tvalid, frame_event, frame_take, event_take})) begin
      $fatal(1, "tb_pkt[%0d]: tvalid %b, frame event %b, takes %b %b", TONES, axis.tvalid,
             frame_event, frame_take, event_take);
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
      expected = expect_beat[first_beat_of(taken[0])+beat_index];
      if (axis.tdata !== expected) begin
        $fatal(1, "tb_pkt[%0d]: %s beat %0d is %h, expected %h", TONES, name_of(taken[0]),
               beat_index, axis.tdata, expected);
      end
      if (axis.tlast !== (beat_index == length_of(taken[0]) - 1)) begin
        $fatal(1, "tb_pkt[%0d]: tlast %0b on beat %0d of the %s", TONES, axis.tlast, beat_index,
               name_of(taken[0]));
      end
      if (axis.tlast) begin
        if (taken[0] % 2 == KIND_WINDOW && cycle - ready_cycle[taken[0]/2] > latency_max) begin
          latency_max = cycle - ready_cycle[taken[0]/2];
        end
        if (taken[0] % 2 == KIND_EVENT) begin
          event_frames_checked++;
        end
        void'(taken.pop_front());
        beat_index = 0;
        frames_checked++;
      end else begin
        beat_index++;

        // Stall with the last beats in the output queue, once the store has given them all up
        if (hold_at_tail && taken[0] % 2 == KIND_WINDOW
            && beat_index == length_of(taken[0]) - OUTPUT_SLACK) begin
          ready_percent = 0;
          hold_at_tail  = 1'b0;
        end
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

  // Check the order of a frame started on the stream against the last one and the waiting ones
  task automatic check_start(int unsigned code);
    logic        [SEQ_BITS-1:0] seq;
    int unsigned                kind;

    seq  = stim_hdr[code/2].seq;
    kind = code % 2;
    if (started_any && !(seq_before(
            started_seq, seq
        ) || (seq == started_seq && started_kind == KIND_WINDOW && kind == KIND_EVENT))) begin
      $fatal(1, "tb_pkt[%0d]: %s (sequence %h) started after sequence %h", TONES, name_of(code),
             seq, started_seq);
    end
    if (kind == KIND_WINDOW) begin
      foreach (event_waiting[entry]) begin
        if (seq_before(stim_hdr[event_waiting[entry]].seq, seq)) begin
          $fatal(1, "tb_pkt[%0d]: %s started while the event frame of window %0d waits", TONES,
                 name_of(code), event_waiting[entry]);
        end
      end
    end else if (pending && !suppressed(
            pending_frame
        ) && !seq_before(
            seq, stim_hdr[pending_frame].seq
        )) begin
      $fatal(1, "tb_pkt[%0d]: %s started while the window frame of window %0d waits", TONES,
             name_of(code), pending_frame);
    end
    started_any  = 1'b1;
    started_seq  = seq;
    started_kind = kind;
  endtask

  // Hand a window frame over on a take
  task automatic take_window();
    int unsigned queued;
    int unsigned since;

    if (!pending || !frame_ready) begin
      $fatal(1, "tb_pkt[%0d]: take without a ready frame", TONES);
    end
    if (sending) begin
      $fatal(1, "tb_pkt[%0d]: take while records are still sent", TONES);
    end
    if (suppressed(pending_frame)) begin
      // Time the take from the later of the frame's ready and the last record reaching the builder
      since = ready_cycle[pending_frame];
      if (last_record_cycle + QMON_LATENCY > since) begin
        since = last_record_cycle + QMON_LATENCY;
      end
      if (cycle - since > SUPPRESSED_WAIT_LIMIT) begin
        $fatal(1, "tb_pkt[%0d]: suppressed frame of window %0d waited %0d cycles", TONES,
               pending_frame, cycle - since);
      end
      if (cycle - since > suppressed_wait_max) begin
        suppressed_wait_max = cycle - since;
      end
      suppressed_takes++;
    end else begin
      queued = 0;
      foreach (taken[entry]) begin
        queued += length_of(taken[entry]);
      end
      if (queued > beat_index + OUTPUT_SLACK) begin
        $fatal(1, "tb_pkt[%0d]: take with %0d beats still queued", TONES, queued - beat_index);
      end
      check_start(2 * pending_frame + KIND_WINDOW);
      taken.push_back(2 * pending_frame + KIND_WINDOW);
      takes++;
      if (stall_phase) begin
        stall_takes++;
      end
    end
    pending    = 1'b0;
    sending    = 1'b1;
    send_frame = pending_frame;
    send_tone  = 0;
    send_wait  = random_below(MAX_TAKE_DELAY + 1);
  endtask

  // Start the event stream of the offered event frame on its take
  task automatic take_event();
    int unsigned queued;

    if (!event_ready || event_streaming || event_waiting.size() == 0) begin
      $fatal(1, "tb_pkt[%0d]: event take without an offered event frame", TONES);
    end
    queued = 0;
    foreach (taken[entry]) begin
      queued += length_of(taken[entry]);
    end
    if (queued > beat_index + OUTPUT_SLACK) begin
      $fatal(1, "tb_pkt[%0d]: event take with %0d beats still queued", TONES, queued - beat_index);
    end
    event_frame = event_waiting.pop_front();
    check_start(2 * event_frame + KIND_EVENT);
    taken.push_back(2 * event_frame + KIND_EVENT);
    event_takes++;
    if (stall_phase) begin
      stall_takes++;
    end
    if (stall_on_event) begin
      ready_percent  = 0;
      stall_on_event = 1'b0;
      release_cycle  = 0;
    end
    event_streaming = 1'b1;
    event_head_sent = 1'b0;
    event_next      = 0;
    event_wait      = random_below(MAX_HEAD_DELAY + 1);
  endtask

  // Complete a window, dropping the frames that found no room as the result and event banks do
  task automatic complete_window();
    if (pending) begin
      if (suppressed(pending_frame)) begin
        $fatal(1, "tb_pkt[%0d]: suppressed frame of window %0d was not taken", TONES,
               pending_frame);
      end
      drops++;
    end
    pending                 = 1'b1;
    pending_frame           = next_frame;
    ready_cycle[next_frame] = cycle;
    if (suppressed(next_frame)) begin
      suppressed_released++;

      // Count offers made while the records of the last take have still to reach the builder
      if (sending || cycle < last_record_cycle + QMON_LATENCY) begin
        offers_behind++;
      end
    end

    if (stim_hdr[next_frame].capture.on) begin
      if (event_waiting.size() + int'(event_streaming) >= EVENT_BANKS) begin
        void'(event_waiting.pop_front());
        event_drops++;
      end
      event_waiting.push_back(next_frame);
      event_released++;
    end
    next_frame++;
    windows_left--;
  endtask

  // Drive the next item of the event stream, a head and then the events with gaps
  function automatic event_stream_t event_item();
    event_stream_t item;
    int unsigned   count;

    item = '0;
    if (!event_streaming) begin
      return item;
    end
    if (event_wait != 0) begin
      event_wait--;
      return item;
    end
    count = stim_events[event_frame];
    item.valid = 1'b1;
    if (!event_head_sent) begin
      item.head = 1'b1;
      item.last = (count == 0);
      item.hdr = '{
          hdr: stim_hdr[event_frame],
          events: stim_events[event_frame],
          lost: stim_lost[event_frame],
          vetoed: stim_vetoed[event_frame],
          triggers: stim_triggers[event_frame]
      };
      item.beat = {random_next(), random_next(), random_next(), random_next()};
      event_head_sent = 1'b1;
      event_wait = 1 + random_below(MAX_ITEM_GAP + 1);
    end else begin
      // Fill the header of an event item with noise, since only the head's header counts
      item.hdr  = event_hdr_t'({8{random_next()}});
      item.beat = stim_event_beat[stim_event_first[event_frame]+event_next];
      item.last = (event_next == count - 1);
      event_next++;
      event_wait = (random_below(2) == 0) ? 0 : random_below(MAX_ITEM_GAP + 1);
    end
    if (item.last) begin
      event_streaming  = 1'b0;
      event_offer_wait = 1 + random_below(MAX_OFFER_DELAY + 1);
    end
    return item;
  endfunction

  // Release windows, hand frames over on a take and drive records and event items
  task automatic model_step();
    rec_t record;
    int unsigned index;

    if (!rst_n) begin
      if (pending) begin
        lost_in_reset++;
      end
      lost_in_reset += event_waiting.size() + int'(event_streaming);
      event_waiting.delete();
      event_streaming = 1'b0;
      pending = 1'b0;
      sending = 1'b0;

      // Complete a window in the first cycle after reset
      window_timer = 1;
      frame_ready <= 1'b0;
      event_ready <= 1'b0;
      event_in    <= '0;
      demod_rec   <= '0;
      return;
    end

    // Count the cycles the two kinds wait on each other
    if (frame_ready && event_ready && !frame_take && !event_take && !suppressed(
            pending_frame
        )) begin
      order_waits++;
    end

    if (frame_take) begin
      take_window();
    end
    if (event_take) begin
      take_event();
    end

    if (windows_left != 0) begin
      if (window_timer > 1) begin
        window_timer--;
      end else begin
        window_timer = window_period + random_below(period_jitter + 1);
        complete_window();

        // Release a stall set by an event take a chosen number of cycles before the next window
        if (ready_percent == 0 && release_lead != 0 && release_cycle == 0) begin
          release_cycle = cycle + window_period - release_lead;
        end
      end
    end

    record = '0;
    if (sending) begin
      if (send_wait != 0) begin
        send_wait--;
      end else begin
        index         = send_frame * TONES + send_tone;
        record.valid  = 1'b1;
        record.first  = (send_tone == 0);
        record.last   = (send_tone == TONES - 1);
        record.hdr    = stim_hdr[send_frame];
        record.i      = stim_i[index];
        record.q      = stim_q[index];
        record.flags  = stim_flags[index];
        record.offset = stim_offset[index];
        send_tone++;
        if (record.last) begin
          sending = 1'b0;
          last_record_cycle = cycle;
        end
      end
    end

    if (release_cycle != 0 && cycle == release_cycle) begin
      ready_percent = 100;
      release_lead  = 0;
      release_cycle = 0;
    end

    event_in <= event_item();
    if (event_offer_wait != 0 && !event_streaming) begin
      event_offer_wait--;
    end

    frame_ready <= pending;
    if (pending) begin
      frame_hdr <= stim_hdr[pending_frame];
    end
    event_ready <= !event_streaming && event_offer_wait == 0 && event_waiting.size() != 0;
    if (event_waiting.size() != 0) begin
      event_seq <= stim_hdr[event_waiting[0]].seq;
    end
    demod_rec <= record;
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

  // Wait until every released frame is sent, suppressed or dropped
  task automatic drain();
    while (windows_left != 0 || pending || sending || taken.size() != 0
           || event_waiting.size() != 0 || event_streaming) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
  endtask

  // Frames a run of windows must send, from the counts before and after it
  function automatic int unsigned frames_owed(
      int unsigned windows, int unsigned window_drops, int unsigned suppressed_count,
      int unsigned events_released, int unsigned events_dropped);
    return windows - window_drops - suppressed_count + events_released - events_dropped;
  endfunction

  task automatic run_phase(string name, int unsigned frames, int unsigned period,
                           int unsigned percent, bit allow_drops = 1'b0, bit check_latency = 1'b1);
    int unsigned drops_before;
    int unsigned event_drops_before;
    int unsigned suppressed_before;
    int unsigned released_before;
    int unsigned checked_before;
    int unsigned owed;

    if (next_frame + frames > frame_total) begin
      $fatal(1, "tb_pkt[%0d]: phase %s needs more windows", TONES, name);
    end
    $display("tb_pkt[%0d]: %s, %0d windows every %0d cycles, ready %0d%%", TONES, name, frames,
             period, percent);
    drops_before       = drops;
    event_drops_before = event_drops;
    suppressed_before  = suppressed_released;
    released_before    = event_released;
    checked_before     = frames_checked;
    latency_max        = 0;
    window_period      = period;
    ready_percent      = percent;
    windows_left       = frames;
    drain();
    if (!allow_drops && (drops != drops_before || event_drops != event_drops_before)) begin
      $fatal(1, "tb_pkt[%0d]: %s dropped %0d window and %0d event frames", TONES, name,
             drops - drops_before, event_drops - event_drops_before);
    end
    owed = frames_owed(
        frames,
        drops - drops_before,
        suppressed_released - suppressed_before,
        event_released - released_before,
        event_drops - event_drops_before
    );
    if (frames_checked - checked_before != owed) begin
      $fatal(1, "tb_pkt[%0d]: %s sent %0d of %0d frames", TONES, name,
             frames_checked - checked_before, owed);
    end
    if (check_latency && latency_max > LATENCY_LIMIT) begin
      $fatal(1, "tb_pkt[%0d]: %s took %0d cycles from ready to the last beat", TONES, name,
             latency_max);
    end
    $display(
        "tb_pkt[%0d]: %s passed, %0d frames checked (%0d event frames), %0d suppressed, %0d window and %0d event frames dropped, at most %0d cycles from ready to last beat",
        TONES, name, owed, event_released - released_before - (event_drops - event_drops_before),
        suppressed_released - suppressed_before, drops - drops_before,
        event_drops - event_drops_before, latency_max);
  endtask

  // Hold ready low across several windows, then release it
  task automatic run_stall(string name);
    int unsigned drops_before;
    int unsigned event_drops_before;
    int unsigned suppressed_before;
    int unsigned suppressed_takes_before;
    int unsigned released_before;
    int unsigned checked_before;
    int unsigned takes_before;
    int unsigned event_takes_before;
    int unsigned window_sent;
    int unsigned event_sent;

    $display("tb_pkt[%0d]: %s over %0d windows", TONES, name, STALL_WINDOWS);
    drops_before            = drops;
    event_drops_before      = event_drops;
    suppressed_before       = suppressed_released;
    suppressed_takes_before = suppressed_takes;
    released_before         = event_released;
    checked_before          = frames_checked;
    takes_before            = takes;
    event_takes_before      = event_takes;
    window_period           = WINDOW_PERIOD;
    ready_percent           = 0;
    stall_phase             = 1'b1;
    stall_takes             = 0;
    windows_left            = STALL_WINDOWS;
    while (windows_left != 0) begin
      @(posedge clk);
    end
    repeat (WINDOW_PERIOD) @(posedge clk);
    stall_phase   = 1'b0;
    ready_percent = 100;
    drain();
    window_sent = takes - takes_before;
    event_sent  = event_takes - event_takes_before;
    if (stall_takes > 1) begin
      $fatal(1, "tb_pkt[%0d]: %0d frames started while the stream was stalled", TONES, stall_takes);
    end
    if (drops == drops_before && event_drops == event_drops_before) begin
      $fatal(1, "tb_pkt[%0d]: the stall dropped nothing", TONES);
    end
    if (frames_checked - checked_before != window_sent + event_sent) begin
      $fatal(1, "tb_pkt[%0d]: stall took %0d frames but sent %0d", TONES, window_sent + event_sent,
             frames_checked - checked_before);
    end
    if (window_sent + drops - drops_before + suppressed_released - suppressed_before
        != STALL_WINDOWS) begin
      $fatal(1, "tb_pkt[%0d]: stall windows not accounted for", TONES);
    end
    if (suppressed_takes - suppressed_takes_before != suppressed_released - suppressed_before) begin
      $fatal(1, "tb_pkt[%0d]: %0d of %0d suppressed frames taken in the stall", TONES,
             suppressed_takes - suppressed_takes_before, suppressed_released - suppressed_before);
    end
    if (event_sent + event_drops - event_drops_before != event_released - released_before) begin
      $fatal(1, "tb_pkt[%0d]: stall event frames not accounted for", TONES);
    end
    $display(
        "tb_pkt[%0d]: %s passed, %0d window and %0d event frames sent whole, %0d and %0d dropped whole, %0d suppressed",
        TONES, name, window_sent, event_sent, drops - drops_before,
        event_drops - event_drops_before, suppressed_released - suppressed_before);
  endtask

  // Free the FIFO near the cycle in which a drop replaces the waiting window frame
  // Each trial stalls the stream under an event frame, lets a window frame and its event frame
  // wait behind it, and releases the stream a swept number of cycles before the next window
  // completes. When the FIFO frees as the window frame is replaced, the event frame of the
  // earlier window must go first.
  task automatic run_choice();
    int unsigned checked_before;
    int unsigned drops_before;

    $display("tb_pkt[%0d]: choice at a drop, %0d trials every %0d cycles", TONES, CHOICE_TRIALS,
             CHOICE_PERIOD);
    checked_before = frames_checked;
    drops_before   = drops;
    for (int unsigned trial = 0; trial < CHOICE_TRIALS; trial++) begin
      stall_on_event = 1'b1;
      release_lead   = trial + 1;
      release_cycle  = 0;
      window_period  = CHOICE_PERIOD;
      ready_percent  = 100;
      windows_left   = 3;
      drain();
      if (stall_on_event || ready_percent != 100) begin
        $fatal(1, "tb_pkt[%0d]: choice trial %0d never stalled or released", TONES, trial);
      end
    end
    $display("tb_pkt[%0d]: choice at a drop passed, %0d frames checked, %0d window frames dropped",
             TONES, frames_checked - checked_before, drops - drops_before);
  endtask

  // Hold the next frame whole in the store behind a stalled frame
  // A take needs every beat of the frame before it read from the store, so the stall starts
  // when the last beats of the first frame fill the output queue. The store starts from reset, so
  // the second frame of record format 1 begins on its first row and reaches its top row.
  task automatic run_held();
    int unsigned checked_before;
    int unsigned drops_before;
    int unsigned queued;

    $display("tb_pkt[%0d]: whole frame in the store, 2 windows every %0d cycles from reset", TONES,
             WINDOW_PERIOD);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    checked_before = frames_checked;
    drops_before   = drops;
    window_period  = WINDOW_PERIOD;
    ready_percent  = 100;
    hold_at_tail   = 1'b1;
    windows_left   = 2;
    while (windows_left != 0 || pending || sending) begin
      @(posedge clk);
    end
    repeat (QMON_LATENCY + 2 * OUTPUT_SLACK) @(posedge clk);

    // Check that the second frame was taken and sits whole behind the stall
    queued = 0;
    foreach (taken[entry]) begin
      queued += length_of(taken[entry]);
    end
    queued -= beat_index;
    if (hold_at_tail || ready_percent != 0 || taken.size() != 2
        || queued != length_of(taken[1]) + OUTPUT_SLACK) begin
      $fatal(1, "tb_pkt[%0d]: stall holds %0d frames and %0d beats, not a whole frame",
             TONES, taken.size(), queued);
    end

    ready_percent = 100;
    drain();
    if (frames_checked - checked_before != 2 || drops != drops_before) begin
      $fatal(1, "tb_pkt[%0d]: whole frame in the store sent %0d frames and dropped %0d", TONES,
             frames_checked - checked_before, drops - drops_before);
    end
    $display("tb_pkt[%0d]: whole frame in the store passed, %0d beats held", TONES, queued);
  endtask

  // Offer a suppressed frame while the records of a late take still arrive
  // Each trial stalls the stream under the event frame of its first window, so the second
  // window's frame waits for room, and releases the stream half a frame of records before the
  // third window completes. The third window is suppressed, and its frame must wait until the
  // second frame's last record has passed the monitor.
  task automatic run_behind();
    int unsigned checked_before;
    int unsigned offers_before;

    $display("tb_pkt[%0d]: suppressed behind records, %0d trials every %0d cycles", TONES,
             BEHIND_TRIALS, WINDOW_PERIOD);
    checked_before = frames_checked;
    offers_before  = offers_behind;
    for (int unsigned trial = 0; trial < BEHIND_TRIALS; trial++) begin
      stall_on_event = 1'b1;
      release_lead   = TONES / 2;
      release_cycle  = 0;
      window_period  = WINDOW_PERIOD;
      ready_percent  = 100;
      windows_left   = 3;
      drain();
      if (stall_on_event || ready_percent != 100) begin
        $fatal(1, "tb_pkt[%0d]: trial %0d behind records never stalled or released", TONES, trial);
      end
    end
    if (offers_behind - offers_before != BEHIND_TRIALS) begin
      $fatal(1, "tb_pkt[%0d]: %0d of %0d suppressed frames offered behind records", TONES,
             offers_behind - offers_before, BEHIND_TRIALS);
    end
    $display("tb_pkt[%0d]: suppressed behind records passed, %0d frames checked", TONES,
             frames_checked - checked_before);
  endtask

  // Reset in the middle of a frame on the stream
  task automatic run_reset();
    int unsigned checked_before;

    $display("tb_pkt[%0d]: reset in mid-frame", TONES);
    window_period = WINDOW_PERIOD;
    ready_percent = 50;
    windows_left  = 3;
    while (!(taken.size() != 0 && beat_index == length_of(
        taken[0]
    ) / 2)) begin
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
    done             = 1'b0;
    rst_n            = 1'b0;
    rng_state        = SEED;
    window_period    = WINDOW_PERIOD;
    period_jitter    = 0;
    stall_on_event   = 1'b0;
    release_lead     = 0;
    release_cycle    = 0;
    windows_left     = 0;
    ready_percent    = 100;
    stall_phase      = 1'b0;
    hold_at_tail     = 1'b0;
    offers_behind    = 0;
    next_frame       = 0;
    pending          = 1'b0;
    sending          = 1'b0;
    event_streaming  = 1'b0;
    event_offer_wait = 0;
    started_any      = 1'b0;
    beat_index       = 0;
    was_stalled      = 1'b0;
    tready           = 1'b0;
    frame_ready      = 1'b0;
    frame_hdr        = '0;
    event_ready      = 1'b0;
    event_seq        = '0;
    event_in         = '0;
    demod_rec        = '0;
    load_vectors();
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Window frames only
    run_phase("always ready", 4, FAST_PERIOD, 100);
    run_phase("random 50% ready", RANDOM_FRAMES, WINDOW_PERIOD, 50);
    run_stall("long stall");
    run_reset();
    run_phase("after reset", 3, WINDOW_PERIOD, 50);

    // Event frames beside and instead of window frames
    run_phase("both kinds, always ready", BOTH_WINDOWS, WINDOW_PERIOD, 100);
    run_phase("mixed output, random ready", MIXED_WINDOWS, WINDOW_PERIOD, 50, 1'b1, 1'b0);
    run_phase("full event frames, random ready", FULL_WINDOWS, WINDOW_PERIOD, 50, 1'b1, 1'b0);
    run_stall("long stall with both kinds");
    run_phase("suppressed only", SUPPRESSED_WINDOWS, WINDOW_PERIOD, 50);

    // Complete windows every few cycles, so that drops replace the waiting frames of both kinds
    // while the frame builder chooses between them
    period_jitter = RAPID_JITTER;
    run_phase("rapid windows", RAPID_WINDOWS, RAPID_PERIOD, 50, 1'b1, 1'b0);
    period_jitter = 0;
    run_choice();
    run_held();
    run_behind();
    if (next_frame != frame_total) begin
      $fatal(1, "tb_pkt[%0d]: %0d of %0d windows run", TONES, next_frame, frame_total);
    end

    if (frame_events != frames_checked) begin
      $fatal(1, "tb_pkt[%0d]: %0d frame events for %0d frames", TONES, frame_events,
             frames_checked);
    end
    if (event_frames_checked == 0 || suppressed_takes == 0 || order_waits == 0) begin
      $fatal(1, "tb_pkt[%0d]: %0d event frames, %0d suppressed frames, %0d cycles of choice",
             TONES, event_frames_checked, suppressed_takes, order_waits);
    end
    $display(
        "tb_pkt[%0d]: %0d frames checked (%0d event frames), %0d suppressed (taken at most %0d cycles after the reader was free), %0d window and %0d event frames dropped, %0d records through the monitor",
        TONES, frames_checked, event_frames_checked, suppressed_takes, suppressed_wait_max, drops,
        event_drops, records_checked);
    done = 1'b1;
  end

endmodule

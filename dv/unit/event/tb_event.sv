// Event store unit testbench

module tb_event_env
  import tbx_pkg::*;
  import tb_unit_pkg::*;
#(
    parameter cfg_t CFG = CFG_SMALL,
    parameter logic [31:0] SEED = 32'h1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned faults
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned EVENT_MAX = CFG.event_max;
  localparam int READY_REL = PAIRS + TRACK_LEAD + 1;
  localparam int HEADER_BITS = 256;
  localparam int READ_LIMIT = EVENT_MAX + 16;
  localparam int MISMATCH_PRINTS = 30;
  localparam logic [7:0] EVENT_FORMAT = 8'd2;

  typedef struct {
    longint       cycle;
    int           stage;
    logic         on;
    frame_hdr_t   hdr;
    capture_cfg_t cfg;
    event_pair_t  pairs[];
  } window_t;

  typedef struct {
    longint                 cycle;
    longint                 seq;
    logic [HEADER_BITS-1:0] head;
    logic [AXIS_BITS-1:0]   beats[$];
  } take_t;

  typedef struct {
    longint cycle;
    int     length;
  } reset_t;

  typedef struct {
    longint cycle;
    int     sent;
    int     lost;
    int     vetoed;
    int     coincident;
    int     drop;
  } check_t;

  logic rst_n;
  logic drain_start;
  frame_hdr_t drain_hdr;
  capture_cfg_t cfg;
  event_pair_t event_pair;
  logic event_ready;
  logic [SEQ_BITS-1:0] event_seq;
  logic event_take;
  event_stream_t stream;
  event_status_t status;

  tbx_event #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .drain_start(drain_start),
      .drain_hdr  (drain_hdr),
      .cfg        (cfg),
      .event_pair (event_pair),
      .event_ready(event_ready),
      .event_seq  (event_seq),
      .event_take (event_take),
      .stream     (stream),
      .status     (status)
  );

  string label;
  string vectors;
  logic [31:0] rng;

  // Stimulus and expected values, each in cycle order
  window_t windows[$];
  take_t takes[$];
  reset_t resets[$];
  check_t checks[$];
  longint end_cycle;

  // Progress
  longint cycle;
  longint edges;
  int window_index;
  longint drain_cycle;
  int drain_stage;
  bit window_live;
  int reset_left;
  int reset_edges;
  bit reading;
  bit read_checked;
  take_t read;
  int read_items;
  longint read_start;
  longint head_cycle;
  int sum_sent;
  int sum_lost;
  int sum_vetoed;
  int sum_coincident;
  int sum_drop;
  int frames_checked;
  int items_checked;
  int idle_slots;
  int checks_done;
  int resets_done;
  int reads_cut;

  function automatic void fault(string message);
    faults++;
    if (faults <= MISMATCH_PRINTS)
      $display("ERROR tb_event[%s]: cycle %0d: %s", label, cycle, message);
  endfunction

  function automatic logic [31:0] next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  // Random payload for the inputs that the event store must not take
  function automatic event_pair_t junk_pair();
    logic [(($bits(event_pair_t) + 31) / 32) * 32 - 1:0] wide;
    for (int i = 0; i < $bits(wide) / 32; i++) wide[32*i+:32] = next_random();
    junk_pair = event_pair_t'(wide[$bits(event_pair_t)-1:0]);
    junk_pair.valid = 1'b0;
  endfunction

  function automatic frame_hdr_t junk_hdr();
    logic [(($bits(frame_hdr_t) + 31) / 32) * 32 - 1:0] wide;
    for (int i = 0; i < $bits(wide) / 32; i++) wide[32*i+:32] = next_random();
    return frame_hdr_t'(wide[$bits(frame_hdr_t)-1:0]);
  endfunction

  function automatic capture_cfg_t junk_cfg();
    logic [63:0] wide = {next_random(), next_random()};
    return capture_cfg_t'(wide[$bits(capture_cfg_t)-1:0]);
  endfunction

  // Bytes 0 to 31 of the frame as the frame builder writes them from the head item
  function automatic logic [HEADER_BITS-1:0] head_bytes(event_hdr_t hdr);
    return {
      hdr.triggers,
      hdr.vetoed,
      hdr.lost,
      hdr.events,
      hdr.hdr.sweep,
      EVENT_FORMAT,
      5'd0,
      hdr.hdr.win_flags[2:0],
      16'(TONES),
      hdr.hdr.n,
      hdr.hdr.timestamp,
      hdr.hdr.epoch,
      hdr.hdr.seq
    };
  endfunction

  // Check every output in every cycle
  task automatic check_cycle();
    if (rst_n !== 1'b1) begin
      reset_edges++;
      if (reset_edges > 1) begin
        if (stream.valid !== 1'b0) fault($sformatf("stream.valid %b in reset", stream.valid));
        if (event_ready !== 1'b0) fault($sformatf("event_ready %b in reset", event_ready));
        if (status !== '0) fault($sformatf("status %b in reset", status));
      end
      return;
    end
    reset_edges = 0;

    if ($isunknown({stream.valid, event_ready, status})) begin
      fault($sformatf(
            "unknown control output: valid %b ready %b status %b", stream.valid, event_ready, status
            ));
      return;
    end

    // Sum the counter pulses
    sum_sent += int'(status.sent);
    sum_lost += int'(status.lost);
    sum_vetoed += int'(status.vetoed);
    sum_coincident += int'(status.coincident);
    sum_drop += int'(status.drop);
    if (status.lost > 2'd2) fault($sformatf("lost %0d in one cycle", status.lost));

    // Offer no frame while one is read
    if (reading && cycle > read_start && event_ready)
      fault("event_ready high while a frame is read");

    if (!stream.valid) begin
      if (reading && cycle > read_start + READ_LIMIT)
        fault($sformatf(
              "frame %0d still not ended %0d cycles after its take", read.seq, cycle - read_start));
      return;
    end

    if (!reading) begin
      fault("item outside a frame");
      return;
    end
    if ($isunknown(
            {stream.head, stream.last, stream.hdr}
        ) || (!stream.head && $isunknown(
            stream.beat
        )))
      fault($sformatf("item %0d of frame %0d has unknown bits", read_items, read.seq));
    if (read_items == 0) begin
      if (!stream.head) fault($sformatf("frame %0d starts without its head", read.seq));
      if (stream.hdr.hdr.capture.on !== 1'b1 || stream.hdr.hdr.capture.output_sel == OUTPUT_WINDOWS)
        fault($sformatf("frame %0d of a window with capture off or output select WINDOWS", read.seq
              ));
      if (head_bytes(stream.hdr) !== read.head)
        fault($sformatf(
              "frame %0d head\n    seen     %064h\n    expected %064h",
              read.seq,
              head_bytes(
                  stream.hdr
              ),
              read.head
              ));
      head_cycle = cycle;
    end else begin
      if (stream.head) fault($sformatf("frame %0d: second head at item %0d", read.seq, read_items));
      if (read_items == 1 && cycle < head_cycle + 2)
        fault($sformatf(
              "frame %0d: first event %0d cycles after the head", read.seq, cycle - head_cycle));
      if (read_items > read.beats.size()) begin
        fault($sformatf(
              "frame %0d: item %0d beyond its %0d events", read.seq, read_items, read.beats.size()
              ));
      end else if (stream.beat !== read.beats[read_items-1]) begin
        fault($sformatf(
              "frame %0d event %0d\n    seen     %032h\n    expected %032h",
              read.seq,
              read_items - 1,
              stream.beat,
              read.beats[read_items-1]
              ));
      end else begin
        items_checked++;
      end
    end
    read_items++;
    if (stream.last) begin
      if (read_items != read.beats.size() + 1)
        fault($sformatf(
              "frame %0d ended after %0d items, expected %0d",
              read.seq,
              read_items,
              read.beats.size() + 1
              ));
      else frames_checked++;
      reading = 1'b0;
    end else if (read_items > read.beats.size()) begin
      fault($sformatf("frame %0d: item %0d without last", read.seq, read_items - 1));
    end
  endtask

  always @(posedge clk) begin
    edges++;
    if (edges > 1) check_cycle();
    cycle <= cycle + 1;
  end

  // Drive the inputs of this cycle, at a falling edge
  task automatic drive_cycle();
    window_t w;
    int rel;

    if ((resets.size() > 0 && resets[0].cycle < cycle) || (checks.size() > 0 && checks[0].cycle < cycle) ||
        (takes.size() > 0 && takes[0].cycle < cycle) ||
        (windows.size() > window_index && windows[window_index].cycle < cycle))
      $fatal(1, "tb_event[%s]: cycle %0d: a command of an earlier cycle was missed", label, cycle);

    // Reset with every input idle
    if (resets.size() > 0 && resets[0].cycle == cycle) begin
      reset_left = resets[0].length;
      void'(resets.pop_front());
      resets_done++;
      if (reading) reads_cut++;
      reading = 1'b0;
      window_live = 1'b0;
      sum_sent = 0;
      sum_lost = 0;
      sum_vetoed = 0;
      sum_coincident = 0;
      sum_drop = 0;
      $display("tb_event[%s]: reset at cycle %0d for %0d cycles", label, cycle, reset_left);
    end
    rst_n = (reset_left == 0);
    if (reset_left > 0) reset_left--;

    // Compare the counter sums of the cycles before this one
    if (checks.size() > 0 && checks[0].cycle == cycle) begin
      check_t wanted = checks.pop_front();
      if (sum_sent != wanted.sent || sum_lost != wanted.lost || sum_vetoed != wanted.vetoed ||
          sum_coincident != wanted.coincident || sum_drop != wanted.drop)
        fault($sformatf(
              "counted sent %0d lost %0d vetoed %0d coincident %0d drops %0d, expected %0d %0d %0d %0d %0d",
              sum_sent,
              sum_lost,
              sum_vetoed,
              sum_coincident,
              sum_drop,
              wanted.sent,
              wanted.lost,
              wanted.vetoed,
              wanted.coincident,
              wanted.drop
              ));
      checks_done++;
      sum_sent = 0;
      sum_lost = 0;
      sum_vetoed = 0;
      sum_coincident = 0;
      sum_drop = 0;
    end

    // Start a drain, hold its header until its frame is offered, and give the settings in the start
    // cycle only
    drain_start = 1'b0;
    if (windows.size() > window_index && windows[window_index].cycle == cycle) begin
      drain_cycle = cycle;
      drain_stage = windows[window_index].stage;
      window_live = 1'b1;
      window_index++;
      drain_start = 1'b1;
    end
    if (window_index > 0) w = windows[window_index-1];
    rel = int'(cycle - drain_cycle);
    if (window_index > 0 && rel >= 0 && rel <= READY_REL) drain_hdr = w.hdr;
    else drain_hdr = junk_hdr();
    cfg = drain_start ? w.cfg : junk_cfg();

    // Drive the event pairs as the capture unit does
    if (window_live && rel >= drain_stage && rel < drain_stage + int'(PAIRS)) begin
      event_pair = w.pairs[rel-drain_stage];
    end else begin
      event_pair = junk_pair();
    end

    // Take the offered frame in a reader slot, or see that none is offered
    event_take = 1'b0;
    if (takes.size() > 0 && takes[0].cycle == cycle) begin
      take_t slot = takes.pop_front();
      if (slot.seq < 0) begin
        if (event_ready !== 1'b0)
          fault($sformatf("frame %0d offered where none was expected", event_seq));
        idle_slots++;
      end else if (event_ready !== 1'b1) begin
        fault($sformatf("no frame offered, expected frame %0d", slot.seq));
      end else begin
        if (event_seq !== SEQ_BITS'(slot.seq))
          fault($sformatf("frame %0d offered, expected %0d", event_seq, slot.seq));
        event_take = 1'b1;
        reading = 1'b1;
        read = slot;
        read_items = 0;
        read_start = cycle;
      end
    end
  endtask

  // Read every line of the vector file into the queues
  task automatic read_vectors();
    string path;
    string line;
    string keyword;
    int fd;
    int line_number;
    int items;
    longint value[24];
    window_t w;
    take_t slot;
    event_pair_t pair;
    int pair_index;
    int low_left;
    int high_left;
    logic [AXIS_BITS-1:0] beat;
    logic [HEADER_BITS-1:0] head;
    logic [TIME_BITS-1:0] stamp;

    path = $sformatf("%s/event_%0d.txt", vectors, TONES);
    fd   = open_vectors($sformatf("tb_event[%s]", label), path);
    line_number = 0;
    end_cycle   = -1;
    while (next_command(fd, line, keyword, line_number)) begin
      case (keyword)
        "build": begin
          items = $sscanf(line, "%s %d %d %d", keyword, value[0], value[1], value[2]);
          if (value[0] != TONES || value[1] != EVENT_MAX)
            $fatal(
                1,
                "tb_event[%s]: vectors are for %0d tones and %0d events",
                label,
                value[0],
                value[1]
            );
          $display("tb_event[%s]: %0d windows from %s", label, value[2], path);
        end
        "reset": begin
          items = $sscanf(line, "%s %d %d", keyword, value[0], value[1]);
          resets.push_back('{cycle: value[0], length: int'(value[1])});
        end
        "check": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d %d",
              keyword,
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              value[5]
          );
          if (items != 7) $fatal(1, "tb_event[%s]: line %0d: bad check", label, line_number);
          checks.push_back('{cycle: value[0], sent: int'(value[1]), lost: int'(value[2]),
                           vetoed: int'(value[3]), coincident: int'(value[4]),
                           drop: int'(value[5])});
        end
        "window": begin
          items = $sscanf(
              line,
              "%s %d %d %d %d %d %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
              keyword,
              value[0],
              value[1],
              value[2],
              value[3],
              value[4],
              stamp,
              value[6],
              value[7],
              value[8],
              value[9],
              value[10],
              value[11],
              value[12],
              value[13],
              value[14],
              value[15],
              value[16],
              value[17],
              value[18],
              value[19]
          );
          if (items != 21) $fatal(1, "tb_event[%s]: line %0d: bad window", label, line_number);
          w.cycle = value[0];
          w.stage = int'(value[1]);
          w.on = 1'(value[2]);
          w.hdr.seq = SEQ_BITS'(value[3]);
          w.hdr.epoch = EPOCH_BITS'(value[4]);
          w.hdr.timestamp = stamp;
          w.hdr.n = WINDOW_BITS'(value[6]);
          w.hdr.win_flags = 8'(value[7]);
          w.hdr.sweep = SWEEP_BITS'(value[8]);
          w.hdr.first = 1'(value[9]);
          w.hdr.format = 1'(value[10]);
          w.hdr.capture.on = w.on;
          w.hdr.capture.output_sel = output_sel_e'(value[11]);
          w.cfg.negative = 1'(value[12]);
          w.cfg.veto = 1'(value[13]);
          w.cfg.gain = 4'(value[14]);
          w.cfg.end_shift = 4'(value[15]);
          w.cfg.holdoff = PULSE_COUNT_BITS'(value[16]);
          w.cfg.max_length = PULSE_COUNT_BITS'(value[17]);
          w.cfg.warmup = PULSE_COUNT_BITS'(value[18]);
          w.cfg.coincidence = COINCIDENCE_BITS'(value[19]);
          w.pairs = new[PAIRS];
          for (int k = 0; k < int'(PAIRS); k++) begin
            pair = junk_pair();
            pair.valid = 1'b1;
            pair.first = (k == 0);
            pair.last = (k == int'(PAIRS) - 1);
            pair.triggers = '0;
            pair.low_valid = 1'b0;
            pair.high_valid = 1'b0;
            w.pairs[k] = pair;
          end
          low_left   = 0;
          high_left  = 0;
          pair_index = 0;
          forever begin
            if ($fgets(line, fd) <= 0)
              $fatal(1, "tb_event[%s]: vectors end inside a window", label);
            line_number++;
            items = $sscanf(line, "%s", keyword);
            if (keyword == "end_window") break;
            if (keyword == "pair") begin
              items =
                  $sscanf(line, "%s %d %d %d %d", keyword, value[0], value[1], value[2], value[3]);
              if (items != 5) $fatal(1, "tb_event[%s]: line %0d: bad pair", label, line_number);
              pair_index = int'(value[0]);
              w.pairs[pair_index].triggers = 2'(value[1]);
              low_left = int'(value[2]);
              high_left = int'(value[3]);
              w.pairs[pair_index].low_valid = 1'(low_left);
              w.pairs[pair_index].high_valid = 1'(high_left);
            end else if (keyword == "event") begin
              event_t event_value;
              items = $sscanf(
                  line,
                  "%s %d %d %d %d %d %d %d %d %d %d",
                  keyword,
                  value[0],
                  value[1],
                  value[2],
                  value[3],
                  value[4],
                  value[5],
                  value[6],
                  value[7],
                  value[8],
                  value[9]
              );
              if (items != 11) $fatal(1, "tb_event[%s]: line %0d: bad event", label, line_number);
              event_value.tone = TONE_INDEX_BITS'(value[0]);
              event_value.trigger_seq = EVENT_SEQ_BITS'(value[1]);
              event_value.length = PULSE_COUNT_BITS'(value[2]);
              event_value.peak_pos = PULSE_COUNT_BITS'(value[3]);
              event_value.truncated = 1'(value[4]);
              event_value.flagged = 1'(value[5]);
              event_value.retuned = 1'(value[6]);
              event_value.peak = PEAK_BITS'(value[7]);
              event_value.area = AREA_BITS'(value[8]);
              event_value.baseline = BASELINE_BITS'(value[9]);
              if (low_left > 0) begin
                w.pairs[pair_index].low = event_value;
                low_left--;
              end else if (high_left > 0) begin
                w.pairs[pair_index].high = event_value;
                high_left--;
              end else begin
                $fatal(1, "tb_event[%s]: line %0d: event without its pair", label, line_number);
              end
            end else begin
              $fatal(1, "tb_event[%s]: line %0d: %s inside a window", label, line_number, keyword);
            end
          end
          windows.push_back(w);
        end
        "take": begin
          items = $sscanf(line, "%s %d %d %d", keyword, value[0], value[1], value[2]);
          if (items != 4) $fatal(1, "tb_event[%s]: line %0d: bad take", label, line_number);
          slot.cycle = value[0];
          slot.seq   = value[1];
          slot.beats.delete();
          slot.head = '0;
          for (int k = 0; k < int'(value[2]); k++) begin
            void'($fgets(line, fd));
            line_number++;
            if (k == 0) begin
              items = $sscanf(line, "%s %h", keyword, head);
              if (items != 2 || keyword != "head")
                $fatal(1, "tb_event[%s]: line %0d: bad head", label, line_number);
              slot.head = head;
            end else begin
              items = $sscanf(line, "%s %h", keyword, beat);
              if (items != 2 || keyword != "beat")
                $fatal(1, "tb_event[%s]: line %0d: bad beat", label, line_number);
              slot.beats.push_back(beat);
            end
          end
          takes.push_back(slot);
        end
        "end": begin
          items = $sscanf(line, "%s %d", keyword, value[0]);
          end_cycle = value[0];
        end
        default:
        $fatal(1, "tb_event[%s]: line %0d: unknown command %s", label, line_number, keyword);
      endcase
    end
    $fclose(fd);
    if (end_cycle < 0) $fatal(1, "tb_event[%s]: vectors have no end", label);
  endtask

  initial begin
    label = $sformatf("%0d", TONES);
    rng = SEED;
    faults = 0;
    done = 1'b0;
    cycle = 0;
    edges = 0;
    window_index = 0;
    drain_cycle = -1000000;
    drain_stage = 0;
    window_live = 1'b0;
    reset_left = 0;
    reset_edges = 0;
    reading = 1'b0;
    vectors = vector_folder("tb_event");
    read_vectors();
    $display(
        "tb_event[%s]: %0d windows, %0d reader slots, %0d checks, %0d resets, ending at cycle %0d",
        label, windows.size(), takes.size(), checks.size(), resets.size(), end_cycle);

    rst_n = 1'b0;
    drain_start = 1'b0;
    drain_hdr = junk_hdr();
    cfg = junk_cfg();
    event_pair = junk_pair();
    event_take = 1'b0;
    while (cycle < end_cycle) begin
      @(negedge clk);
      drive_cycle();
      if (window_index > 0 && drain_start && window_index % 32 == 0)
        $display(
            "tb_event[%s]: %0d windows, %0d frames, %0d events checked, %0d faults",
            label,
            window_index,
            frames_checked,
            items_checked,
            faults
        );
    end
    @(negedge clk);
    if (windows.size() != window_index)
      fault($sformatf("%0d windows never drained", windows.size() - window_index));
    if (takes.size() != 0 || checks.size() != 0 || resets.size() != 0)
      fault($sformatf(
            "%0d slots, %0d checks and %0d resets left at the end",
            takes.size(),
            checks.size(),
            resets.size()
            ));
    if (reading) fault($sformatf("frame %0d never ended", read.seq));
    $display("tb_event[%s]: %0d frames and %0d events checked, %0d empty slots, %0d counter checks",
             label, frames_checked, items_checked, idle_slots, checks_done);
    $display("tb_event[%s]: %0d resets, %0d of them in a read, %0d faults", label, resets_done,
             reads_cut, faults);
    done = 1'b1;
  end

endmodule

module tb_event;
  import tbx_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_500_000;

  logic clk;
  logic small_done;
  logic product_done;
  int unsigned small_faults;
  int unsigned product_faults;
  int unsigned cycle;

  // Both builds side by side on one clock
  tb_event_env #(
      .CFG (CFG_SMALL),
      .SEED(32'h5bd1_e995)
  ) u_small (
      .clk   (clk),
      .done  (small_done),
      .faults(small_faults)
  );

  tb_event_env #(
      .CFG (CFG_PRODUCT),
      .SEED(32'h1b87_3593)
  ) u_product (
      .clk   (clk),
      .done  (product_done),
      .faults(product_faults)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung run
  tb_watchdog #(
      .BENCH ("tb_event"),
      .CYCLES(WATCHDOG_CYCLES)
  ) u_watchdog (
      .clk   (clk),
      .detail($sformatf(", builds done %b %b, faults %0d %0d", small_done, product_done, small_faults,
                        product_faults)),
      .cycle (cycle)
  );

  initial begin
    $display("tb_event: start");
    wait (small_done === 1'b1 && product_done === 1'b1);
    $display("tb_event: both builds done after %0d cycles, %0d and %0d faults", cycle,
             small_faults, product_faults);
    if (small_faults != 0 || product_faults != 0)
      $fatal(1, "tb_event: %0d faults", small_faults + product_faults);
    $display("PASS tb_event");
    $finish;
  end

endmodule

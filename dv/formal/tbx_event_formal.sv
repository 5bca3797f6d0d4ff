// Event store proof harness

module tbx_event_formal
  import tbx_pkg::*;
#(
    parameter int unsigned TONES = 8,
    parameter int unsigned EVENT_MAX = 4
) (
    input logic        clk,
    input logic        rst_n,
    input logic        drain_go,
    input logic        capture_on,
    input output_sel_e output_sel,
    input logic        low_event,
    input logic        high_event,
    input logic        take_go,
    input logic        watch_window,
    input logic        watch_event,
    input logic        watch_high
);

  localparam cfg_t CFG = '{
      tones: TONES,
      taps: CFG_SMALL.taps,
      delay_depth: CFG_SMALL.delay_depth,
      desc_depth: CFG_SMALL.desc_depth,
      event_max: EVENT_MAX
  };
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned READY_CYCLE = PAIRS + TRACK_LEAD;
  localparam int unsigned PHASE_BITS = $clog2(READY_CYCLE + 1);
  localparam int unsigned PAIR_BITS = $clog2(PAIRS);
  localparam int unsigned COUNT_BITS = $clog2(TONES + 1);
  localparam int unsigned TONE_BITS = $clog2(TONES);
  localparam int unsigned TAG_BIT = 64;
  localparam int unsigned BANKS = 3;
  // Bank states of the unit
  localparam logic [1:0] BANK_FREE = 2'd0;
  localparam logic [1:0] BANK_FILL = 2'd1;
  localparam logic [1:0] BANK_WAIT = 2'd2;
  localparam logic [1:0] BANK_READ = 2'd3;

  typedef logic [COUNT_BITS-1:0] count_t;

  typedef enum logic [1:0] {
    WATCH_NONE = 2'd0,
    WATCH_HELD = 2'd1,
    WATCH_READ = 2'd2,
    WATCH_DONE = 2'd3
  } watch_state_e;

  logic                  started = 1'b0;
  logic                  drain_start;
  frame_hdr_t            drain_hdr;
  capture_cfg_t          cfg;
  event_pair_t           event_pair;
  logic                  event_ready;
  logic [  SEQ_BITS-1:0] event_seq;
  logic                  event_take;
  event_stream_t         stream;
  event_status_t         status;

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

  // Reset once at the start
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
    else assume (rst_n);
  end

  // Keep the output select legal
  always_comb assume (output_sel != output_sel_e'(2'd3));

  // Drain windows no closer than the unit allows
  // A drain may start in the cycle after t_r of the one before, far sooner than the 2N cycles
  // between real drains, so every overlap of a fill with the reader is reached. The unit's own
  // drain count times the pairs, which keeps a second counter out of the proof.
  logic [PHASE_BITS-1:0] phase;
  logic                  fill_end;
  logic                  pairs_on;
  logic [ PAIR_BITS-1:0] pair;

  assign phase       = dut.draining_q ? dut.drain_cycle_q : '0;
  assign fill_end    = dut.draining_q && (dut.drain_cycle_q == PHASE_BITS'(READY_CYCLE));
  assign drain_start = drain_go && !dut.draining_q;

  assign pairs_on = (phase >= PHASE_BITS'(STAGE_EVENT)) && (phase < PHASE_BITS'(STAGE_EVENT + PAIRS));
  assign pair = PAIR_BITS'(phase - PHASE_BITS'(STAGE_EVENT));

  // Fix the window's role at its drain start
  watch_state_e watch_state;
  logic         pick_window;
  logic         window_on;
  logic         window_watched;

  assign pick_window = drain_start && (watch_state == WATCH_NONE) && watch_window;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_on      <= 1'b0;
      window_watched <= 1'b0;
    end else if (drain_start) begin
      window_on      <= capture_on;
      window_watched <= pick_window;
    end
  end

  // Mark the watched window in its header and in every one of its events
  always_comb begin
    drain_hdr                    = '0;
    drain_hdr.epoch[0]           = pick_window;
    drain_hdr.capture.on         = capture_on;
    drain_hdr.capture.output_sel = output_sel;
    cfg                          = '0;
  end

  // Hand the events of a pair STAGE_EVENT cycles after the drain pair
  always_comb begin
    event_pair            = '0;
    event_pair.valid      = pairs_on;
    event_pair.first      = pairs_on && (pair == '0);
    event_pair.last       = pairs_on && (pair == PAIR_BITS'(PAIRS - 1));
    event_pair.low_valid  = pairs_on && window_on && low_event;
    event_pair.high_valid = pairs_on && window_on && high_event;
    event_pair.low.tone   = TONE_INDEX_BITS'({pair, 1'b0});
    event_pair.high.tone  = TONE_INDEX_BITS'({pair, 1'b1});
    event_pair.low.area   = AREA_BITS'(window_watched);
    event_pair.high.area  = AREA_BITS'(window_watched);
  end

  assign event_take = take_go && event_ready;

  // Number the events of the window and count those beyond EVENT_MAX
  count_t count;
  count_t high_index;
  logic   low_kept;
  logic   high_kept;
  logic   [1:0] lost_in;
  logic   [1:0] lost_delay [2];

  assign high_index = count + count_t'(event_pair.low_valid);
  assign low_kept   = event_pair.low_valid && (count < count_t'(EVENT_MAX));
  assign high_kept  = event_pair.high_valid && (high_index < count_t'(EVENT_MAX));
  assign lost_in    = 2'(event_pair.low_valid && !low_kept) + 2'(event_pair.high_valid && !high_kept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count         <= '0;
      lost_delay[0] <= '0;
      lost_delay[1] <= '0;
    end else begin
      if (drain_start) begin
        count <= '0;
      end else if (pairs_on) begin
        count <= high_index + count_t'(event_pair.high_valid);
      end
      lost_delay[0] <= lost_in;
      lost_delay[1] <= lost_delay[0];
    end
  end

  // Follow the frames held in banks and the one being read
  // A drain that yields a frame when every bank is busy drops the oldest frame not taken.
  logic       allocate;
  logic       drop;
  logic       drop_delay;
  logic [1:0] held;
  logic       filling;
  logic       reading;
  logic       finish;

  assign allocate = drain_start && capture_on && (output_sel inside {OUTPUT_BOTH, OUTPUT_EVENTS});
  assign drop     = allocate && (3'(held) + 3'(reading) == 3'd3);
  assign finish   = stream.valid && stream.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held       <= '0;
      filling    <= 1'b0;
      reading    <= 1'b0;
      drop_delay <= 1'b0;
    end else begin
      held       <= held - 2'(event_take) + 2'(allocate) - 2'(drop);
      drop_delay <= drop;
      if (allocate) begin
        filling <= 1'b1;
      end else if (fill_end) begin
        filling <= 1'b0;
      end
      if (event_take) begin
        reading <= 1'b1;
      end else if (finish) begin
        reading <= 1'b0;
      end
    end
  end

  // Follow the watched window's frame among them
  logic [1:0] ahead;
  logic [1:0] ahead_kept;
  logic       take_watched;
  logic       drop_watched;
  logic       watched_read;
  count_t     watched_count;
  count_t     watched_kept;
  count_t     watched_lost;

  assign take_watched = event_take && (watch_state == WATCH_HELD) && (ahead == '0);
  assign ahead_kept   = ahead - 2'(event_take && !take_watched);
  assign drop_watched = drop && (watch_state == WATCH_HELD) && !take_watched && (ahead_kept == '0);
  assign watched_read = watch_state == WATCH_READ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_state <= WATCH_NONE;
      ahead       <= '0;
    end else begin
      if (pick_window) begin
        watch_state <= allocate ? WATCH_HELD : WATCH_DONE;
        ahead       <= held - 2'(event_take) - 2'(drop);
      end else if (take_watched) begin
        watch_state <= WATCH_READ;
      end else if (drop_watched) begin
        watch_state <= WATCH_DONE;
      end else if (watch_state == WATCH_HELD) begin
        ahead <= ahead_kept - 2'(drop);
      end else if (watched_read && finish) begin
        watch_state <= WATCH_DONE;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watched_count <= '0;
    end else if (window_watched && (fill_end)) begin
      watched_count <= count;
    end
  end

  assign watched_kept = (watched_count > count_t'(EVENT_MAX)) ? count_t'(EVENT_MAX) : watched_count;
  assign watched_lost = watched_count - watched_kept;

  // Pick one kept event of the watched window
  logic                       event_picked;
  logic [      TONE_BITS-1:0] event_tone;
  count_t                     event_index;
  logic                       pick_event;

  assign pick_event = !event_picked && window_watched && watch_event
      && (watch_high ? high_kept : low_kept);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_picked <= 1'b0;
      event_tone   <= '0;
      event_index  <= '0;
    end else if (pick_event) begin
      event_picked <= 1'b1;
      event_tone   <= {pair, watch_high};
      event_index  <= watch_high ? high_index : count;
    end
  end

  // Count the items of the frame being read and the picked event among them
  logic   item;
  logic   item_picked;
  count_t items;
  logic [1:0] picked_seen;

  assign item        = stream.valid && !stream.head;
  assign item_picked = item && watched_read && event_picked
      && (stream.beat[TONE_BITS-1:0] == event_tone);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items       <= '0;
      picked_seen <= '0;
    end else if (event_take) begin
      items       <= '0;
      picked_seen <= '0;
    end else begin
      items       <= items + count_t'(item);
      picked_seen <= picked_seen + 2'(item_picked);
    end
  end

  // Tie the model to the unit's banks, for the induction
  logic [1:0]       filling_banks;
  logic [1:0]       waiting_banks;
  logic [1:0]       read_banks;
  logic [1:0]       watched_banks;
  logic [BANKS-1:0] busy;
  logic [BANKS-1:0] marked;
  logic [1:0]       older_busy [BANKS];
  logic [1:0]       watched_older;

  always_comb begin
    filling_banks = '0;
    waiting_banks = '0;
    read_banks    = '0;
    watched_banks = '0;
    watched_older = '0;
    for (int b = 0; b < BANKS; b++) begin
      busy[b]   = dut.bank_state_q[b] inside {BANK_FILL, BANK_WAIT};
      marked[b] = (dut.bank_state_q[b] != BANK_FREE) && dut.bank_hdr_q[b].hdr.epoch[0];
      filling_banks = filling_banks + 2'(dut.bank_state_q[b] == BANK_FILL);
      waiting_banks = waiting_banks + 2'(dut.bank_state_q[b] == BANK_WAIT);
      read_banks    = read_banks + 2'(dut.bank_state_q[b] == BANK_READ);
      watched_banks = watched_banks + 2'(marked[b]);
    end
    for (int b = 0; b < BANKS; b++) begin
      older_busy[b] = '0;
      for (int x = 0; x < BANKS; x++) begin
        older_busy[b] = older_busy[b] + 2'(busy[x] && dut.older_q[b][x]);
      end
      if (busy[b] && marked[b]) begin
        watched_older = older_busy[b];
      end
    end
  end

  // Views of the stored words and the reader, for the induction of the contents
  localparam int unsigned EVENT_BITS = $bits(event_t);
  localparam int unsigned WRITE_FIRST = STAGE_EVENT + 2;
  localparam logic [TONE_INDEX_BITS-1:0] TONE_END = TONE_INDEX_BITS'(TONES);

  event_t     word [BANKS][EVENT_MAX];
  event_t     fetched_word [BANKS][2];
  count_t     words [BANKS];
  count_t     fill_words;
  count_t     write_index [2];
  count_t     write_pair;
  logic [1:0] wb;
  logic [1:0] rb;
  logic [1:0] watched_bank;
  count_t     read_words;
  count_t     next_walk;
  count_t     out_item;
  count_t     hold_index;
  count_t     word_index;
  count_t     fetch_index;
  logic       words_ok [BANKS];
  logic [PAIR_BITS-1:0] pair_stage;
  count_t               pairs_in;

  assign pairs_in = !dut.draining_q ? count_t'(PAIRS)
      : (phase < PHASE_BITS'(STAGE_EVENT)) ? '0
      : (phase >= PHASE_BITS'(STAGE_EVENT + PAIRS)) ? count_t'(PAIRS) : count_t'(phase - PHASE_BITS'(STAGE_EVENT));

  assign pair_stage = PAIR_BITS'(phase - PHASE_BITS'(STAGE_EVENT + 1));

  logic [EVENT_COUNT_BITS-1:0] bank_events [BANKS];
  logic [EVENT_COUNT_BITS-1:0] bank_lost [BANKS];
  logic [$clog2(EVENT_MAX + 1)-1:0] bank_stored [BANKS];
  logic                        bank_mark [BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_view
    assign bank_events[b] = dut.bank_hdr_q[b].events;
    assign bank_lost[b]   = dut.bank_hdr_q[b].lost;
    assign bank_stored[b] = dut.bank_stored_q[b];
    assign bank_mark[b]   = dut.bank_hdr_q[b].hdr.epoch[0];
    for (genvar i = 0; i < EVENT_MAX; i++) begin : g_word
      assign word[b][i] = event_t'(dut.g_bank[b].g_half[i%2].u_ram.g_flops.mem[i/2][EVENT_BITS-1:0]);
    end
    for (genvar h = 0; h < 2; h++) begin : g_fetch
      assign fetched_word[b][h] = event_t'(dut.ram_rdata[b][h][EVENT_BITS-1:0]);
    end
  end

  assign wb = dut.window_bank_q;
  assign rb = dut.read_bank_q;
  assign fill_words = count_t'(dut.stored_q) - count_t'(dut.write_enable_q[0]) - count_t'(dut.write_enable_q[1]);
  assign write_pair = (phase < PHASE_BITS'(WRITE_FIRST)) ? '0
      : (phase >= PHASE_BITS'(WRITE_FIRST + PAIRS)) ? count_t'(PAIRS) : count_t'(phase - PHASE_BITS'(WRITE_FIRST));
  assign read_words = count_t'(bank_stored[rb]);
  assign next_walk = dut.walk_valid_q ? count_t'(dut.walk_index_q) : read_words;
  assign out_item = count_t'(dut.out_valid_q && !dut.out_head_q);
  assign hold_index = items + out_item;
  assign word_index = hold_index + count_t'(dut.hold_valid_q);
  assign fetch_index = word_index + count_t'(dut.word_valid_q);

  always_comb begin
    watched_bank = '0;
    for (int b = 0; b < BANKS; b++) begin
      words[b] = (dut.bank_state_q[b] == BANK_FREE) ? '0
          : (filling && wb == 2'(b)) ? fill_words : count_t'(bank_stored[b]);
      if (marked[b]) begin
        watched_bank = 2'(b);
      end
    end
    for (int h = 0; h < 2; h++) begin
      write_index[h] = count_t'({dut.write_addr_q[h], 1'(h)});
    end
  end

  // Every word below a bank's count carries its bank's mark, a tone below T and tones in order
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      words_ok[b] = 1'b1;
      for (int i = 0; i < EVENT_MAX; i++) begin
        if (count_t'(i) < words[b]) begin
          if (word[b][i].area[0] != bank_mark[b] || word[b][i].tone >= TONE_END) begin
            words_ok[b] = 1'b0;
          end
          if (filling && wb == 2'(b) && count_t'(word[b][i].tone >> 1) >= write_pair) begin
            words_ok[b] = 1'b0;
          end
          if (i > 0 && word[b][i-1].tone >= word[b][i].tone) begin
            words_ok[b] = 1'b0;
          end
        end
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      p_write_filling : assert ((!dut.g_bank[0].g_half[0].fill_here && !dut.g_bank[0].g_half[1].fill_here
          || dut.bank_state_q[0] == BANK_FILL)
          && (!dut.g_bank[1].g_half[0].fill_here && !dut.g_bank[1].g_half[1].fill_here
          || dut.bank_state_q[1] == BANK_FILL)
          && (!dut.g_bank[2].g_half[0].fill_here && !dut.g_bank[2].g_half[1].fill_here
          || dut.bank_state_q[2] == BANK_FILL));
      p_read_reading : assert ((!dut.g_bank[0].g_half[0].read_here && !dut.g_bank[0].g_half[1].read_here
          || dut.bank_state_q[0] == BANK_READ)
          && (!dut.g_bank[1].g_half[0].read_here && !dut.g_bank[1].g_half[1].read_here
          || dut.bank_state_q[1] == BANK_READ)
          && (!dut.g_bank[2].g_half[0].read_here && !dut.g_bank[2].g_half[1].read_here
          || dut.bank_state_q[2] == BANK_READ));
      p_offer_ready : assert (event_ready == ((held != 2'(filling)) && !reading));
      p_drop_counted : assert (status.drop == drop_delay);
      p_items_in_frame : assert (!stream.valid || reading);
      p_head_own : assert (!(stream.valid && stream.head) || (stream.hdr.hdr.epoch[0] == watched_read));
      p_lost_counted : assert (status.lost == lost_delay[1]);
      p_item_own : assert (!item || (stream.beat[TAG_BIT] == watched_read));
      p_head_counts : assert (!(stream.valid && stream.head && watched_read)
          || (32'(stream.hdr.events) == 32'(watched_kept) && 32'(stream.hdr.lost) == 32'(watched_lost)));
      p_event_once : assert (!item_picked || (picked_seen == '0));
      p_event_sent : assert (!(finish && watched_read && event_picked)
          || (picked_seen + 2'(item_picked) == 2'd1));
      p_item_count : assert (!(finish && watched_read) || (items + count_t'(item) == watched_kept));
`ifdef HELPERS
      p_bank_index : assert (dut.window_bank_q != 2'd3 && dut.read_bank_q != 2'd3);
      p_drain_cycle : assert (!dut.draining_q
          || (dut.drain_cycle_q != '0 && dut.drain_cycle_q <= PHASE_BITS'(READY_CYCLE)));
      p_filling_bank : assert (filling_banks == 2'(filling)
          && filling == (dut.window_frame_q && dut.draining_q)
          && (!filling || dut.bank_state_q[dut.window_bank_q] == BANK_FILL));
      p_held_banks : assert (3'(waiting_banks) + 3'(filling_banks) == 3'(held));
      p_read_bank : assert (read_banks == 2'(reading)
          && (!reading || dut.bank_state_q[dut.read_bank_q] == BANK_READ));
      p_drop_stage : assert (dut.drop_now_q == drop_delay);
      p_reader_idle : assert (reading || !(dut.walk_valid_q || dut.fetch_valid_q || dut.word_valid_q
          || dut.flush_q || dut.hold_valid_q || dut.head_held_q || dut.out_valid_q));
      p_walk_ends : assert ((!dut.walk_valid_q || dut.walk_left_q != '0)
          && (!dut.fetch_end_q || (dut.fetch_valid_q && !dut.walk_valid_q))
          && (!dut.word_end_q || (dut.word_valid_q && !dut.fetch_valid_q && !dut.walk_valid_q))
          && (!dut.flush_q || !(dut.word_valid_q || dut.fetch_valid_q || dut.walk_valid_q)));
      p_last_alone : assert (!(dut.out_valid_q && dut.out_last_q) || !(dut.walk_valid_q
          || dut.fetch_valid_q || dut.word_valid_q || dut.flush_q || dut.hold_valid_q || dut.head_held_q));
      p_bank_order : assert ((!(busy[0] && busy[1]) || (dut.older_q[0][1] != dut.older_q[1][0]))
          && (!(busy[0] && busy[2]) || (dut.older_q[0][2] != dut.older_q[2][0]))
          && (!(busy[1] && busy[2]) || (dut.older_q[1][2] != dut.older_q[2][1]))
          && !(dut.older_q[0][1] && dut.older_q[1][2] && dut.older_q[2][0] && busy == '1)
          && !(dut.older_q[0][2] && dut.older_q[2][1] && dut.older_q[1][0] && busy == '1)
          && !dut.older_q[0][0] && !dut.older_q[1][1] && !dut.older_q[2][2]);
      p_filling_newest : assert (!filling
          || ((busy & ~(BANKS'(1) << dut.window_bank_q)) & ~dut.older_q[dut.window_bank_q]) == '0);
      p_watched_bank : assert (watched_banks <= 2'd1
          && ((watch_state == WATCH_HELD) == ((busy & marked) != '0))
          && ((watch_state == WATCH_READ) == (reading && marked[dut.read_bank_q]))
          && (watch_state != WATCH_HELD || watched_older == ahead));
      p_read_header : assert (!reading
          || (dut.out_hdr_q.hdr.epoch[0] == dut.bank_hdr_q[dut.read_bank_q].hdr.epoch[0]));
      p_pair_stage : assert (dut.pair_valid_q == (phase > PHASE_BITS'(STAGE_EVENT)
          && phase <= PHASE_BITS'(STAGE_EVENT + PAIRS))
          && dut.pair_last_q == (phase == PHASE_BITS'(STAGE_EVENT + PAIRS))
          && dut.window_on_q == window_on
          && (!dut.low_valid_q || (dut.pair_valid_q && window_on))
          && (!dut.high_valid_q || (dut.pair_valid_q && window_on))
          && (!dut.pair_valid_q || (dut.low_q.tone == TONE_INDEX_BITS'({pair_stage, 1'b0})
          && dut.high_q.tone == TONE_INDEX_BITS'({pair_stage, 1'b1})
          && dut.low_q.area[0] == window_watched && dut.high_q.area[0] == window_watched)));
      p_fill_counts : assert (count <= 2 * pairs_in && count == count_t'(dut.total_q) + count_t'(dut.low_valid_q) + count_t'(dut.high_valid_q)
          && 32'(dut.stored_q) == ((32'(dut.total_q) > EVENT_MAX) ? EVENT_MAX : 32'(dut.total_q))
          && dut.lost_q == dut.total_q - dut.stored_q
          && count_t'(dut.stored_q) >= count_t'(dut.write_enable_q[0]) + count_t'(dut.write_enable_q[1]));
      p_write_stage : assert ((!dut.write_enable_q[0] && !dut.write_enable_q[1])
          || (dut.window_frame_q && phase >= PHASE_BITS'(WRITE_FIRST) && phase < PHASE_BITS'(WRITE_FIRST + PAIRS)));
      p_write_order : assert ((!dut.write_enable_q[0] || write_index[0] == fill_words + count_t'(fill_words[0]))
          && (!dut.write_enable_q[1] || write_index[1] == fill_words + count_t'(!fill_words[0]))
          && (!dut.write_enable_q[!fill_words[0]] || dut.write_enable_q[fill_words[0]]));
      p_write_data : assert ((!dut.write_enable_q[0] || (dut.write_data_q[0].event_data.area[0] == window_watched
          && dut.write_data_q[0].event_data.tone >> 1 == TONE_INDEX_BITS'(write_pair)))
          && (!dut.write_enable_q[1] || (dut.write_data_q[1].event_data.area[0] == window_watched
          && dut.write_data_q[1].event_data.tone >> 1 == TONE_INDEX_BITS'(write_pair)))
          && (!(dut.write_enable_q[0] && dut.write_enable_q[1])
          || dut.write_data_q[fill_words[0]].event_data.tone < dut.write_data_q[!fill_words[0]].event_data.tone));
      p_fill_mark : assert (!filling || bank_mark[wb] == window_watched);
      p_close_stage : assert (dut.close_q == (dut.draining_q && phase > PHASE_BITS'(STAGE_EVENT + PAIRS)
          && phase <= PHASE_BITS'(STAGE_EVENT + PAIRS + 4)
          ? 4'(1) << (phase - PHASE_BITS'(STAGE_EVENT + PAIRS + 1)) : 4'(0)));
      p_no_veto : assert ((!dut.window_frame_q || !dut.window_veto_q)
          && (!dut.window_frame_q || phase != PHASE_BITS'(STAGE_EVENT + PAIRS + 4) || dut.vetoed_q == '0)
          && (dut.bank_state_q[0] == BANK_FREE || !dut.bank_veto_q[0])
          && (dut.bank_state_q[1] == BANK_FREE || !dut.bank_veto_q[1])
          && (dut.bank_state_q[2] == BANK_FREE || !dut.bank_veto_q[2]));
      p_fill_close : assert (!filling || phase < PHASE_BITS'(STAGE_EVENT + PAIRS + 4)
          || (bank_stored[wb] == dut.stored_q && bank_lost[wb] == EVENT_COUNT_BITS'(dut.lost_q)
          && (phase < PHASE_BITS'(STAGE_EVENT + PAIRS + 5)
          || bank_events[wb] == EVENT_COUNT_BITS'(dut.stored_q))));
      p_bank_words : assert (words_ok[0] && words_ok[1] && words_ok[2]);
      p_bank_counts : assert ((!(busy[0] || dut.bank_state_q[0] == BANK_READ) || filling && wb == 2'd0
          || (32'(bank_stored[0]) <= EVENT_MAX && 32'(bank_events[0]) == 32'(bank_stored[0])))
          && (!(busy[1] || dut.bank_state_q[1] == BANK_READ) || filling && wb == 2'd1
          || (32'(bank_stored[1]) <= EVENT_MAX && 32'(bank_events[1]) == 32'(bank_stored[1])))
          && (!(busy[2] || dut.bank_state_q[2] == BANK_READ) || filling && wb == 2'd2
          || (32'(bank_stored[2]) <= EVENT_MAX && 32'(bank_events[2]) == 32'(bank_stored[2]))));
      p_watched_counts : assert (!(watch_state inside {WATCH_HELD, WATCH_READ}) || (filling && wb == watched_bank)
          || (32'(bank_stored[watched_bank]) == 32'(watched_kept)
          && 32'(bank_lost[watched_bank]) == 32'(watched_lost)));
      p_watched_fill : assert ((!(filling && window_watched) || phase < PHASE_BITS'(STAGE_EVENT + PAIRS + 1)
          || count == count_t'(dut.total_q))
          && (!(window_watched && dut.draining_q) || (dut.window_frame_q
              ? (watch_state == WATCH_HELD && filling && marked[wb]) : watch_state == WATCH_DONE))
          && (!window_watched || dut.draining_q || watched_count == count)
          && (!filling || window_watched || !marked[wb]));
      p_picked_place : assert (!event_picked || !(watch_state inside {WATCH_HELD, WATCH_READ})
          || (32'(event_index) < EVENT_MAX
          && ((filling && wb == watched_bank) ? (
                (event_index < fill_words && word[wb][event_index].tone == TONE_INDEX_BITS'(event_tone))
             || (event_index >= fill_words && event_index < count_t'(dut.stored_q)
                 && ((dut.write_enable_q[0] && write_index[0] == event_index
                      && dut.write_data_q[0].event_data.tone == TONE_INDEX_BITS'(event_tone))
                  || (dut.write_enable_q[1] && write_index[1] == event_index
                      && dut.write_data_q[1].event_data.tone == TONE_INDEX_BITS'(event_tone))))
             || (event_index >= count_t'(dut.stored_q)
                 && ((dut.low_valid_q && count_t'(dut.total_q) == event_index
                      && dut.low_q.tone == TONE_INDEX_BITS'(event_tone))
                  || (dut.high_valid_q && count_t'(dut.total_q) + count_t'(dut.low_valid_q) == event_index
                      && dut.high_q.tone == TONE_INDEX_BITS'(event_tone)))))
              : (event_index < count_t'(bank_stored[watched_bank])
                 && word[watched_bank][event_index].tone == TONE_INDEX_BITS'(event_tone)))));
      p_picked_when : assert (!event_picked || watch_state != WATCH_NONE);
      p_walk_count : assert (!reading || (32'(read_words) <= EVENT_MAX && next_walk <= read_words && items <= read_words
          && (!dut.walk_valid_q || count_t'(dut.walk_index_q) + count_t'(dut.walk_left_q)
          == read_words) && fetch_index + count_t'(dut.fetch_valid_q) == next_walk && !dut.head_held_q));
      p_walk_marks : assert (!reading || ((!dut.fetch_end_q || fetch_index + 1'b1 == read_words)
          && (!(dut.word_valid_q && dut.word_end_q) || word_index + 1'b1 == read_words)
          && (!dut.flush_q || (dut.hold_valid_q && hold_index + 1'b1 == read_words))
          && (!(dut.out_valid_q && dut.out_last_q) || (dut.out_head_q ? read_words == '0
              : items + 1'b1 == read_words))
          && (!(dut.out_valid_q && dut.out_head_q) || items == '0)));
      p_reader_data : assert (!reading || ((!dut.fetch_valid_q || (dut.fetch_half_q == fetch_index[0]
          && fetched_word[rb][dut.fetch_half_q].tone == word[rb][fetch_index].tone
          && fetched_word[rb][dut.fetch_half_q].area[0] == word[rb][fetch_index].area[0]))
          && (!dut.word_valid_q || (dut.word_q.event_data.tone == word[rb][word_index].tone
          && dut.word_q.event_data.area[0] == word[rb][word_index].area[0]))
          && (!dut.hold_valid_q || (dut.hold_beat_q[TONE_INDEX_BITS-1:0] == word[rb][hold_index].tone
          && dut.hold_beat_q[TAG_BIT] == word[rb][hold_index].area[0]))
          && (out_item == '0 || (dut.out_beat_q[TONE_INDEX_BITS-1:0] == word[rb][items].tone
          && dut.out_beat_q[TAG_BIT] == word[rb][items].area[0]))));
      p_read_counts : assert (!reading || (dut.out_hdr_q.events == bank_events[rb]
          && dut.out_hdr_q.lost == bank_lost[rb]));
      p_picked_seen : assert (!watched_read || picked_seen == 2'(event_picked && event_index < items));
      p_lost_stage : assert (lost_delay[0] == 2'(dut.low_lost) + 2'(dut.high_lost)
          && lost_delay[1] == dut.lost_now_q);
`endif
    end
  end

endmodule

// Photon-pulse event store

module tbx_event
  import tbx_pkg::*;
#(
    parameter cfg_t CFG = CFG_PRODUCT
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         drain_start,
    input  frame_hdr_t                   drain_hdr,
    // Only the veto enable and the coincidence limit are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  capture_cfg_t                 cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  event_pair_t                  event_pair,
    output logic                         event_ready,
    output logic          [SEQ_BITS-1:0] event_seq,
    input  logic                         event_take,
    output event_stream_t                stream,
    output event_status_t                status
);

  localparam int unsigned TONES = CFG.tones;
  localparam int unsigned PAIRS = TONES / 2;
  localparam int unsigned EVENT_MAX = CFG.event_max;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_BITS = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_DEPTH = EVENT_MAX / HALVES;
  localparam int unsigned HALF_ADDR_BITS = $clog2(HALF_DEPTH);
  localparam int unsigned INDEX_BITS = $clog2(EVENT_MAX);
  localparam int unsigned STORED_BITS = $clog2(EVENT_MAX + 1);
  localparam int unsigned TOTAL_BITS = $clog2(TONES + 1);
  localparam int unsigned SUM_BITS = (TOTAL_BITS + 1 > COINCIDENCE_BITS) ? TOTAL_BITS + 1 : COINCIDENCE_BITS;
  localparam int unsigned MARKS = 1 << HISTORY_BITS;

  // The frame is offered in the cycle after t_r, counted from the drain's first cycle
  localparam int unsigned READY_CYCLE = PAIRS + TRACK_LEAD;
  localparam int unsigned DRAIN_CYCLE_BITS = $clog2(READY_CYCLE + 1);
  localparam logic [DRAIN_CYCLE_BITS-1:0] READY_AT = DRAIN_CYCLE_BITS'(READY_CYCLE);

  // Stages from the last pair's input register to the finished header counts
  localparam int unsigned CLOSE_STAGES = 4;

  localparam int unsigned AGE_BITS = EVENT_SEQ_BITS;
  localparam logic [AGE_BITS-1:0] AGE_PREVIOUS = AGE_BITS'(1);

  localparam logic [TOTAL_BITS-1:0] ROOM = TOTAL_BITS'(EVENT_MAX);
  localparam logic [TOTAL_BITS-1:0] ROOM_BUT_ONE = TOTAL_BITS'(EVENT_MAX - 1);

  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [STORED_BITS-1:0] stored_t;
  typedef logic [TOTAL_BITS-1:0] total_t;
  typedef logic [SUM_BITS-1:0] sum_t;
  typedef logic [HALF_ADDR_BITS-1:0] half_addr_t;

  typedef enum logic [1:0] {
    BANK_FREE = 2'd0,
    BANK_FILL = 2'd1,
    BANK_WAIT = 2'd2,
    BANK_READ = 2'd3
  } bank_state_e;

  // One stored event, with what the fill already knows of its trigger window's mark
  // coincident: the mark was final and set, previous: the trigger window is S - 1
  typedef struct packed {
    logic   previous;
    logic   coincident;
    event_t event_data;
  } stored_event_t;

  localparam int unsigned WORD_BITS = $bits(stored_event_t);

  // Window being drained
  logic                                 window_on_q;
  logic                                 window_frame_q;
  logic                                 window_veto_q;
  bank_t                                window_bank_q;
  logic          [COINCIDENCE_BITS-1:0] window_limit_q;
  logic          [  EVENT_SEQ_BITS-1:0] window_seq_q;
  logic          [    HISTORY_BITS-1:0] previous_slot_q;
  logic                                 draining_q;
  logic          [DRAIN_CYCLE_BITS-1:0] drain_cycle_q;
  logic                                 fill_end;

  // Bank states and order
  bank_state_e                          bank_state_q       [ BANKS];
  bank_state_e                          bank_state_next    [ BANKS];
  logic          [           BANKS-1:0] older_q            [ BANKS];
  event_hdr_t                           bank_hdr_q         [ BANKS];
  stored_t                              bank_stored_q      [ BANKS];
  logic                                 bank_veto_q        [ BANKS];
  logic                                 bank_previous_q    [ BANKS];
  event_hdr_t                           offer_hdr;
  stored_t                              offer_stored;
  logic                                 read_veto;
  logic                                 read_previous;
  logic          [           BANKS-1:0] free_mask;
  logic          [           BANKS-1:0] wait_mask;
  logic          [           BANKS-1:0] oldest_wait;
  logic          [           BANKS-1:0] victim_mask;
  logic          [           BANKS-1:0] oldest_victim;
  logic          [           BANKS-1:0] read_mask;
  logic                                 reading;
  bank_t                                offer_bank;
  bank_t                                free_bank;
  bank_t                                victim_bank;
  logic                                 take;
  logic                                 allocate;
  logic                                 drop;
  bank_t                                allocate_bank;

  // Fill
  logic                                 pair_valid_q;
  logic                                 pair_first_q;
  logic                                 pair_last_q;
  logic          [                 1:0] pair_triggers_q;
  logic                                 low_valid_q;
  logic                                 high_valid_q;
  event_t                               low_q;
  event_t                               high_q;
  total_t                               total_q;
  stored_t                              stored_q;
  total_t                               lost_q;
  stored_t                              final_coincident_q;
  stored_t                              previous_count_q;
  total_t                               triggers_q;
  logic                                 low_keep;
  logic                                 high_keep;
  logic                                 low_lost;
  logic                                 high_lost;
  total_t                               high_index;
  logic          [        AGE_BITS-1:0] low_age;
  logic          [        AGE_BITS-1:0] high_age;
  logic                                 low_marked;
  logic                                 high_marked;
  logic                                 low_recent;
  logic                                 high_recent;
  stored_event_t                        low_word;
  stored_event_t                        high_word;
  logic                                 write_enable_q     [HALVES];
  half_addr_t                           write_addr_q       [HALVES];
  stored_event_t                        write_data_q       [HALVES];

  // Coincidence marks and the trigger counts of the last two windows
  logic          [           MARKS-1:0] mark_q;
  logic                                 history_q;
  total_t                               triggers_back_q;
  total_t                               triggers_back2_q;
  logic          [    CLOSE_STAGES-1:0] close_q;
  sum_t                                 sum_back_q;
  sum_t                                 sum_ahead_q;
  logic                                 marked_q;
  stored_t                              vetoed_q;
  logic                                 window_closed_q;

  // Reader
  bank_t                                read_bank_q;
  logic                                 walk_valid_q;
  logic          [      INDEX_BITS-1:0] walk_index_q;
  stored_t                              walk_left_q;
  logic                                 fetch_valid_q;
  logic                                 fetch_half_q;
  logic                                 fetch_end_q;
  logic                                 word_valid_q;
  logic                                 word_end_q;
  logic          [       WORD_BITS-1:0] fetched;
  stored_event_t                        word_q;
  logic                                 word_coincident;
  logic                                 word_skip;
  logic          [       AXIS_BITS-1:0] word_beat;
  logic                                 flush_q;
  logic                                 head_held_q;
  logic                                 hold_valid_q;
  logic          [       AXIS_BITS-1:0] hold_beat_q;
  logic                                 out_valid_q;
  logic                                 out_head_q;
  logic                                 out_last_q;
  event_hdr_t                           out_hdr_q;
  logic          [       AXIS_BITS-1:0] out_beat_q;
  logic                                 vetoed_now_q;
  logic          [                 1:0] lost_now_q;
  logic                                 coincident_now_q;
  logic                                 drop_now_q;

  // Event RAM, two halves a bank by event index parity
  logic                                 ram_en             [ BANKS] [HALVES];
  logic                                 ram_we             [ BANKS] [HALVES];
  half_addr_t                           ram_addr           [ BANKS] [HALVES];
  logic          [       WORD_BITS-1:0] ram_rdata          [ BANKS] [HALVES];

  // Form the 16-byte beat of an event
  function automatic logic [AXIS_BITS-1:0] event_beat(input event_t value, input logic coincident);
    return {
      value.baseline,
      value.area,
      value.peak,
      value.peak_pos,
      value.length,
      value.trigger_seq,
      coincident,
      value.retuned,
      value.flagged,
      value.truncated,
      2'b00,
      value.tone
    };
  endfunction

  // Pick the one bank of a one-hot mask
  function automatic bank_t bank_of(input logic [BANKS-1:0] mask);
    bank_t index = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (mask[b]) begin
        index = bank_t'(b);
      end
    end
    return index;
  endfunction

  // Count the drain from its first cycle to t_r
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining_q    <= 1'b0;
      drain_cycle_q <= '0;
    end else if (drain_start) begin
      draining_q    <= 1'b1;
      drain_cycle_q <= DRAIN_CYCLE_BITS'(1);
    end else if (draining_q) begin
      draining_q    <= drain_cycle_q != READY_AT;
      drain_cycle_q <= drain_cycle_q + 1'b1;
    end
  end

  assign fill_end = draining_q && (drain_cycle_q == READY_AT);

  // Fix the window's role and settings at its drain start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_on_q    <= 1'b0;
      window_frame_q <= 1'b0;
      window_bank_q <= '0;
    end else if (drain_start) begin
      window_on_q    <= drain_hdr.capture.on;
      window_frame_q <= allocate;
      window_bank_q <= allocate_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_start) begin
      window_veto_q <= cfg.veto;
      window_limit_q <= cfg.coincidence;
      window_seq_q <= drain_hdr.seq[EVENT_SEQ_BITS-1:0];
      previous_slot_q <= drain_hdr.seq[HISTORY_BITS-1:0] - 1'b1;
    end
  end

  // Offer the oldest waiting frame while no frame is read
  // Row b of older_q marks the banks taken before bank b.
  for (genvar b = 0; b < BANKS; b++) begin : g_masks
    assign free_mask[b]     = bank_state_q[b] == BANK_FREE;
    assign wait_mask[b]     = bank_state_q[b] == BANK_WAIT;
    assign read_mask[b]     = bank_state_q[b] == BANK_READ;
    assign oldest_wait[b]   = wait_mask[b] && ((wait_mask & older_q[b]) == '0);
    assign victim_mask[b]   = wait_mask[b] && !(take && oldest_wait[b]);
    assign oldest_victim[b] = victim_mask[b] && ((victim_mask & older_q[b]) == '0);
  end

  assign reading     = read_mask != '0;
  assign offer_bank  = bank_of(oldest_wait);
  assign event_ready = (wait_mask != '0) && !reading;
  assign event_seq   = offer_hdr.hdr.seq;
  assign take        = event_take && event_ready;

  // Fields of the offered bank and of the bank being read
  // The selects are written out so that no read can pass the third bank.
  always_comb begin
    offer_hdr     = bank_hdr_q[0];
    offer_stored  = bank_stored_q[0];
    read_veto     = bank_veto_q[0];
    read_previous = bank_previous_q[0];
    for (int b = 1; b < BANKS; b++) begin
      if (offer_bank == bank_t'(b)) begin
        offer_hdr    = bank_hdr_q[b];
        offer_stored = bank_stored_q[b];
      end
      if (read_bank_q == bank_t'(b)) begin
        read_veto     = bank_veto_q[b];
        read_previous = bank_previous_q[b];
      end
    end
  end

  // Take a free bank at the drain start of a window that yields an event frame, or else the
  // oldest waiting frame not taken in this cycle
  // A window with capture on and the output select WINDOWS still counts its triggers and lost
  // events, but it takes no bank.
  assign free_bank = free_mask[0] ? bank_t'(0) : (free_mask[1] ? bank_t'(1) : bank_t'(2));
  assign victim_bank = bank_of(oldest_victim);
  assign allocate      = drain_start && drain_hdr.capture.on
      && (drain_hdr.capture.output_sel inside {OUTPUT_BOTH, OUTPUT_EVENTS});
  assign drop = allocate && (free_mask == '0);
  assign allocate_bank = drop ? victim_bank : free_bank;

  // Next bank states
  always_comb begin
    bank_state_next = bank_state_q;
    if (out_valid_q && out_last_q) begin
      bank_state_next[read_bank_q] = BANK_FREE;
    end
    if (fill_end && window_frame_q) begin
      bank_state_next[window_bank_q] = BANK_WAIT;
    end
    if (take) begin
      bank_state_next[offer_bank] = BANK_READ;
    end
    if (allocate) begin
      bank_state_next[allocate_bank] = BANK_FILL;
    end
  end

  // Bank states, and which bank was taken before which
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_state_q[b] <= BANK_FREE;
        older_q[b]      <= '0;
      end
      drop_now_q <= 1'b0;
    end else begin
      bank_state_q <= bank_state_next;
      drop_now_q   <= drop;
      if (allocate) begin
        for (int b = 0; b < BANKS; b++) begin
          older_q[b][allocate_bank] <= 1'b0;
        end
        for (int b = 0; b < BANKS; b++) begin
          older_q[allocate_bank][b] <= bank_t'(b) != allocate_bank;
        end
      end
    end
  end

  // Take the event pairs into a register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q    <= 1'b0;
      pair_first_q    <= 1'b0;
      pair_last_q     <= 1'b0;
      pair_triggers_q <= '0;
      low_valid_q     <= 1'b0;
      high_valid_q    <= 1'b0;
    end else begin
      pair_valid_q    <= event_pair.valid;
      pair_first_q    <= event_pair.valid && event_pair.first;
      pair_last_q     <= event_pair.valid && event_pair.last;
      pair_triggers_q <= event_pair.valid ? event_pair.triggers : '0;
      low_valid_q     <= event_pair.valid && event_pair.low_valid;
      high_valid_q    <= event_pair.valid && event_pair.high_valid;
    end
  end

  always_ff @(posedge clk) begin
    low_q  <= event_pair.low;
    high_q <= event_pair.high;
  end

  // Number the events of the window and keep the first EVENT_MAX
  // The high event's room is decided from the count before the pair, which keeps the add of the
  // low event out of the compare.
  assign low_keep = window_on_q && low_valid_q && (total_q < ROOM);
  assign high_keep  = window_on_q && high_valid_q
      && (low_valid_q ? (total_q < ROOM_BUT_ONE) : (total_q < ROOM));
  assign low_lost = window_on_q && low_valid_q && !low_keep;
  assign high_lost = window_on_q && high_valid_q && !high_keep;
  assign high_index = total_q + total_t'(low_valid_q);

  // Look up the marks of the trigger windows, final for every window before S - 1
  // A trigger window more than 255 windows back has no mark left, so it counts as not
  // coincident rather than taking the mark of a later window in its slot.
  assign low_age = window_seq_q - low_q.trigger_seq;
  assign high_age = window_seq_q - high_q.trigger_seq;

  assign low_marked = mark_q[low_q.trigger_seq[HISTORY_BITS-1:0]];
  assign high_marked = mark_q[high_q.trigger_seq[HISTORY_BITS-1:0]];
  assign low_recent = (low_age[AGE_BITS-1:HISTORY_BITS] == '0) && (low_age[HISTORY_BITS-1:1] != '0);
  assign high_recent = (high_age[AGE_BITS-1:HISTORY_BITS] == '0) && (high_age[HISTORY_BITS-1:1] != '0);

  assign low_word = '{
          previous: low_age == AGE_PREVIOUS,
          coincident: low_marked && low_recent,
          event_data: low_q
      };
  assign high_word = '{
          previous: high_age == AGE_PREVIOUS,
          coincident: high_marked && high_recent,
          event_data: high_q
      };

  // Route each kept event to the half of its index parity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HALVES; h++) begin
        write_enable_q[h] <= 1'b0;
      end
    end else begin
      for (int h = 0; h < HALVES; h++) begin
        write_enable_q[h] <= window_frame_q
            && ((low_keep && (total_q[0] == 1'(h))) || (high_keep && (high_index[0] == 1'(h))));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < HALVES; h++) begin
      if (low_keep && (total_q[0] == 1'(h))) begin
        write_addr_q[h] <= half_addr_t'(total_q >> 1);
        write_data_q[h] <= low_word;
      end else begin
        write_addr_q[h] <= half_addr_t'(high_index >> 1);
        write_data_q[h] <= high_word;
      end
    end
  end

  // Count the window's events, lost events, known marks and triggers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_q    <= '0;
      stored_q   <= '0;
      lost_q     <= '0;
      triggers_q <= '0;
      lost_now_q <= '0;
    end else begin
      lost_now_q <= 2'(low_lost) + 2'(high_lost);
      if (drain_start) begin
        total_q    <= '0;
        stored_q   <= '0;
        lost_q     <= '0;
        triggers_q <= '0;
      end else if (pair_valid_q && window_on_q) begin
        total_q <= total_q + total_t'(low_valid_q) + total_t'(high_valid_q);
        stored_q <= stored_q + stored_t'(low_keep) + stored_t'(high_keep);
        lost_q <= lost_q + total_t'(low_lost) + total_t'(high_lost);
        triggers_q <= triggers_q + total_t'(pair_triggers_q);
      end
    end
  end

  // Count the stored events whose trigger window is final and coincident, or is S - 1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_coincident_q <= '0;
      previous_count_q   <= '0;
    end else if (drain_start) begin
      final_coincident_q <= '0;
      previous_count_q   <= '0;
    end else begin
      final_coincident_q <= final_coincident_q
          + stored_t'(write_enable_q[0] && write_data_q[0].coincident)
          + stored_t'(write_enable_q[1] && write_data_q[1].coincident);
      previous_count_q <= previous_count_q + stored_t'(write_enable_q[0] && write_data_q[0].previous)
          + stored_t'(write_enable_q[1] && write_data_q[1].previous);
    end
  end

  // Close the window after its last pair: mark window S - 1, then settle the header counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_q          <= '0;
      marked_q         <= 1'b0;
      history_q        <= 1'b0;
      triggers_back_q  <= '0;
      triggers_back2_q <= '0;
      mark_q           <= '0;
      coincident_now_q <= 1'b0;
      window_closed_q  <= 1'b0;
    end else begin
      close_q <= {close_q[CLOSE_STAGES-2:0], pair_valid_q && pair_last_q};
      coincident_now_q <= 1'b0;
      if (close_q[1]) begin
        marked_q <= history_q
            && ((sum_back_q > sum_t'(window_limit_q)) || (sum_ahead_q > sum_t'(window_limit_q)));
      end
      if (close_q[2]) begin
        if (history_q) begin
          mark_q[previous_slot_q] <= marked_q;
        end
        coincident_now_q <= marked_q;
        history_q        <= 1'b1;
        triggers_back_q  <= triggers_q;
        triggers_back2_q <= triggers_back_q;
      end
      if (drain_start) begin
        window_closed_q <= 1'b0;
      end else if (close_q[CLOSE_STAGES-1]) begin
        window_closed_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (close_q[0]) begin
      sum_back_q  <= sum_t'(triggers_back_q) + sum_t'(triggers_back2_q);
      sum_ahead_q <= sum_t'(triggers_back_q) + sum_t'(triggers_q);
    end
    if (close_q[2]) begin
      vetoed_q <= !window_veto_q ? '0
          : (marked_q ? final_coincident_q + previous_count_q : final_coincident_q);
    end
  end

  // Keep the header from the drain start and fill in its counts as the window closes
  always_ff @(posedge clk) begin
    if (allocate) begin
      bank_hdr_q[allocate_bank].hdr <= drain_hdr;
      bank_veto_q[allocate_bank]    <= cfg.veto;
    end
    if (window_frame_q && close_q[2]) begin
      bank_hdr_q[window_bank_q].lost     <= EVENT_COUNT_BITS'(lost_q);
      bank_hdr_q[window_bank_q].triggers <= EVENT_COUNT_BITS'(triggers_q);
      bank_stored_q[window_bank_q]       <= stored_q;
      bank_previous_q[window_bank_q]     <= marked_q;
    end
    if (window_frame_q && close_q[3]) begin
      bank_hdr_q[window_bank_q].vetoed <= EVENT_COUNT_BITS'(vetoed_q);
      bank_hdr_q[window_bank_q].events <= EVENT_COUNT_BITS'(stored_q - vetoed_q);
    end
  end

  // Walk the stored events of the frame taken, one a cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q   <= '0;
      walk_valid_q  <= 1'b0;
      walk_index_q  <= '0;
      walk_left_q   <= '0;
      fetch_valid_q <= 1'b0;
      fetch_half_q  <= 1'b0;
      fetch_end_q   <= 1'b0;
    end else begin
      if (take) begin
        read_bank_q  <= offer_bank;
        walk_valid_q <= offer_stored != '0;
        walk_index_q <= '0;
        walk_left_q  <= offer_stored;
      end else if (walk_valid_q) begin
        walk_valid_q <= walk_left_q != stored_t'(1);
        walk_index_q <= walk_index_q + 1'b1;
        walk_left_q  <= walk_left_q - 1'b1;
      end
      fetch_valid_q <= walk_valid_q;
      fetch_half_q  <= walk_index_q[0];
      fetch_end_q   <= walk_valid_q && (walk_left_q == stored_t'(1));
    end
  end

  // Register the word read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      word_end_q   <= 1'b0;
      flush_q      <= 1'b0;
    end else begin
      word_valid_q <= fetch_valid_q;
      word_end_q   <= fetch_end_q;
      flush_q      <= word_valid_q && word_end_q;
    end
  end

  always_comb begin
    fetched = ram_rdata[0][0];
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < HALVES; h++) begin
        if (read_bank_q == bank_t'(b) && fetch_half_q == 1'(h)) begin
          fetched = ram_rdata[b][h];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_valid_q) begin
      word_q <= stored_event_t'(fetched);
    end
  end

  // Mark the event from its trigger window and skip it when its own window vetoes
  assign word_coincident = word_q.coincident || (word_q.previous && read_previous);
  assign word_skip = read_veto && word_coincident;
  assign word_beat = event_beat(word_q.event_data, word_coincident);

  // Send the head, then each sent event once the next one or the end of the walk is found
  // The last item must not leave before every vetoed event of the frame is counted, so the
  // latest sent event waits in a holding register, and a frame whose events are all vetoed sends
  // its head at the end of the walk.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_held_q  <= 1'b0;
      hold_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
      out_head_q   <= 1'b0;
      out_last_q   <= 1'b0;
      vetoed_now_q <= 1'b0;
    end else begin
      out_valid_q  <= 1'b0;
      out_head_q   <= 1'b0;
      out_last_q   <= 1'b0;
      vetoed_now_q <= word_valid_q && word_skip;
      if (take) begin
        head_held_q <= (offer_hdr.events == '0) && (offer_stored != '0);
        out_valid_q <= (offer_hdr.events != '0) || (offer_stored == '0);
        out_head_q  <= 1'b1;
        out_last_q  <= offer_stored == '0;
      end
      if (word_valid_q && !word_skip) begin
        hold_valid_q <= 1'b1;
        out_valid_q  <= hold_valid_q;
      end
      if (flush_q) begin
        head_held_q  <= 1'b0;
        hold_valid_q <= 1'b0;
        out_valid_q  <= 1'b1;
        out_head_q   <= head_held_q;
        out_last_q   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_hdr_q <= offer_hdr;
    end
    if (word_valid_q && !word_skip) begin
      hold_beat_q <= word_beat;
      out_beat_q  <= hold_beat_q;
    end
    if (flush_q) begin
      out_beat_q <= hold_beat_q;
    end
  end

  assign stream = '{
          valid: out_valid_q,
          head: out_head_q,
          last: out_last_q,
          hdr: out_hdr_q,
          beat: out_beat_q
      };

  assign status = '{
          sent: out_valid_q && !out_head_q,
          lost: lost_now_q,
          vetoed: vetoed_now_q,
          coincident: coincident_now_q,
          drop: drop_now_q
      };

  // Event banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      logic fill_here;
      logic read_here;

      assign fill_here = write_enable_q[h] && (window_bank_q == bank_t'(b));
      assign read_here = walk_valid_q && (read_bank_q == bank_t'(b)) && (walk_index_q[0] == 1'(h));
      assign ram_en[b][h] = fill_here || read_here;
      assign ram_we[b][h] = fill_here;
      assign ram_addr[b][h] = fill_here ? write_addr_q[h] : half_addr_t'(walk_index_q >> 1);

      tbx_ram_sp #(
          .DEPTH(HALF_DEPTH),
          .WIDTH(WORD_BITS)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[b][h]),
          .we   (ram_we[b][h]),
          .addr (ram_addr[b][h]),
          .wdata(write_data_q[h]),
          .rdata(ram_rdata[b][h])
      );
    end
  end

  // Settle the header counts of a window by t_r, from its last event pair
  if (STAGE_EVENT + CLOSE_STAGES > TRACK_LEAD) begin : g_close_check
    $error("tbx_event: events at stage %0d leave the header counts unsettled at t_r", STAGE_EVENT);
  end

  if (EVENT_MAX < 2 || EVENT_MAX % 2 != 0 || EVENT_MAX > TONES) begin : g_size_check
    $error("tbx_event: event_max %0d must be even and at most the tone count", EVENT_MAX);
  end

`ifndef SYNTHESIS
  // Gate the checks through a net of their own, so that lint sees rst_n as asynchronous only
  logic checks_off;
  assign checks_off = !rst_n;

  localparam int unsigned PAIR_COUNT_BITS = $clog2(PAIRS + 1);

  logic                       pairs_open_q;
  logic [PAIR_COUNT_BITS-1:0] pairs_seen_q;
  logic [  TONE_INDEX_BITS:0] last_tone_q;
  logic                       taken_before_q;
  logic [       SEQ_BITS-1:0] taken_seq_q;
  logic [       SEQ_BITS-1:0] read_seq_q;
  logic                       window_seen_q;
  logic [       SEQ_BITS-1:0] window_full_seq_q;
  logic [    STORED_BITS-1:0] items_q;
  logic                       head_sent_q;
  logic [                2:0] since_head_q;

  // Follow the pairs, tones and frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs_open_q   <= 1'b0;
      pairs_seen_q   <= '0;
      last_tone_q    <= '0;
      taken_before_q <= 1'b0;
      taken_seq_q    <= '0;
      read_seq_q     <= '0;
      window_seen_q  <= 1'b0;
      items_q        <= '0;
      head_sent_q    <= 1'b0;
      since_head_q   <= '1;
    end else begin
      if (pair_valid_q) begin
        pairs_open_q <= !pair_last_q;
        pairs_seen_q <= pair_first_q ? PAIR_COUNT_BITS'(1) : pairs_seen_q + 1'b1;
      end
      if (drain_start) begin
        last_tone_q   <= '0;
        window_seen_q <= 1'b1;
      end else if (high_keep) begin
        last_tone_q <= {1'b1, high_q.tone};
      end else if (low_keep) begin
        last_tone_q <= {1'b1, low_q.tone};
      end
      if (take) begin
        taken_before_q <= 1'b1;
        taken_seq_q    <= event_seq;
        read_seq_q     <= event_seq;
        items_q        <= '0;
        head_sent_q    <= 1'b0;
      end
      if (stream.valid && stream.head) begin
        head_sent_q  <= 1'b1;
        since_head_q <= '0;
      end else if (since_head_q != '1) begin
        since_head_q <= since_head_q + 1'b1;
      end
      if (stream.valid && !stream.head) begin
        items_q <= items_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (drain_start) begin
      window_full_seq_q <= drain_hdr.seq;
    end
  end

  // Inputs
  a_take_when_ready :
  assert property (@(posedge clk) disable iff (checks_off) event_take |-> event_ready)
  else $error("tbx_event: event_take without an offered frame");

  a_drain_apart :
  assert property (@(posedge clk) disable iff (checks_off) drain_start |-> !draining_q)
  else $error("tbx_event: drain started before t_r of the one before");

  a_drain_in_sequence :
  assert property (@(posedge clk) disable iff (checks_off)
    drain_start && window_seen_q |-> drain_hdr.seq == window_full_seq_q + 1'b1)
  else $error("tbx_event: drained windows out of sequence");

  a_pairs_inside_drain :
  assert property (@(posedge clk) disable iff (checks_off)
    pair_valid_q |-> draining_q && (pair_first_q != pairs_open_q))
  else $error("tbx_event: event pair outside a drain or a marker out of place");

  a_pairs_contiguous :
  assert property (@(posedge clk) disable iff (checks_off) pair_valid_q && !pair_last_q |=> pair_valid_q)
  else $error("tbx_event: gap in the event pairs of a window");

  a_pair_count :
  assert property (@(posedge clk) disable iff (checks_off)
    pair_valid_q && pair_last_q |-> pair_first_q ? (PAIRS == 1)
                                                 : (pairs_seen_q == PAIR_COUNT_BITS'(PAIRS - 1)))
  else $error("tbx_event: window of other than %0d event pairs", PAIRS);

  a_no_events_capture_off :
  assert property (@(posedge clk) disable iff (checks_off)
    pair_valid_q && !window_on_q |-> !low_valid_q && !high_valid_q && pair_triggers_q == '0)
  else $error("tbx_event: events or triggers in a window with capture off");

  a_trigger_before_window :
  assert property (@(posedge clk) disable iff (checks_off)
    (low_valid_q -> low_q.trigger_seq != window_seq_q)
        && (high_valid_q -> high_q.trigger_seq != window_seq_q))
  else $error("tbx_event: event ends in the window of its trigger");

  a_triggers_at_most_two :
  assert property (@(posedge clk) disable iff (checks_off) pair_valid_q |-> pair_triggers_q <= 2'd2)
  else $error("tbx_event: more than two triggers in a pair");

  // Fill
  a_closed_by_t_r :
  assert property (@(posedge clk) disable iff (checks_off) fill_end |-> window_closed_q)
  else $error("tbx_event: header counts not settled by t_r");

  a_room_kept :
  assert property (@(posedge clk) disable iff (checks_off) stored_q <= stored_t'(EVENT_MAX))
  else $error("tbx_event: more than %0d events stored", EVENT_MAX);

  a_tone_order :
  assert property (@(posedge clk) disable iff (checks_off)
    (low_keep -> (!last_tone_q[TONE_INDEX_BITS] || low_q.tone > last_tone_q[TONE_INDEX_BITS-1:0]))
        && (high_keep -> (!last_tone_q[TONE_INDEX_BITS]
        || high_q.tone > last_tone_q[TONE_INDEX_BITS-1:0]))
        && (low_keep && high_keep -> low_q.tone < high_q.tone))
  else $error("tbx_event: events out of tone order");

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    for (genvar h = 0; h < HALVES; h++) begin : g_half_check
      a_write_filling_bank :
      assert property (@(posedge clk) disable iff (checks_off)
        g_bank[b].g_half[h].fill_here |-> bank_state_q[b] == BANK_FILL
            && bank_hdr_q[b].hdr.seq == window_full_seq_q)
      else $error("tbx_event: write to bank %0d, which is not filling with its window", b);

      a_no_write_while_read :
      assert property (@(posedge clk) disable iff (checks_off)
        !(g_bank[b].g_half[h].fill_here && walk_valid_q && read_bank_q == bank_t'(b)))
      else $error("tbx_event: write to bank %0d while it is read", b);
    end
  end

  a_write_inside_room :
  assert property (@(posedge clk) disable iff (checks_off)
    (write_enable_q[0] -> 32'(write_addr_q[0]) < HALF_DEPTH)
        && (write_enable_q[1] -> 32'(write_addr_q[1]) < HALF_DEPTH))
  else $error("tbx_event: event written beyond %0d", EVENT_MAX);

  // Banks
  a_one_filling :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(
      {bank_state_q[0] == BANK_FILL, bank_state_q[1] == BANK_FILL, bank_state_q[2] == BANK_FILL}
  ))
  else $error("tbx_event: two banks filling");

  a_one_read :
  assert property (@(posedge clk) disable iff (checks_off) $onehot0(read_mask))
  else $error("tbx_event: two banks read");

  a_filling_is_window :
  assert property (@(posedge clk) disable iff (checks_off)
    (bank_state_q[window_bank_q] == BANK_FILL) == (window_frame_q && draining_q))
  else $error("tbx_event: filling bank out of step with the drain");

  a_drop_without_free :
  assert property (@(posedge clk) disable iff (checks_off)
    drop |-> free_mask == '0 && victim_mask != '0)
  else $error("tbx_event: frame dropped while a bank was free, or none to drop");

  a_allocate_no_fill :
  assert property (@(posedge clk) disable iff (checks_off)
    allocate |-> (bank_state_q[0] != BANK_FILL) && (bank_state_q[1] != BANK_FILL)
        && (bank_state_q[2] != BANK_FILL))
  else $error("tbx_event: bank taken while another still fills");

  a_offered_in_order :
  assert property (@(posedge clk) disable iff (checks_off) take && taken_before_q |-> $signed(
      event_seq - taken_seq_q
  ) > 0)
  else $error("tbx_event: frame %0d offered after frame %0d", event_seq, taken_seq_q);

  a_read_keeps_bank :
  assert property (@(posedge clk) disable iff (checks_off)
    reading |-> bank_state_q[read_bank_q] == BANK_READ && bank_hdr_q[read_bank_q].hdr.seq == read_seq_q)
  else $error("tbx_event: bank of the frame being read changed hands");

  a_ready_low_while_read :
  assert property (@(posedge clk) disable iff (checks_off) take |=> !event_ready)
  else $error("tbx_event: frame still offered while it is read");

  // Items
  a_head_first :
  assert property (@(posedge clk) disable iff (checks_off) stream.valid |-> stream.head == !head_sent_q)
  else $error("tbx_event: head missing or repeated");

  a_items_apart_from_head :
  assert property (@(posedge clk) disable iff (checks_off)
    stream.valid && !stream.head |-> since_head_q >= 3'd1)
  else $error("tbx_event: event item less than two cycles after the head");

  a_items_inside_frame :
  assert property (@(posedge clk) disable iff (checks_off) stream.valid |-> reading)
  else $error("tbx_event: item outside a frame being read");

  a_item_count :
  assert property (@(posedge clk) disable iff (checks_off)
    stream.valid && stream.last |-> (stream.head ? stream.hdr.events == '0
                                                 : EVENT_COUNT_BITS'(items_q) + 1'b1 == stream.hdr.events))
  else $error("tbx_event: frame of other than its header's event count");

  a_item_within_count :
  assert property (@(posedge clk) disable iff (checks_off)
    stream.valid && !stream.head |-> EVENT_COUNT_BITS'(items_q) < stream.hdr.events)
  else $error("tbx_event: more items than the header counts");

  a_flush_has_item :
  assert property (@(posedge clk) disable iff (checks_off) flush_q |-> hold_valid_q || head_held_q)
  else $error("tbx_event: walk ended with nothing to send");

  a_one_output_source :
  assert property (@(posedge clk) disable iff (checks_off) $countones(
      {take, word_valid_q && !word_skip && hold_valid_q, flush_q}
  ) <= 1)
  else $error("tbx_event: two items in one cycle");
`endif

endmodule

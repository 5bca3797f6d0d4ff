// Plan search sequencer

module tbx_search
  import tbx_pkg::*;
#(
    // The sequencer does not depend on the tone count.
    /* verilator lint_off UNUSEDPARAM */
    parameter cfg_t CFG   = CFG_PRODUCT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type  req_t = search_req_t,
    parameter type  rsp_t = search_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    input  req_t req,
    output rsp_t rsp
);

  // A candidate is armed one counted start after the landing before it, as a sweep step with K = 2
  localparam int unsigned SLOT_BITS = 2;
  localparam logic [SLOT_BITS-1:0] SLOT_WINDOWS = SLOT_BITS'(2);

  logic                         running;
  logic                         done;
  logic                         ended;
  logic                         stopped;
  logic                         pending;
  logic                         committing;
  logic [SEARCH_INDEX_BITS-1:0] index;
  logic [SEARCH_INDEX_BITS-1:0] last_index;
  logic [        SEED_BITS-1:0] seed;
  logic [        SEED_BITS-1:0] seed_next;

  // Candidate that landed last, and the measured window of the one before
  // A candidate's report comes after the next candidate has landed, so the two are kept apart.
  logic                         awaiting;
  logic [SEARCH_INDEX_BITS-1:0] landed_index;
  logic [        SEED_BITS-1:0] landed_seed;
  logic                         target_valid;
  logic [                 31:0] target_time;
  logic [SEARCH_INDEX_BITS-1:0] target_index;
  logic [        SEED_BITS-1:0] target_seed;

  // Best candidate so far
  logic [SEARCH_COUNT_BITS-1:0] measured;
  logic [SEARCH_INDEX_BITS-1:0] best_index;
  logic [        SEED_BITS-1:0] best_seed;
  logic [  CREST_PEAK_BITS-1:0] best_peak;
  logic [  CREST_SATS_BITS-1:0] best_sats;

  logic                         report_now;
  logic                         active;
  logic                         own_landed;
  logic                         candidate_landed;
  logic                         last_candidate;
  logic                         report_taken;
  logic                         report_last;
  logic [  CREST_SATS_BITS-1:0] report_sats;
  logic                         report_better;
  logic                         best_stays;
  logic                         next_pass;
  logic                         best_pass;
  logic                         pass;
  logic                         armed;
  logic                         waiting;
  logic                         overdue;

  // Follow the search's own landings
  // While the search runs, every other host change is rejected, so a landing while a pass of the
  // search is pending is that pass's landing.
  assign active = running && !stopped && !req.stop;
  assign own_landed = running && pending && req.landed;
  assign candidate_landed = own_landed && !committing;
  assign last_candidate = index == last_index;

  // Rank the measurement of a candidate
  // The report counts in the cycle after the meter's pulse, when the registers show it, and only
  // when its timestamp is that of the candidate's measured window. The meter holds the fields.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_now <= 1'b0;
    end else begin
      report_now <= req.report.report;
    end
  end

  assign report_taken = active && report_now && target_valid && req.report.time_lo == target_time;
  assign report_last = target_index == last_index;
  assign report_sats = CREST_SATS_BITS'(req.report.dac_sats)
      + CREST_SATS_BITS'(req.report.csum_sats);
  assign report_better = measured == '0 || report_sats < best_sats
      || (report_sats == best_sats && req.report.peak < best_peak);
  assign best_stays = report_taken && report_last && report_better;

  // Start the passes
  // Candidate 0 starts with GO, each later one at the landing of the one before, and the best at
  // the report of the last candidate unless that candidate is the best.
  assign next_pass = candidate_landed && active && !last_candidate;
  assign best_pass = report_taken && report_last && !report_better;
  assign pass = req.go || next_pass || best_pass;

  tbx_step_arm #(
      .COUNT_BITS(SLOT_BITS)
  ) u_step_arm (
      .clk      (clk),
      .rst_n    (rst_n),
      .go       (req.go),
      .landed   (candidate_landed),
      .win_start(req.win_start),
      .staged   (req.staged),
      .windows  (SLOT_WINDOWS),
      .armed    (armed),
      .waiting  (waiting),
      .overdue  (overdue)
  );

  // Sequence the candidates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      done       <= 1'b0;
      ended      <= 1'b0;
      stopped    <= 1'b0;
      pending    <= 1'b0;
      committing <= 1'b0;
      index      <= '0;
      last_index <= '0;
      seed       <= '0;
      seed_next  <= '0;
    end else if (req.go) begin
      running    <= 1'b1;
      done       <= 1'b0;
      ended      <= 1'b0;
      stopped    <= req.stop;
      pending    <= 1'b1;
      committing <= 1'b0;
      index      <= '0;
      last_index <= SEARCH_INDEX_BITS'(req.count - 1'b1);
      seed       <= req.base;
      seed_next  <= req.base + 1'b1;
    end else if (running) begin
      if (req.stop) begin
        stopped <= 1'b1;
      end

      if (next_pass) begin
        index     <= index + 1'b1;
        seed      <= seed_next;
        seed_next <= seed_next + 1'b1;
      end

      if (best_pass) begin
        pending    <= 1'b1;
        committing <= 1'b1;
      end else if (own_landed && !next_pass) begin
        pending <= 1'b0;
      end

      // End at the landing of the last pass, or at once when nothing is pending
      if (best_stays || (own_landed && committing && !stopped && !req.stop)) begin
        running <= 1'b0;
        done    <= 1'b1;
      end else if ((stopped || req.stop) && (own_landed || !pending)) begin
        running <= 1'b0;
        ended   <= 1'b1;
      end
    end
  end

  // Find the measured window of each candidate
  // It is the first window to start after the candidate's landing, which is one steady period of
  // its composite.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting     <= 1'b0;
      landed_index <= '0;
      landed_seed  <= '0;
      target_valid <= 1'b0;
      target_time  <= '0;
      target_index <= '0;
      target_seed  <= '0;
    end else if (req.go) begin
      awaiting     <= 1'b0;
      target_valid <= 1'b0;
    end else begin
      if (report_taken) begin
        target_valid <= 1'b0;
      end

      if (candidate_landed) begin
        awaiting     <= 1'b1;
        landed_index <= index;
        landed_seed  <= seed;
      end else if (awaiting && req.win_start) begin
        awaiting     <= 1'b0;
        target_valid <= 1'b1;
        target_time  <= req.start_time;
        target_index <= landed_index;
        target_seed  <= landed_seed;
      end
    end
  end

  // Keep the best candidate, ties to the earlier one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured   <= '0;
      best_index <= '0;
      best_seed  <= '0;
      best_peak  <= '0;
      best_sats  <= '0;
    end else if (req.go) begin
      measured   <= '0;
      best_index <= '0;
      best_seed  <= '0;
      best_peak  <= '0;
      best_sats  <= '0;
    end else if (report_taken) begin
      measured <= measured + 1'b1;
      if (report_better) begin
        best_index <= target_index;
        best_seed  <= target_seed;
        best_peak  <= req.report.peak;
        best_sats  <= report_sats;
      end
    end
  end

  // Hold a staged candidate for its slot until the search ends
  // The hold drops in the cycle that ends the search, so a restart accepted then can land it.
  assign rsp.hold       = running && pending && !committing && !stopped && !req.stop && waiting;

  // Select the seed by candidate rather than by the ranking
  // Once the last candidate has started, the only pass left is the best's, so the seed does not
  // wait for the report's comparison.
  assign rsp.seed       = req.go ? req.base : (last_candidate ? best_seed : seed_next);

  assign rsp.running    = running;
  assign rsp.done       = done;
  assign rsp.ended      = ended;
  assign rsp.pass       = pass;
  assign rsp.measured   = measured;
  assign rsp.best_index = best_index;
  assign rsp.best_seed  = best_seed;
  assign rsp.best_peak  = best_peak;
  assign rsp.best_sats  = best_sats;

`ifndef SYNTHESIS
  // Keep the reset off the sampled signals
  logic checks_off;
  assign checks_off = !rst_n;

  a_go_idle :
  assert property (@(posedge clk) disable iff (checks_off) req.go |-> !running)
  else $error("tbx_search: GO while a search runs");

  a_count_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      req.go |-> req.count >= SEARCH_COUNT_BITS'(1) && req.count <= SEARCH_COUNT_BITS'(SEARCH_MAX)
      && req.base != '0 && {1'b0, req.base} + (SEED_BITS + 1)'(req.count) <= (SEED_BITS + 1)'(1) << SEED_BITS)
  else $error("tbx_search: GO with a candidate count or base seed out of range");

  a_pass_alone :
  assert property (@(posedge clk) disable iff (checks_off) pass |-> !pending || own_landed)
  else $error("tbx_search: pass started over a pending pass");

  a_landed_armed :
  assert property (@(posedge clk) disable iff (checks_off) candidate_landed && !stopped |-> armed)
  else $error("tbx_search: candidate landed before it was armed");

  a_landed_on_time :
  assert property (@(posedge clk) disable iff (checks_off)
      candidate_landed && !stopped |-> !overdue)
  else $error("tbx_search: candidate landed after its second start");

  a_measured_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      measured <= SEARCH_COUNT_BITS'(last_index) + 1'b1 && best_index <= last_index)
  else $error("tbx_search: more candidates measured than started");

  a_status_apart :
  assert property (@(posedge clk) disable iff (checks_off) !(done && ended) && !(running && (done || ended)))
  else $error("tbx_search: running, done and ended overlap");

  a_target_before_report :
  assert property (@(posedge clk) disable iff (checks_off)
      awaiting && req.win_start && !candidate_landed && !stopped |-> !target_valid || report_taken)
  else $error("tbx_search: measured window set before the last one was reported");
`endif

endmodule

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

  // Signed width of the best's saturations less the report's two counts
  localparam int unsigned RANK_BITS = CREST_SATS_BITS + 2;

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

  // Best candidate so far, and the report ranked in the cycle before
  logic [SEARCH_COUNT_BITS-1:0] measured;
  logic [SEARCH_INDEX_BITS-1:0] best_index;
  logic [        SEED_BITS-1:0] best_seed;
  logic [  CREST_PEAK_BITS-1:0] best_peak;
  logic [  CREST_SATS_BITS-1:0] best_sats;
  logic [SEARCH_INDEX_BITS-1:0] kept_index;
  logic [        SEED_BITS-1:0] kept_seed;
  logic [  CREST_PEAK_BITS-1:0] kept_peak;
  logic [  CREST_SATS_BITS-1:0] kept_sats;
  logic                         take_best;
  logic [SEARCH_INDEX_BITS-1:0] taken_index;
  logic [        SEED_BITS-1:0] taken_seed;
  logic [  CREST_PEAK_BITS-1:0] taken_peak;
  logic [  CREST_SATS_BITS-1:0] taken_sats;

  logic                         active;
  logic                         own_landed;
  logic                         candidate_landed;
  logic                         last_candidate;
  logic                         report_taken;
  logic                         report_last;
  logic [  CREST_SATS_BITS-1:0] report_sats;
  logic [        RANK_BITS-1:0] rank_best;
  logic [        RANK_BITS-1:0] rank_dac;
  logic [        RANK_BITS-1:0] rank_csum;
  logic [        RANK_BITS-1:0] below_sum;
  logic [        RANK_BITS-1:0] below_carry;
  logic [        RANK_BITS-1:0] above_sum;
  logic [        RANK_BITS-1:0] above_carry;
  logic [        RANK_BITS-1:0] below;
  logic [        RANK_BITS-1:0] above;
  logic                         fewer_sats;
  logic                         more_sats;
  logic                         report_better;
  logic                         best_stays;
  logic                         next_pass;
  logic                         best_chosen;
  logic                         best_pass;
  logic                         best_kept;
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
  assign seed_next = seed + 1'b1;

  // Rank the measurement of a candidate
  // A report counts in its own cycle, and only when its timestamp is that of the candidate's
  // measured window.
  assign report_taken = active && req.report.report && target_valid
      && req.report.time_lo == target_time;
  assign report_last = target_index == last_index;
  assign report_sats = CREST_SATS_BITS'(req.report.dac_sats)
      + CREST_SATS_BITS'(req.report.csum_sats);

  // Compare the report's saturations with the best's without adding the two counts first
  // The report's fields arrive late in the cycle, so each test takes one carry-save step and
  // one carry chain. The sign of best - D_s - C_s - 1 tells fewer, that of D_s + C_s - best - 1
  // tells more, and neither means a tie.
  assign rank_best = RANK_BITS'(kept_sats);
  assign rank_dac = RANK_BITS'(req.report.dac_sats);
  assign rank_csum = RANK_BITS'(req.report.csum_sats);

  assign below_sum = rank_best ^ ~rank_dac ^ ~rank_csum;
  assign below_carry = ((rank_best & ~rank_dac) | (rank_best & ~rank_csum) | (~rank_dac & ~rank_csum))
      << 1 | RANK_BITS'(1);
  assign above_sum = rank_dac ^ rank_csum ^ ~rank_best;
  assign above_carry = ((rank_dac & rank_csum) | (rank_dac & ~rank_best) | (rank_csum & ~rank_best))
      << 1;
  assign below = below_sum + below_carry;
  assign above = above_sum + above_carry;
  assign fewer_sats = !below[RANK_BITS-1];
  assign more_sats = !above[RANK_BITS-1];

  assign report_better = measured == '0 || fewer_sats
      || (!more_sats && req.report.peak < kept_peak);
  assign best_stays = report_taken && report_last && report_better;

  // Start the passes
  // Candidate 0 starts with GO, each later one at the landing of the one before, and the best
  // after the report of the last candidate unless that candidate is the best.
  assign next_pass = candidate_landed && active && !last_candidate;
  assign best_chosen = report_taken && report_last && !report_better;
  assign pass = req.go || next_pass || best_pass;

  // Act on the last report in the cycle after it
  // The ranking ends late in the report's cycle, so it only sets these flags. The best's pass then
  // starts one cycle on and completes in the same channel sample, since the report falls in the
  // second cycle of one. A STOP in between no longer undoes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_pass <= 1'b0;
      best_kept <= 1'b0;
    end else begin
      best_pass <= best_chosen && !req.go;
      best_kept <= best_stays && !req.go;
    end
  end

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
    end else if (running) begin
      if (req.stop) begin
        stopped <= 1'b1;
      end

      // Step on at every landing but the last, so a stop in the landing cycle reaches the pass alone
      if (candidate_landed && !last_candidate) begin
        index <= index + 1'b1;
        seed  <= seed_next;
      end

      if (best_pass) begin
        pending    <= 1'b1;
        committing <= 1'b1;
      end else if (own_landed && !next_pass) begin
        pending <= 1'b0;
      end

      // End at the landing of the last pass, or at once when nothing is pending
      if (best_kept || (own_landed && committing && !stopped && !req.stop)) begin
        running <= 1'b0;
        done    <= 1'b1;
      end else if ((stopped || req.stop) && (own_landed || !(pending || best_pass))) begin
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
  // The ranking decides late in the report's cycle, so it sets one flag, and the next cycle takes
  // the best from the report's copy or the kept one through a multiplexer of flops. Reports come a
  // window apart, so the ranking compares with the kept best, which has taken the last one by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      measured    <= '0;
      kept_index  <= '0;
      kept_seed   <= '0;
      kept_peak   <= '0;
      kept_sats   <= '0;
      take_best   <= 1'b0;
      taken_index <= '0;
      taken_seed  <= '0;
      taken_peak  <= '0;
      taken_sats  <= '0;
    end else if (req.go) begin
      measured   <= '0;
      kept_index <= '0;
      kept_seed  <= '0;
      kept_peak  <= '0;
      kept_sats  <= '0;
      take_best  <= 1'b0;
    end else begin
      if (report_taken) begin
        measured <= measured + 1'b1;
      end
      kept_index  <= best_index;
      kept_seed   <= best_seed;
      kept_peak   <= best_peak;
      kept_sats   <= best_sats;
      take_best   <= report_taken && report_better;
      taken_index <= target_index;
      taken_seed  <= target_seed;
      taken_peak  <= req.report.peak;
      taken_sats  <= report_sats;
    end
  end

  assign best_index     = take_best ? taken_index : kept_index;
  assign best_seed      = take_best ? taken_seed : kept_seed;
  assign best_peak      = take_best ? taken_peak : kept_peak;
  assign best_sats      = take_best ? taken_sats : kept_sats;

  // Hold a staged candidate for its slot until the search ends
  // The hold drops in the cycle that ends the search, so a restart accepted then can land it.
  assign rsp.hold       = running && pending && !committing && !stopped && !req.stop && waiting;

  // Select the seed by candidate rather than by the ranking
  // Once the last candidate has started, the only pass left is the best's, so the seed does not
  // wait for the report's comparison.
  assign rsp.seed       = req.go ? req.base : (last_candidate ? best_seed : seed_next);

  assign rsp.running    = running && !best_kept;
  assign rsp.done       = done || best_kept;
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
  assert property (@(posedge clk) disable iff (checks_off) req.go |-> !rsp.running)
  else $error("tbx_search: GO while a search runs");

  a_count_legal :
  assert property (@(posedge clk) disable iff (checks_off)
      req.go |-> req.count >= SEARCH_COUNT_BITS'(1) && req.count <= SEARCH_COUNT_BITS'(SEARCH_MAX)
      && req.base != '0 && {1'b0, req.base} + (SEED_BITS + 1)'(req.count) <= (SEED_BITS + 1)'(1) << SEED_BITS)
  else $error("tbx_search: GO with a candidate count or base seed out of range");

  a_pass_alone :
  assert property (@(posedge clk) disable iff (checks_off)
      pass |-> !pending || own_landed || best_pass)
  else $error("tbx_search: pass started over a pending pass");

  a_landed_armed :
  assert property (@(posedge clk) disable iff (checks_off) candidate_landed && !stopped |-> armed)
  else $error("tbx_search: candidate landed before it was armed");

  a_landed_on_time :
  assert property (@(posedge clk) disable iff (checks_off)
      candidate_landed && !stopped |-> !overdue)
  else $error("tbx_search: candidate landed after its second start");

  a_rank_exact :
  assert property (@(posedge clk) disable iff (checks_off)
      req.report.report |-> !take_best && fewer_sats == (report_sats < best_sats)
      && more_sats == (report_sats > best_sats))
  else $error("tbx_search: carry-save ranking differs from the sum of the saturations");

  a_measured_bound :
  assert property (@(posedge clk) disable iff (checks_off)
      measured <= SEARCH_COUNT_BITS'(last_index) + 1'b1 && best_index <= last_index)
  else $error("tbx_search: more candidates measured than started");

  a_status_apart :
  assert property (@(posedge clk) disable iff (checks_off)
      !(rsp.done && rsp.ended) && !(rsp.running && (rsp.done || rsp.ended)))
  else $error("tbx_search: running, done and ended overlap");

  a_target_before_report :
  assert property (@(posedge clk) disable iff (checks_off)
      awaiting && req.win_start && !candidate_landed && !stopped |-> !target_valid || report_taken)
  else $error("tbx_search: measured window set before the last one was reported");
`endif

endmodule

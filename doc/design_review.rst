Design review
=============

The plan of the block was reviewed before design work by engineers who had only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan added six more cases. The table gives each failing case, its severity, the fix or the reason for none, and the test or run that covers it. Tests named ``case-*`` are top-level cases run by ``make test``, and ``unit-*`` are unit testbenches.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A swap that disables a tone lands at a window start. Through both banks the change reaches the last samples of the previous window, which had already been dumped and left unflagged. A channel-sum clip early in a window reaches back the same way.
     - high
     - The window flags stay open after the dump (36 channel samples), and the last window of an epoch and the last window before a stop or restart carry the reconfiguration flag, as does the first window of an epoch.
     - ``case-landing_swap_n_loopback``, ``case-landing_swap_n_adc``, ``case-clip_in_phase``, ``case-clip_edge_64``
   * - R2
     - With the window start as the only dump trigger, a stop left the last window undumped, and the next start dumped it together with the idle samples under the old descriptor. The first start after reset dumped accumulators that were never cleared.
     - high
     - Four sideband bits (finish, start, abort, clip). The demodulators accumulate only between a start and the following finish or abort.
     - ``case-start_stop``, ``case-first_cycle_access``, ``unit-demod``
   * - R3
     - Re-arming the delay line's fill counter at every start masked the finish marker of a complete window when a restart or start followed closely.
     - high
     - The line is written every channel sample and its output is qualified only after reset and after a delay write. A start is rejected while stopping, and the delay can be written only when idle.
     - ``case-restart_offsets``, ``case-start_stop``, ``unit-tone``
   * - R4
     - Checking each PPS pulse against the previous qualified pulse locked the input out after one missing pulse.
     - high
     - An expected time that advances one period per miss, and re-acquisition after a programmed number of misses. The rule is in the datapath chapter.
     - ``case-pps_missing_pulse`` (an armed start after a missing pulse), ``case-pps_runts``, ``case-pps_early_outside``, ``case-pps_jitter``, ``case-pps_reacquire``, and the qualifier tests of ``make model-test``
   * - R5
     - Rewriting N_NEXT while a new-N change was staging mixed two window lengths across the tones.
     - high
     - The commit copies N_NEXT into a pending N that the staging pass, the lanes and the sequencer use.
     - ``case-n_next_rewrite``, ``unit-regs``
   * - R6
     - A sweep step landed at the next window start instead of the K-th, and host writes to a shared table RAM stretched the staging pass past the shortest window.
     - medium
     - One single-port RAM per table bank, staging has priority on its bank and the host's wait is bounded by 2T - 1 cycles. A sweep step is held until its K-th window start.
     - ``product-case-sweep_r6_1024`` (K = 1 at 1,024 tones and N = 1,024 while the host writes the shadow bank every 2 cycles), ``case-sweep_k3_hold`` (K = 3), ``case-sweep_restart``, ``case-sweep_corners`` and ``case-sweep_stop_armed``. The table part by ``unit-regs`` and the wait bound by ``make formal``.
   * - R7
     - Chips whose resets were released a cycle apart started windows 4 converter samples apart, because the channel-sample phase ran from each chip's reset.
     - high
     - The channel-sample phase and bank parity are derived from the sample counter, which an armed PPS start loads.
     - ``pps-two-chips`` (two instances with resets released 1, 2 and 3 cycles apart, one PPS, DAC words and frames compared cycle by cycle and byte for byte), and the derivation by every unit test and case
   * - R8
     - A monitor that followed the drain needed two ports on a single-port result bank, and sharing the port left little margin on the output latency target.
     - medium
     - The drain moves two tones per cycle and the monitor reads a bank only once it is complete and flagged.
     - ``case-output_latency``, ``unit-demod``
   * - R9
     - A 256-deep delay line asked to hold the fixed loop latency plus 0 to 255 wrapped to a short delay at the top of the range.
     - high
     - The delay register holds the total delay, 28 to 255, and the fixed latency is below 64 channel samples.
     - ``case-delay_min``, ``case-delay_max``, ``case-apb_errors``
   * - R10
     - Restarts in quick succession pushed descriptors whose markers had not left the delay line and overflowed the descriptor FIFO.
     - high
     - A start or restart is rejected while the previous start's marker is in flight, which bounds the descriptors in flight to three.
     - ``case-start_back_to_back``, ``unit-demod``

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - An asynchronous PPS resolved by a synchronizer one cycle later on one chip than on another starts that chip 4 converter samples late.
     - high
     - PPS is synchronous to the clock, captured in one flop and constrained like every input (interface chapter, port table and datapath chapter, PPS alignment).
     - ``pps-two-chips``, where chip B sees every pulse 1 to 3 cycles later on its own count, and ``case-pps_first_cycle``
   * - S2
     - A PPS start that changes the frame parity corrupts the previous window, which is still in the loop, without flagging it.
     - high
     - A counter load that changes C mod 16 discards every window not yet dumped and makes the demodulators ignore the markers in flight (datapath chapter, PPS alignment).
     - ``case-pps_start_parity`` (loads that change C mod 8 and only the parity while windows run), ``case-pps_swap_n_start``
   * - S3
     - A lasting level shift is flagged as a glitch forever because flagged values do not update the statistics, and substitution then freezes the output.
     - medium
     - A tone flagged in a programmed number of consecutive windows restarts its statistics and stops substituting (datapath chapter, Quality monitor statistics).
     - ``case-monitor_level_shift``, ``unit-qmon``
   * - S4
     - When the first frame of an epoch is dropped, the monitor never restarts its statistics for the new epoch.
     - medium
     - The monitor restarts its statistics whenever the epoch of the next window differs from the last one it processed.
     - ``case-monitor_epoch_drop``, ``unit-qmon``
   * - S5
     - A PPS start that loads the counter far back leaves the expected pulse time far ahead, and every later pulse is ignored.
     - high
     - The load sets the expected time to the loaded time plus one period in the same cycle.
     - ``case-pps_load_far_back``
   * - S6
     - A commit soon after reset stages table entries that the clear pass has not yet written.
     - high
     - Already handled by the plan of record as specified: the staging pass of a commit during the clear pass starts when the clear pass ends.
     - ``case-first_cycle_access``, ``unit-regs``

Review of the additions
-----------------------

The monitor statistics, PPS alignment, the sweep sequencer and the landing of settings changed the architecture. Apart from the reading below, no review of them by engineers outside their design was held. The cases below were found while they were designed and by their tests. Rows F1 and F2 come from an independent reading of ``tbx_qmon``, ``tbx_pps``, ``tbx_time``, ``tbx_sweep``, ``tbx_settings`` and the register pages against the datapath and interface chapters by an engineer who did not design them. The reading found no deadlock, lost or duplicated record, wrapping counter or missing reset in those files.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - A frame that starts fewer than 9 cycles after the previous one, after an odd gap, puts the monitor's first state reads in the bank that is still taking the previous frame's last write-backs.
     - high
     - Each monitor bank has a one-word holding register that takes a write-back which meets a read, and writes it in the next free cycle (datapath chapter, Pipeline and state memory).
     - ``unit-qmon`` (odd gaps below 9 cycles between frames)
   * - A2
     - A PPS load that changes C mod 8 gives one channel sample of one cycle. The reference delay then wrote its RAM twice in a row, and its output register took the macro output of a write cycle, an undefined word.
     - high
     - The reference delay's output registers load only in the cycle after a read, and its fill count counts pointer steps. The demodulators ignore the sideband until every entry written before the load has left the delay.
     - ``case-pps_start_parity``, ``case-pps_runts``, ``pps-two-chips``
   * - A3
     - A headroom or front-end write while windows run took effect at an index that no rule fixed, inside a window that was then sent unflagged.
     - high
     - Settings written while running are held and land at the next window start with a new epoch. The headroom applies from generator index s and the front end from channel sample s + D - 10, so only windows flagged as reconfigured see both values.
     - ``case-settings_headroom_running``, ``case-settings_select_running``, ``case-settings_dc_running``, ``case-settings_iq_running``, ``case-settings_idle_edge``
   * - A4
     - A host commit during a sweep would replace the staged step and move the sweep off its K-th window start.
     - medium
     - Commits during a sweep are rejected with the sweep error bit, and only the sweep's own STOP ends it.
     - ``case-sweep_commit_rejected``, ``unit-regs``
   * - A5
     - After a PPS start the counter holds the load time T0 in the load cycle, W + 3 cycles after the pulse, while the expected time is set to T0 plus one period. The next pulse therefore arrives 4(W + 3) counter units before its expected time.
     - medium
     - The expected time after a load is the start pulse's own time on the new scale, T0 - 4(W + 3), plus one period, so a pulse exactly one period later lands on it with zero error (datapath chapter, Armed start).
     - ``case-pps_exact_period_w1``, ``case-pps_exact_period_w40`` (tolerance 0, then a jitter bound of 8), ``pps-two-chips`` (tolerance 0), ``case-pps_load_far_back``
   * - A6
     - At a load that changes C mod 8 the DC estimate took one update from a channel sample of one cycle, and the DAC words of the 48 channel samples after any load carried old samples through the new phase. Two chips fed the same pulse then disagreed on their DAC words after the load, and the model could not predict either.
     - medium
     - The front end skips the DC update of the channel sample that holds the cycle before the load. The DAC port drives zero and no clip event is counted from the load cycle until 64 channel samples later, with the settling flag of the time base that also covers reset (datapath chapter, Counter load).
     - ``case-pps_dc_tracking``, ``case-pps_clip_before_load``, ``pps-two-chips`` (DAC words compared from the load cycle at skews 1 to 3), ``unit-synth`` (two loads with clipping on both sides)
   * - A7
     - A monitor settings write while frames flow could switch the monitor inside a frame, or at a frame other than the one the rule gives, and no top-level test would see it, because the cases wrote the settings only between frames.
     - medium
     - None needed in the design. The rule was restated at the result buffer's output, which the testbench can observe, and a case writes the settings while frames flow.
     - ``monitor-switch`` (nine writes, inside frames, at a frame's first record and in a long stall, each placed at exactly one frame)
   * - A8
     - The assertions of the banks that skip a counter load detected it from a jump of the counter, which the unit testbenches' own time base always showed, so some assertions of ``tbx_synth``, ``tbx_anly`` and ``tbx_fft16`` never ran in those testbenches.
     - medium
     - The assertions skip a load by the time base's load flag, which the unit testbenches drive. An inverted output check that passed ``unit-anly`` before now fails it.
     - ``unit-anly``, ``unit-synth``
   * - A9
     - Four assertions that check the monitor's pipelined arithmetic against the formulas written whole fired in the coverage build although every record matched the model, so that build left them out.
     - low
     - The design was right. The checks took ``$past`` of nets declared inside the per-part generate loop, which Verilator 5.052 samples from the loop's first iteration, so the Q checks compared against the I formulas. The formulas now sit in module-level arrays indexed by the part, and the checks run in both simulators.
     - ``unit-qmon``, ``glitch-target``, ``cases-monitor`` and ``make coverage``
   * - F1
     - A settings write that completes in the second cycle of channel sample m, four channel samples before a window boundary, landed one window late, because the register file passed the pending flag to the sequencer a cycle after the write and the sequencer gathers requests per channel sample.
     - medium
     - The register file passes the pending flag as it will be in the next cycle, so the write is gathered in its own channel sample, and it drops in the landing cycle, so a write right after a landing makes settings pending again. Assertions check both.
     - ``case-settings_second_cycle_lead``, ``case-settings_after_landing``, ``make formal-sva``
   * - F2
     - A miss limit lowered below the current count of consecutive misses never ended the lock, because the count after the miss was compared for equality with the limit.
     - medium
     - The qualifier re-acquires when the count after a miss is at or above the limit. The proof's reference and the simulation checker had copied the equality and now follow the datapath chapter.
     - ``case-pps_limit_lowered``, ``make formal`` (PPS qualifier)
   * - F3
     - A pulse decided in the cycle before a counter load, possible only at W = 1 with a tolerance of about a period, was covered by two rules that set E differently.
     - low
     - The datapath chapter states that the load sets E in cycle t_L, which is what the design does.
     - Not covered by a case

Review of the tracking loop
---------------------------

The resonance-tracking loop changed the architecture, so its plan was reviewed in the same way before design work. The reviewer worked five cases through the plan that broke it. The reviewer also recomputed the tracked frame's latency, the tracking pass against the next drain, the dump registers against the later drain start and the four products a cycle against the stage budget, and found them sound. The cases named below run the loop through the resonator plant of the converter model, or in digital loopback with eta chosen to read a fixed detuning, and compare every frame bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A resonance at rest 0.3 bin above a tone, with the estimate a pure integrator of the error: the estimate climbs past the hysteresis, the tone moves a bin, the residual turns to -0.7 bin and the estimate falls back, so the tone retunes every 15 to 20 windows for ever and flags two windows each time.
     - high
     - The estimate f_t is a filtered position of the resonance, updated toward 256 p + e_t with p the offset in force in the measured window, so it settles between bins and the hysteresis holds the tone.
     - ``case-track_rest_between_bins`` (two resonances halfway between bins, no tracking landing over the 52 windows after settling)
   * - T2
     - A move lands at s_L, then a restart or a PPS load aborts or discards the window that starts at s_L. The lockout waited for that window to drain, so tracking stopped for every tone until reset.
     - high
     - Descriptors carry a tracking-landing count, and the lockout ends at the first window drained or discarded whose count is that of the landing.
     - ``case-track_restart_pps`` (a restart and a PPS start inside the first window after a landing, and the loop moves again after each), ``unit-track``
   * - T3
     - At N = 1,024 with D = 255 the decided offset lands two windows later, but the records of the windows between reported the decided offset, one bin off the applied one. A cancel also left the decided offset out of step with the lanes.
     - high
     - Separate applied and decided offsets. A record reports the offset in force at its window's start, taken from the window's count. After a cancel the decided offset reads as the applied one.
     - ``case-track_commit_cancel`` (N = 1,024, D = 255, commits while the pass runs, while the landing is armed within three channel samples and while it is armed later), ``product-case-track_closed_1024``
   * - T4
     - A one-bin move at N = 1,024 shifts a tone's I and Q by far more than k sigma. The retune records skipped the monitor's statistics but the mean still held the old values, so the next records were flagged, the tone then restarted, and with substitution on they were replaced by a stale mean.
     - high
     - Bit 7 of the flag byte marks the retune records. The monitor takes them as unusable and re-seeds the tone, so its next usable record sets the mean, keeps the variance and is not judged.
     - ``case-track_monitor_retune`` (k = 5 with substitution while tones move, glitch flags and ``GLITCHES`` as the model gives), ``unit-qmon``
   * - T5
     - A lasting step of a resonance larger than the outlier limit: every later window failed the outlier test and the tone stayed off its resonance for ever.
     - medium
     - A per-tone run of consecutive outliers. When it reaches the programmed count the record is taken, the estimate is re-seeded from it and a re-acquisition is counted.
     - ``case-track_outlier_glitch`` (a step of 2.1 bins with a limit of 1.17 bins re-acquires after three outliers, and a one-window glitch of the same size moves nothing), ``unit-track``

Review of photon-pulse capture
------------------------------

Photon-pulse capture changed the architecture, so its plan was reviewed in the same way before design work, by a reviewer who had the requirements, the plan and the block's specification. The reviewer worked five cases through the plan that broke it. The reviewer also recomputed the bandwidth of BOTH mode at N = 1,024 and 50% ready, an event frame's latency at 64 events a window, the frame FIFO for event frames at both tone counts, the 16-byte event, two event writes a cycle into sub-banks by event index parity, the 256-entry coincidence history, the capture memory's read-modify-write at two tones a cycle, the result buffer's reuse margin and the clear at every first-of-epoch window, and found them sound. The cases below run through the resonator plant of the converter model, whose pulses decay by x - (x >>> k) every channel sample, and compare frames of both kinds bit for bit.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - N = 1,024 in BOTH mode. The sink stalls for about 2,000 cycles, so the event frame of window k - 1 starts only 7 cycles before the drain of window k + 1, which reused its bank. The frame was read at one beat a cycle while the new drain wrote two events a cycle into the same bank, passed the reader, and the rest of the frame carried the events of window k + 1 under a CRC that checked.
     - high
     - Three event banks (filling, waiting, being read), so a started frame is never in the bank being filled. A drain start that finds no free bank drops the oldest event frame that has not started, and the drop is counted.
     - ``case-capture_stall_drops`` (BOTH and EVENTS, many events a window, ready low for one to three window periods at several phases), ``case-capture_epoch_events_dropped`` (every frame of one epoch dropped), ``unit-event``, and the event store proof of ``make formal`` (every kept event sent once in its own window's frame, the drop rule)
   * - P2
     - The loop's use of a record waits for its trigger test, so the plan lengthened the loop's pipeline and with it t_r. With N = 1,024 and D = 184 a move that had landed at s + 2N would land at s + 3N, and the region's wait bound would grow, even with capture off.
     - medium
     - The capture stages fit in the slack before t_r, which stays c_d + T/2 + 24. Both units finish their write-backs before t_r, so the tracking pass, its landing and the region keep their timing in every mode.
     - every tracking case of the test suite, unchanged, and ``product-case-capture_track_d184_1024`` (capture on, tracking in RUN, landings as the tracking rules place them)
   * - P3
     - A cosmic ray at 80% of window S shifts 40 resonators. 20 trigger in S and 20 in S + 1, so with C = 30 neither window's count exceeds C and all 40 events go out as photons. With a maximum length of 1 a pulse could end in its own trigger window, before that window's count was known.
     - medium
     - A window is coincident when its triggers together with those of the window before or after exceed C. The mark of S is set when the drain of S + 1 ends and the veto is applied when an event frame is read out. The maximum length is 2 to 255.
     - ``case-capture_shower_early``, ``case-capture_shower_mid``, ``case-capture_shower_late`` (veto on and off), ``case-capture_rejects`` (maximum length 1 rejected), ``unit-event``
   * - P4
     - BOTH mode with the monitor at k = 5 and substitution on. A pulse of 40 sigma stays above 5 sigma for 5 windows, so it was flagged as glitches and replaced by the mean in the window frames. A pulse flagged for 8 windows restarted the tone on its tail.
     - medium
     - The pulse bit travels with the record to the monitor, which treats a pulse record as a retune record: no update, no glitch decision, no substitution, and the tone is re-seeded afterwards.
     - ``case-capture_both_monitor`` (k = 5 with substitution, pulses on several tones, window frames and glitch counts as the model gives, and the case is refused unless the model without the monitor's pulse gate predicts glitch flags or substitutions on pulse records), ``unit-qmon``
   * - P5
     - The plan widened ``paddr`` to 17 bits for the per-tone capture region, which changed the ports of the top level, although 0x4000 to 0x7FFF are unmapped in release 1.1.
     - low
     - The region sits at 0x4000 + 16t and ``paddr`` stays 16 bits.
     - ``case-capture_rejects`` (the region at its first and last tone and one address past it), ``unit-regs``

Review of square-wave excitation and crest-factor control
---------------------------------------------------------

Square-wave excitation, the phase plan, the crest meter and the search changed the architecture, so their plan was reviewed in the same way before design work. The reviewer worked six cases through the plan that broke it. The reviewer also recomputed the quadrant sign bits (exactly 50% duty), L = 24 against the CORDIC's amplitude (-0.12 dB), the power ratio of 0.9 dB (0.79 dB per tone with L = 24), the crest-factor formula, eight squares and magnitudes a cycle, the two-window hold against a staging pass of 1,064 cycles at 1,024 tones, a clean measured window behind the landing window, 2L per sample for a square tone on its own reference, and the noise-floor target being unaffected by fixed pickups, which add a bias but no noise, and found them sound. The cases below compare every frame bit for bit, and read the crest page against the model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q1
     - N = 65,520, tones A at +55 MHz (w = 16,016) and B at -20 MHz (w = 59,696) in one channel pass the collision rule of the first release, but in SQUARE mode A's -3rd harmonic and B's reference -3rd harmonic share bin 17,472, so B picks up A with weight 1/9. At N = 1,040, w = 345 and w = 1 meet through the (3, 5) pair with weight 1/15. The plan claimed that the old rule kept square tone sets clean.
     - high
     - Square-mode tone sets are free of collisions for every excitation and reference harmonic pair with \|n m\| <= 15, including the neighbouring-channel mapping, and the case generator refuses a square-mode set that breaks the rule unless the case asks for the collision. Crosstalk through harmonics that fall on other resonators is stated as a limitation of square mode.
     - the pair-rule tests of ``model-test`` (both examples of this row), ``case-square_pair_33`` (a (3, 3) pair at N = 65,520 whose frames match the model, with the pickup the model measures given in the case summary), ``noise-floor-square`` (1,024 tones that pass the pair rule)
   * - Q2
     - A full-scale tone at N = 65,520 puts about 5.6e14 into the window power, twice 2^48, and the worst case is about 2^50. The 48-bit accumulate was also a one-cycle 48-bit add, past the budget of one 32-bit add a stage.
     - medium
     - A 50-bit power sum, kept in pieces whose carries are registered into the next piece a cycle later and resolved after the window's last sample.
     - ``product-case-crest_longest_1024`` (N = 65,534, full-scale composite, power above 2^48, meter registers bit-exact with the model), ``unit-crest``, synthesis of ``tbx_crest`` alone in both builds
   * - Q3
     - Tracking in RUN at N = 65,520 with eta_t from a SINE sweep, and the host switches to SQUARE. The settings landing kept the loop state, but square I and Q carry the harmonic terms, so eta_t leaves a constant error and the loop walks the tones off their resonances.
     - medium
     - An excitation write is rejected unless the tracking mode is OFF and the loop is off, and tracking cannot leave OFF while an excitation write is held. Calibrations are stated to belong to one mode.
     - ``case-square_track_writes`` (EXCITATION written with TRACK_MODE OFF, RUN and HOLD and while the return to OFF is pending, and TRACK_MODE written while an excitation write is held)
   * - Q4
     - M = 4, N = 1,024. After the last candidate lands and before its report no change is pending and no sweep runs, so a second GO passed every check, staged a new candidate over the unmeasured window, and collided with the first search's commit of the best and its status.
     - medium
     - GO is rejected while a search runs, which lasts until the best's landing, or until the last report when the last candidate stays. STOP stages nothing further, neither a candidate nor the best.
     - ``case-search_go_running`` (GO just after GO, after the last candidate's landing and between the last report and the best's landing), ``case-search_stop_points`` (STOP before a candidate's landing, in its measured window, and between the last report and the best's landing)
   * - Q5
     - The search ranked candidates by the DAC peak only. A candidate with the lowest DAC peak can still saturate a channel sum in every window, flagging every frame clip, while a rejected candidate did not, and the saturation trims the peak it contributes to.
     - medium
     - The meter also counts channel-sum saturations in its window, and candidates are ranked by saturations first, then by peak. A saturation of v inside the synthesis bank is not counted, which the specification states as a limitation.
     - ``product-case-search_saturate_1024`` (a headroom at which some candidates saturate a channel sum, and the model's pick, with no saturation, lands)
   * - Q6
     - Base seed 0 gave candidate seeds 1, 1, 2, ..., and base 0xFFFFFFFF gave 0xFFFFFFFF, 1, 1, so two candidates were the same plan.
     - low
     - Seeds are b + c modulo 2^32, and a GO whose seeds include 0 is rejected.
     - ``case-search_base_seeds`` (b = 0 and b = 0xFFFFFFFF with M = 2 rejected, a base just below the wrap accepted)

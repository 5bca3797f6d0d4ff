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
     - Not covered: PPS qualification is not built yet.
   * - R5
     - Rewriting N_NEXT while a new-N change was staging mixed two window lengths across the tones.
     - high
     - The commit copies N_NEXT into a pending N that the staging pass, the lanes and the sequencer use.
     - ``case-n_next_rewrite``, ``unit-regs``
   * - R6
     - A sweep step landed at the next window start instead of the K-th, and host writes to a shared table RAM stretched the staging pass past the shortest window.
     - medium
     - One single-port RAM per table bank, staging has priority on its bank and the host's wait is bounded by 2T - 1 cycles. A sweep step is held until its K-th window start.
     - The table part by ``unit-regs`` and the wait bound by ``make formal``. Not covered: the sweep sequencer is not built yet.
   * - R7
     - Chips whose resets were released a cycle apart started windows 4 converter samples apart, because the channel-sample phase ran from each chip's reset.
     - high
     - The channel-sample phase and bank parity are derived from the sample counter, which an armed PPS start loads.
     - The derivation by every unit test and case. Not covered: the PPS start is not built yet.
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
     - Not covered: PPS qualification is not built yet.
   * - S2
     - A PPS start that changes the frame parity corrupts the previous window, which is still in the loop, without flagging it.
     - high
     - A counter load that changes C mod 16 discards every window not yet dumped and makes the demodulators ignore the markers in flight (datapath chapter, PPS alignment).
     - Not covered: the PPS start is not built yet.
   * - S3
     - A lasting level shift is flagged as a glitch forever because flagged values do not update the statistics, and substitution then freezes the output.
     - medium
     - A tone flagged in a programmed number of consecutive windows restarts its statistics and stops substituting (datapath chapter, Quality monitor statistics).
     - Not covered: the monitor statistics are not built yet.
   * - S4
     - When the first frame of an epoch is dropped, the monitor never restarts its statistics for the new epoch.
     - medium
     - The monitor restarts its statistics whenever the epoch of the next window differs from the last one it processed.
     - Not covered: the monitor statistics are not built yet.
   * - S5
     - A PPS start that loads the counter far back leaves the expected pulse time far ahead, and every later pulse is ignored.
     - high
     - The load sets the expected time to the loaded time plus one period in the same cycle.
     - Not covered: PPS qualification is not built yet.
   * - S6
     - A commit soon after reset stages table entries that the clear pass has not yet written.
     - high
     - Already handled by the plan of record as specified: the staging pass of a commit during the clear pass starts when the clear pass ends.
     - ``case-first_cycle_access``, ``unit-regs``

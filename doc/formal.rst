Formal verification
===================

Eight units are checked with formal proofs at small sizes, for the properties that simulation reaches least reliably: order through the descriptor FIFO and the frame store, the choice between window and event frames, ownership of the two result banks and of the three event banks, events kept, lost and sent exactly once, the APB handshake, the effect of a rejected write, the gate on window starts, the PPS qualifier's recovery from a missing pulse and its expected time after a counter load, and the tracking-change protocol of the change control, the sequencer and the loop. Each proof runs on one unit. Its harness in ``dv/formal/<unit>_formal.sv`` instantiates the unit, constrains the inputs to what the neighbouring units drive and states every property as an immediate assertion, which is the form that the proof tools read. The same properties are written as concurrent assertions in ``dv/formal/sva``, bound to the units and checked in simulation. Where a property needs registers that follow the unit, such as the tracking change in flight, the staging words since their read or the channel samples since a cancel, they are written once as a small module (``dv/formal/tbx_<name>_follower.sv``) that the harness and the checker both instantiate.

A property that needs a choice, such as the descriptor or beat to follow, takes it from a free harness input, so the proof covers every choice. A proof is unbounded when PDR or k-induction closes it. Otherwise it is a bounded model check from reset, and the depth in cycles is given in the ``.sby`` file and in the tables below. Most k-induction proofs need helper properties, which state how the harness's own registers and the unit's registers follow each other. A helper is asserted and proved like any other property, so it only rules out unreachable states from the induction and assumes nothing.

Running the proofs
------------------

``make formal`` runs the proofs with SymbiYosys. When the calling make has a job server in the form of a named pipe (``make -jN`` with GNU make 4.4 or later), every proof beside the first takes a slot from it before it starts and gives the slot back when it ends. Without one, at most half as many proofs run at a time as the machine has cores. ``FORMAL_JOBS`` sets a fixed upper limit in both cases. Each proof has its work folder in ``build/formal/<unit>_<task>`` and its log in ``build/formal/<unit>_<task>.log``. The target prints a line as each proof starts and ends and closes with ``formal: N passed, M failed``. It fails when a proof fails, ends undecided or runs past its limit of 240 s, which you can change with ``FORMAL_LIMIT``. A failed proof leaves its trace in ``engine_0/trace.vcd`` of the work folder, and a failed induction step leaves ``trace_induct.vcd``.

``make formal-sva`` runs the concurrent assertions in the simulator. It runs the unit testbenches of ``tbx_regs``, ``tbx_demod``, ``tbx_pkt``, ``tbx_track`` and ``tbx_event`` with the checkers of the units that they contain, and twenty top-level cases at 64 tones with every checker bound. Four of the cases (``track_mode_cycle``, ``track_commit_cancel``, ``track_commit_at_landing`` and ``track_return_at_request``) run the tracking loop, so the frame builder's checker sees frames of both record formats and a change of format between frames, and the protocol checkers see tracking changes land and be cancelled by a commit or a return to OFF. A failed assertion fails the run, as in ``make test``.

Three tasks are left out of ``make formal``. You run each with ``sby -f dv/formal/<unit>.sby <task>``.

.. list-table::
   :header-rows: 1

   * - Task
     - Purpose
     - Expected result
   * - ``tbx_regs wait_tight``
     - the table wait bound one cycle short
     - fails
   * - ``tbx_pkt bound_tight``
     - the frame bound one cycle short
     - fails
   * - ``tbx_time landings``
     - one tracking landing for each completed tracking pass
     - undecided within the limit (see Not proved)

Every proof was timed by the script of ``make formal`` (``dv/formal/prove.sh``) with ``FORMAL_JOBS=4``, four proofs at a time as in CI, on an 8-core machine that other jobs kept busy. The table gives each proof's time and, in brackets, the one-minute load average read nearest before its end. The times before are those of the proofs as they stood before the helper properties and engines that this chapter describes, in a run during which the load rose from 2 to 27 and was read five times. The times after come from ``make formal FORMAL_JOBS=4`` at a load of 24 to 31, read every 5 s, where the 17 proofs took 65 s in all. A second run right after took 49 s at a load of 28 to 31. Each proof runs on one core, so on an idle machine it takes about its processor time, which was a quarter to a half of these times.

.. list-table::
   :header-rows: 1

   * - Proof
     - Before
     - After
   * - ``tbx_demod``
     - past the limit of 240 s (load 22)
     - 5 s (load 31)
   * - ``tbx_pkt stream``
     - 227 s (load 19)
     - 18 s (load 31)
   * - ``tbx_pkt order``
     - 134 s (load 9)
     - 40 s (load 28)
   * - ``tbx_pps prove``
     - 103 s (load 9)
     - 8 s (load 30)
   * - ``tbx_pkt reach``
     - 125 s (load 22)
     - 16 s (load 28)
   * - ``tbx_pkt bound``
     - 106 s (load 19)
     - 9 s (load 31)
   * - ``tbx_regs wait``
     - 82 s (load 22)
     - 28 s (load 26)
   * - ``tbx_regs pass``
     - 78 s (load 19)
     - 44 s (load 28)
   * - ``tbx_regs handshake``
     - 64 s (load 22)
     - 21 s (load 25)
   * - ``tbx_regs protocol``
     - 25 s (load 22)
     - 24 s (load 28)
   * - ``tbx_time cancel``
     - 9 s (load 22)
     - 12 s (load 29)
   * - ``tbx_track``
     - 12 s (load 22)
     - 8 s (load 29)
   * - ``tbx_regs rejected``
     - 9 s (load 22)
     - 8 s (load 29)
   * - ``tbx_pkt held``
     - 7 s (load 22)
     - 2 s (load 31)
   * - ``tbx_pps reach``
     - 7 s (load 22)
     - 6 s (load 30)
   * - ``tbx_desc_fifo``
     - 5 s (load 22)
     - 3 s (load 31)
   * - ``tbx_time prove``
     - 6 s (load 22)
     - 2 s (load 31)


In both forms a property has the same name, with the prefix ``p_`` in the harness and ``a_`` in the checker.

Results
-------

.. list-table:: Descriptor FIFO (``tbx_desc_fifo``, depth 4 as built, 2-bit payload)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``level``
     - the fill level equals pushes less pops and never exceeds the depth
     - unbounded (PDR)
   * - ``present``, ``order``
     - a descriptor stays in the FIFO until its pop and leaves unchanged, after exactly the descriptors pushed before it
     - unbounded (PDR)
   * - ``next``, ``next_first``
     - ``next`` is the descriptor behind the head and ``next_first`` is its first bit, whenever the FIFO holds two or more
     - unbounded (PDR)

.. list-table:: Register file (``tbx_regs``, 64 tones, and 16 tones for the wait bound)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``no_response_unasked``, ``error_with_ready``
     - ``pready`` only in an access phase, ``pslverr`` only with ``pready``
     - unbounded (PDR)
   * - ``register_no_wait``
     - every access outside the tone table and the per-tone region completes in its first access cycle
     - unbounded (PDR)
   * - ``region_done_completes``, ``region_waits_for_done``, ``region_held``, ``region_in_range``, ``rejected_no_region``
     - a region access completes exactly in the cycle of ``region_done``, its request to the loop stays unchanged until then, names a tone below T and no write of word 2 or 3, and a rejected access never reaches the loop
     - unbounded (PDR)
   * - ``region_wait_bound``
     - a region access waits at most 3T/2 + 32 cycles when the loop answers within that bound, so the register file adds no wait of its own
     - unbounded (PDR), 16 tones
   * - ``no_track_over_host``, ``cancel_with_tracking``
     - no tracking pass starts while a host change or the return to OFF is pending, and the register file abandons a staging pass only for a sweep stop or a tracking change
     - unbounded (PDR)
   * - ``access_phase``, ``request_captured``
     - the access phase that the register file follows in its bus flops is the access phase of the bus, and in it the captured address, direction, write data and strobes equal those on the bus
     - unbounded (PDR)
   * - ``table_wait_bound``
     - a tone-table access waits at most 2T - 1 cycles (31 at 16 tones), behind the clear pass and then a staging pass of the same bank
     - unbounded (PDR), 16 tones
   * - ``rejected_no_command``, ``rejected_no_table_write``
     - a write answered with ``pslverr`` issues no start, stop or cancel and writes no table entry
     - unbounded (PDR)
   * - ``rejected_keeps_state``, ``rejected_keeps_counters``
     - after such a write every register, the tracking page included, holds its value and every counter only counts its own event, except in a cycle with a landing, a tracking request or the start of a search's staging pass
     - unbounded (k-induction, depth 4)
   * - ``start_when_allowed``
     - a start reaches the sequencer only while it reports ``start_allowed``
     - unbounded (PDR)

The wait bound is proved on a 16-tone register file, and the other register-file proofs run at 64 tones. At 64 tones the PDR proof of the bound needs a frame for nearly every cycle of the wait and took from 136 s to more than 300 s, against a limit of 240 s. The 16-tone build keeps every access path of the table: the same address decode of bank, tone and word, both banks, the clear pass, the staging pass with its full pipeline of 40 cycles, and the sweep that starts and cancels passes. Only the table depth and the tone counter are smaller. The task also cuts the read data of the counter bank and the responses of the two unit pages and the held settings, which no table access waits for. A cut signal is free in the proof, so the cut can only add behaviour and cannot hide a failure.

The loop and the sequencer are free in these proofs, with four assumptions taken from their rules: a tracking landing comes only for a tracking change whose pass has completed and a host landing only for a host change, ``region_done`` comes only while a region request is held, no tracking pass is asked for during the clear pass (the loop asks only after it has drained a window, and the first window ends long after that pass), and the wait proof has the loop answer the region within 3T/2 + 32 cycles. A tracking request that arrived during the clear pass would start a pass as a commit there does, but without the APB transfer that a commit needs before the waiting access, so it could lengthen a table wait by two cycles.

The bound is tight. Task ``wait_tight`` runs the same proof with a limit of 2T - 2 (30 cycles) and is expected to fail. It finds the access that waits behind the clear pass and a staging pass started by a commit during that pass, at step 35, and then reports ``DONE (FAIL, rc=0)``. You run it with ``sby -f dv/formal/tbx_regs.sby wait_tight``. It is left out of ``make formal`` and of the default tasks of the file. At 64 and 1,024 tones the bound is checked in simulation by ``a_table_wait_bound``.

.. list-table:: Window sequencer (``tbx_time``, 64 tones)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``allowed_not_stopping``, ``start_not_stopping``
     - ``start_allowed`` is never set while stopping, so no start arrives while stopping
     - unbounded (k-induction, depth 4)
   * - ``state_legal``
     - the state is never the unused encoding
     - unbounded (k-induction, depth 4)
   * - ``armed_blocks_start``
     - ``start_allowed`` is never set while a PPS start is armed
     - unbounded (k-induction, depth 4)

.. list-table:: PPS qualifier (``tbx_pps``, period 24, tolerance 4, width 2)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``no_lockout``
     - while locked, a pulse of valid width that began within the tolerance of the expected time qualifies, so after a missing pulse the next good pulse is taken
     - unbounded (k-induction, depth 8)
   * - ``accept``, ``events``, ``state``
     - qualification, the runt, outside, miss and re-acquisition events, the lock and the captured time equal those of a reference that keeps the expected time as an absolute 64-bit value. At a counter load the reference sets it to T0 - 4(W + 3) + Tp, one period after the start pulse on the new scale.
     - unbounded (k-induction, depth 8)
   * - ``after_miss`` (cover)
     - a miss followed by a qualified pulse is reached, at step 11 of a cover run to 26 cycles
     - reached

The PPS proof closes with ten helper properties. The reference's input flops, measurement, pulse time, lock and miss count equal the qualifier's, the width still to measure plus the cycles measured equals the width, and the count equals the pulse time plus four samples a measured cycle. While locked, the qualifier's distance equals the reference's expected time less the count, taken to 34 bits, the gap lies between -256 samples and one period, and the window flags and the window held for the pulse equal the reference's compares. The 34-bit compare of the qualifier therefore agrees with the 64-bit compare of the reference.

.. list-table:: Frame builder (``tbx_pkt``, 16 tones, frames of 12 beats in record format 0 and 15 in format 1)
   :header-rows: 1

   * - Property
     - Meaning
     - Formats
     - Proof
   * - ``held_valid``, ``held_beat``
     - under backpressure ``tvalid`` stays set and ``tdata`` and ``tlast`` stay unchanged
     - 0 and 1
     - unbounded (k-induction, depth 4)
   * - ``frame_whole``
     - ``tlast`` is set on the last beat of every frame and on no other, and no beat leaves before the first record of its frame
     - 0 and 1
     - unbounded (k-induction, depth 8)
   * - ``beat_owed``, ``frames_owed``
     - no beat leaves without a taken frame, and at most two frames are owed
     - 0 and 1
     - unbounded (k-induction, depth 8)
   * - ``take_after_records``, ``store_room``
     - no take while the records of the last one are due, and no write to a frame store that already holds every beat of the frame
     - 0 and 1
     - unbounded (k-induction, depth 8)
   * - ``beat_kept``, ``beat_order``, ``beat_last``
     - a beat written to the frame store leaves after exactly the beats written before it, with its data and ``tlast`` unchanged
     - 0 and 1
     - unbounded (k-induction, depth 8)
   * - ``frame_bound``
     - with ``tready`` held high, the last beat of a taken frame is accepted within T + 28 cycles of its take (44 at 16 tones). One cycle less fails (task ``bound_tight``, at step 46), so the bound is tight.
     - 0 and 1
     - bounded, 78 cycles
   * - ``tracked_after_plain``, ``plain_after_tracked`` (cover)
     - a frame of each format is finished after a frame of the other, both at step 54, so the bound task reaches a change of format
     - 0 and 1
     - reached

In the column of formats, "0 and 1" means that the format bit of each frame's header is a free input, so every sequence of formats is covered. A frame's length is taken from the format bit of its first record: 3 + 9T/16 beats in format 0 and 3 + 3T/4 in format 1. The reach task has ``tready``, ``frame_ready`` and the first record held at their earliest, so that the search only chooses the formats.

The stream and order tasks close with helper properties, which the harness compiles with ``HELPERS``. A harness counter follows the frame being written from its first record to its trailer, TONES + 5 cycles later. The helpers tie to it the record sender, the packer's fill, the format of the records, the last beat index, the reservation, the beats stored and read, and they state the legal frame store pointers and output queue and the last bit of every beat between the frame store and the stream. The order task adds that the beats in flight are those stored plus those past the store, that the beat count of the frame written equals the counter's, and that the watched beat, wherever it is, holds the byte and last bit noted at its write. With the format free the stream task closes in about 5 s of processor time, where the earlier bounded check to 45 cycles with the format free had taken 680 s and was left out of ``make formal``. For the order and bound tasks the frame store is mapped to flops and every cell is split, so that the data bits that no property reads drop out of the model. Without the split the conversion of a failing bound trace into a witness stops with an error.

.. list-table:: Result hand-off (``tbx_demod`` with ``tbx_result_buf``, 16 tones)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``drain_read_apart``, ``drain_owns_bank``, ``read_owns_bank``
     - the drain writes only the filling bank and the reader reads only the taken bank, never the same one
     - unbounded (k-induction, depth 4)
   * - ``offer_after_drain``
     - ``frame_ready`` is set only for a bank whose drain has completed
     - unbounded (k-induction, depth 4)
   * - ``finish_finds_bank``
     - a window finish always finds a free bank
     - unbounded (k-induction, depth 4)
   * - ``read_kept_0``, ``read_kept_1``
     - a taken bank stays taken until the reader is done, so a drop never hits it
     - unbounded (k-induction, depth 4)
   * - ``records_taken``, ``records_whole``
     - records leave only for a taken frame, T of them with ``first`` and ``last`` in place
     - unbounded (k-induction, depth 4)

The result hand-off closes with helper properties on two harness counters, the cycles since the last finish and the cycles since the last take. The helpers tie to the first the pending bank and its fill state, the flag countdown, the drain announcement and count, the pair markers in the loop's latency and the writes into the bank, and to the second the reader, the banks being read and the record count. They also bound the span of the open window by the cycles since the finish, so a finish comes at least 2 x 64 cycles after the one before, and they state that the other bank no longer waits once the pending window has completed and is read only if it was taken by then. At 16 tones a window completes 104 cycles after its finish and a frame is read in T + 1 cycles, so the bank of the frame before is free well before the next finish.

In simulation the frame bound is checked for a frame whose take finds ``tready`` high, as long as it stays high. The FIFO and frame-store order is checked there for every entry and every beat against a reference copy.

.. list-table:: Tracking-change protocol (change control at 16 tones and 8 for the pass time, sequencer, loop at 8 tones)
   :header-rows: 1

   * - Property
     - Meaning
     - Unit and task
     - Proof
     - Time
   * - ``one_change``, ``pass_alone``, ``no_pass_over_host``
     - no tracking change is in flight beside a host change or a return to OFF, and a tracking pass starts only while no change is pending, cancelled in that cycle or in flight, and no other pass runs or waits to land
     - ``tbx_regs protocol``
     - unbounded (PDR)
     - 7 s
   * - ``request_alone``, ``in_flight_status``
     - the loop asks for a tracking pass only while no change of its own is in flight and no host change or return to OFF is pending, and ``TRACK_STATUS`` bit 1 is set only while a change is in flight
     - ``tbx_track``
     - unbounded (k-induction, depth 4)
     - 2 s
   * - ``no_track_word_after_cancel``, ``word_after_read``
     - after a commit or a return to OFF in cycle t0, no word read by a tracking pass leaves the staging pass after t0, and every staging word leaves exactly 26 cycles after its read
     - ``tbx_regs protocol``
     - unbounded (PDR)
     - 7 s
   * - ``no_landing_after_cancel``
     - after a cancel in channel sample m, no tracking landing happens at a start from m + 4 on, or at any start after a counter load, until a new tracking change is handed over after the host landing
     - ``tbx_time cancel``
     - unbounded (PDR)
     - 5 s
   * - ``lockout_in_flight``, ``lockout_count``
     - the lockout equals a reference of the change in flight. It is set by the request with c* = K + 1 of the requesting window and ends exactly when the loop takes the first window, drained or discarded, that has the count c* or the clear tag.
     - ``tbx_track``
     - unbounded (k-induction, depth 4)
     - 2 s
   * - ``pass_time``
     - a tracking pass that is not cancelled completes within T + 41 cycles of its request (49 at 8 tones)
     - ``tbx_regs pass``, 8 tones
     - unbounded (PDR)
     - 23 s
   * - ``applied_at_landing``
     - p_t of a free, fixed tone, as stored and read as zero before its first write, changes only in the cycle after the loop takes a window that lands the change, where it takes a_t, or a clearing window, where it becomes zero
     - ``tbx_track``
     - unbounded (k-induction, depth 4)
     - 2 s
   * - ``cancel_with_track``, ``track_after_cancel``, ``ready_after_cancel``, ``change_kind``
     - the change control sends a cancel only with a tracking change, hands on no tracking change from a cancel to the host landing, drops ``change_ready`` in the cycle after a cancel and never sends a change of both kinds. The sequencer proof assumes these four.
     - ``tbx_regs protocol``
     - unbounded (PDR)
     - 7 s

The times are those of the CI run of release 1.1, where the 17 proofs ran four at a time on an otherwise idle 8-core machine while the other CI targets took the remaining cores. In an earlier full run at a machine load of about 20 to 25 the pass time took 134 s, and at 16 tones it took 148 s. Every PDR task runs without the anytime schedule that SymbiYosys sets for ``abc pdr`` (each engine line toggles it off again), because that schedule shares time between the properties by the clock. On the model of the sequencer's cancel task it made the proof take from 8 s to past the 240 s limit from run to run, and one CI run of the release failed on it. Without it PDR finds an invariant of 18 clauses in under a second. The register file's pass-time proof, which took 12 s to 134 s with the schedule, took 13 s to 15 s in four runs without it, and ``wait_tight`` still fails as it must. The register file's PDR tasks first merge equivalent registers and rewrite the network (``scorr`` and ``dc2`` before ``pdr``), which took the pass-time proof from 31 s to 14 s of processor time, the wait bound from 21 s to 9 s and the handshake proof from 19 s to 5 s, measured side by side at a load of about 25, and ``wait_tight`` still fails at step 35. The times in the table above are those of release 1.1, before that change. The change control is proved inside the register file, which issues its commits and returns to OFF, with the loop and the sequencer free. The sequencer proof is the same harness as its other task, because the sequencer does not depend on the tone count. The loop proof cuts the estimator's outputs (the decided offset, the estimate, the run and the three event flags), so they are free and the proof holds for every decision. The p_t of a tone is read from the state bank itself. The k-induction of the loop needs twelve helper properties, which are proved with the others: the drain, its markers and the request countdown keep their places, the value read for the watched tone equals the stored p_t at every stage up to the write-back, and the loop is not locked out between the take of a decided window and its request.

The lockout ends within T + 4N + 119 cycles of the request while the engine runs, with no stop, no counter load and no cancel. That is 5,239 cycles at 1,024 tones and N = 1,024. The bound is composed of three steps, and only the first and the last are proved.

1. The tracking pass completes by t_r + T + 41 (``pass_time``).
2. The sequencer lands the change at the first window start s at or after the decision index m + 4 of that cycle, where m is its channel sample. Windows start every N channel samples while the engine runs, so s is at most m + N + 3. The window that starts at s has the count c*, since only one change is in flight.
3. The loop takes that window at the first cycle of channel sample s + N + 36 when it is drained, or earlier when it is discarded, and the lockout ends there (``lockout_in_flight``).

The take therefore comes by cycle 2(m + 2N + 39), which is at most t_r + T + 41 + 4N + 78. A stop, a counter load or a cancel ends the lockout by the rules that the datapath chapter gives under Tracking pass and landing. A change whose landing is due at a stop boundary lands at the next start, a restart or PPS start lands it at the first presented start, and a cancel ends it at the clearing window of the commit or the return to OFF, which lands by the same steps, so within T + 4N + 119 cycles of the cancel.

Environment
-----------

Every harness holds reset in the first cycle and releases it for good. The other assumptions follow.

.. list-table::
   :header-rows: 1

   * - Unit
     - Assumed
   * - ``tbx_desc_fifo``
     - no push to a full FIFO without a pop, no pop from an empty one
   * - ``tbx_regs``
     - an APB4 master (setup phase, then an access phase held with its request until ``pready``), a legal sequencer state, all other inputs free
   * - ``tbx_time``
     - a start or an arm only while ``start_allowed``, never a start with a stop or an arm with a disarm, a delay of at least ``DELAY_MIN``, legal window lengths and load times, the capture setting held at zero (the sequencer only copies it into the descriptors and the status, and left free its three flops made the cancel proof miss its limit, where it takes 4 s without them), the pulse input and the tracking requests free
   * - ``tbx_pps``
     - the settings fixed from reset as constants, PPS enabled no earlier than three cycles after reset, a miss limit of 0 to 3, counter loads in any cycle to any multiple of 16 below 4,096, the pulse input free
   * - ``tbx_pkt``
     - records 1 to 18 cycles after each take (the demodulators' 8 and the monitor's 10), T of them without a gap and with the header held, the format bit free, the record offset free, ``frame_ready`` and ``tready`` free
   * - ``tbx_demod``
     - window markers as the sequencer issues them (an abort only with a start, an end only in an open window, a descriptor for every start), windows of at least 64 channel samples, the drained pairs returned ``LAT_TRACK`` (11) cycles later, as the loop returns them, a take only of a waiting frame and only between frames

The demodulator windows are far shorter than ``N_MIN``, so every legal length is covered. The data inputs of the demodulator are tied to zero because no property reads them. The descriptor FIFO carries a 2-bit tag and the first bit in place of a full descriptor, which it never looks into. The frame-store order check compares the low byte of each beat, because every bit takes the same path and the CRC in the top bits only slows the solver.

The protocol proofs add the following assumptions. Each one is a rule of a neighbouring unit, and the last column gives where it is checked.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumed
     - Checked by
   * - ``tbx_regs protocol``, ``tbx_regs pass``
     - a tracking pass is asked for only while ``track_on`` is set. The loop asks only for a drained window with the loop on, which it measured at c_d in RUN with no return to OFF pending, and a return written after c_d is still pending at t_r because its pass takes T + 41 cycles, longer than the T/2 + 24 from c_d to t_r.
     - ``a_request_loop_on`` in simulation
   * - ``tbx_regs protocol``, ``tbx_regs pass``
     - ``track_on`` falls only in the cycle after a host landing with the return to OFF pending, because only the return's landing turns the loop off
     - ``a_loop_off_at_return`` in simulation, and the assertion of the same name inside ``tbx_time``
   * - ``tbx_time cancel``
     - a cancel only with a tracking change, no tracking change from a cancel to the host landing, ``change_ready`` low in the cycle after a cancel, never a change that is both a tracking change and the return to OFF
     - ``tbx_regs protocol`` (``cancel_with_track``, ``track_after_cancel``, ``ready_after_cancel``, ``change_kind``) and the same checkers in simulation
   * - ``tbx_track``
     - drains as the dump registers hand them over: announced 4 cycles ahead, T/2 pairs without a gap, the tags held. The next drain is announced no earlier than T + 29 cycles after the last pair (37 at 8 tones), past t_r and the reads of a tracking pass, which is far less than the N channel samples between finishes.
     - the loop's own drain assertions, and ``a_drains_apart`` in simulation
   * - ``tbx_track``
     - a discard only outside a drain and its busy span, reads of a tracking pass only in the T cycles after a request, tone numbers below T
     - the loop's assertions ``a_discard_outside_drain`` and ``a_pass_after_request``
   * - ``tbx_track``
     - the mode, the settings, ``hold``, ``cancel``, the region accesses, the accumulator data and the window tags free, the watched tone fixed
     - none needed

A tracking pass that the loop asks for must start unless a commit or a return to OFF cancels it in that cycle, or the loop would wait for a landing that never comes. The register-file proof leaves the loop free, and the unit testbench of ``tbx_regs`` asks for passes while a host change is pending on purpose, so this rule (``a_request_taken``) is checked only in the top-level cases of ``make formal-sva``.

Tracking additions
------------------

The proofs were brought up to the tracking loop as follows.

- The frame builder's harness drives the record offset and the header's format bit and takes each frame's length from its format. Every task leaves the format free.
- The descriptor FIFO proof covers the new ``next`` output, which the demodulators read for the land tag of the window behind the head.
- The register file's proofs cover the region hand-off, the tracking passes and their cancel, and the tracking page under a rejected write, as its table gives.
- The result hand-off harness returns the drained pairs to the demodulator through a pass-through of ``LAT_TRACK`` (11) cycles, the latency of the loop as built.
- The sequencer harness leaves the new requests (``change_track``, ``change_off``, ``change_cancel`` and ``track_on_next``) free, and its four properties hold with them.
- The tracking-change protocol has the proofs of the table above, in the change control, the sequencer and the loop.

The following parts of the loop have no proof.

- The sequencer's landing of a completed tracking pass at the first window start at or after its decision index, and the count K that the landing gives. The rules are concurrent assertions inside ``tbx_time`` (for example ``a_count_at_track_landing`` and ``a_track_land_keeps_epoch``), which run in simulation only.
- That each completed tracking pass lands at most once (``one_landing_per_change``). Task ``tbx_time landings`` did not converge within the limit with PDR, and the property is checked only in simulation by ``a_one_landing_per_change``.
- The loop's measurement and decisions in ``tbx_track_tone``. The loop proof cuts them, and they are checked by the unit testbench and the top-level cases against the model.
- The contents of a format 1 record (the offset, the zero byte and the retune bit), which are data like the rest of the frame.
- The tracking tags of a descriptor. The FIFO proof carries a 2-bit tag in place of the descriptor, which covers the tags only because the FIFO never looks into them.

Photon-pulse capture
--------------------

Two proofs cover photon-pulse capture: the event store (``tbx_event``) and the choice and order of the two frame kinds in the frame builder (``tbx_pkt`` with its event inputs driven). Their harnesses are ``dv/formal/tbx_event_formal.sv`` and ``dv/formal/tbx_pkt_kinds_formal.sv``. The frame builder's own harness keeps its event inputs tied off and covers window frames only. The checkers ``tbx_event_sva`` and ``tbx_pkt_kinds_sva`` state the same properties for simulation. ``make formal-sva`` runs them in the unit testbenches of ``tbx_event`` and ``tbx_pkt`` and in four capture cases (``capture_stall_drops``, ``capture_output_switch``, ``capture_emax_lost`` and ``capture_reset_mid``). In simulation the event checker keeps every kept event of each window and walks them as the frame leaves, so it also covers the veto, which the proof leaves off. In simulation the frame builder's checker ``tbx_pkt_sva`` allows three frames owed (``a_frames_owed``) rather than the two of the window-frame proof, because a short event frame can leave the frame store while the last beats of the frame before it still wait for ``tready``.

Event store
~~~~~~~~~~~

The harness runs the event store at 8 tones with E_max = 4, so a window can hold more events than fit. It follows one window and one kept event of that window, both picked by free inputs. The watched window carries a mark in bit 0 of its header's epoch and in bit 0 of the area of each of its events, and every other window carries the bits clear, so a head or an event on the stream shows the window that it came from. Each event carries the tone of its record, 2k or 2k + 1 in pair k, as the capture unit hands it. The harness keeps its own model of the banks: the frames held, filling or waiting, the frame being read, and the watched frame's place among the frames older than it. A drain that yields an event frame while the three banks hold frames that wait or are read, after any take in that cycle, drops the oldest frame not taken, as "Event store and drops" in the datapath chapter gives.

.. list-table:: Event store (``tbx_event``, 8 tones, E_max 4)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``offer_ready``
     - ``event_ready`` is set exactly when a frame whose drain has passed t_r waits and no frame is being read
     - unbounded (k-induction, depth 4)
   * - ``drop_counted``
     - ``status.drop`` is set one cycle after a drain start exactly when the bank rule drops a frame
     - unbounded (k-induction, depth 4)
   * - ``write_filling``, ``read_reading``
     - the fill writes only the bank that fills, and the reader reads only the bank being read
     - unbounded (k-induction, depth 4)
   * - ``items_in_frame``, ``head_own``
     - items leave only while a frame is read, and the head of every frame is that of the window the model takes, the oldest frame held, so a dropped frame never leaves
     - unbounded (k-induction, depth 4)
   * - ``item_own``
     - every event of a frame belongs to that frame's own window
     - unbounded (k-induction, depth 4)
   * - ``event_once``, ``event_sent``, ``item_count``
     - the picked event leaves at most once, it has left when its frame's last item leaves, and the frame carries as many events as its window kept
     - unbounded (k-induction, depth 4)
   * - ``head_counts``, ``lost_counted``
     - the head of the watched frame counts its kept and lost events, and ``status.lost`` counts every event beyond the first E_max of its window, two cycles after its pair
     - unbounded (k-induction, depth 4)

Because the picked window and the picked event are free, every kept event of every window that yields a frame leaves exactly once, in its own window's frame, unless the frame is dropped, and nothing else leaves. The proof needs 34 helper properties, which the harness compiles with ``HELPERS``. They tie the model's frames to the bank states and their order, the drain count to the pair, write and close stages, the counts of the fill to the harness's count of events, and the picked event to its place in the pair register, the write register or its bank. In every bank the words below its count carry the bank's mark, tones below T and rising tones, and the reader's walk, fetch, word, hold and output stages hold the words of their own index. In two runs of the script of ``make formal`` with two proofs at a time (``FORMAL_JOBS=2``) it took 43 s at a load of about 28 and 21 s at a load of about 12, and alone it took 17 s to 28 s at a load of 26 to 29.

The harness cuts the coincidence marks and leaves the veto off, so no event is vetoed and the coincident bit is not compared. Only the tone and the mark of an event are compared, because every bit of a stored word takes the same path. Drains start as early as the unit allows, in the cycle after t_r of the drain before, far sooner than the 2N cycles between real drains, so every overlap of a fill with a read is reached. The harness times the event pairs from the unit's own drain count, so the proof does not check that count. Its timing is checked in simulation by the unit's assertion ``a_closed_by_t_r`` and by the unit testbench.

Frame order of the two kinds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness runs the frame builder at 16 tones with E_max = 4 and record format 0. It produces windows in sequence. Each window's frame either waits in place of the window frame that waited before, as a drop in the demodulators replaces it, or is dropped at once. Its output select is free, and a window in BOTH or EVENTS may hand one event frame to a model of the event store before the next window is produced. That model holds three frames, offers the oldest and drops the oldest not taken when all three banks are busy, which is the behaviour that the event store proof shows. After a take, the head comes one or more cycles later and the events, 0 to E_max of them, follow one a cycle at most after a gap. The records of a window frame start 1 to 18 cycles after its take, paced by the same module as in the frame builder's own harness (``dv/formal/tbx_record_pacer.sv``). Sequence numbers are a 4-bit window count in the top bits of the 32-bit number, so the unit's 32-bit differences wrap as the count does, and a new window is produced only while the frame last taken and every frame that waits are fewer than six windows behind it. ``tready`` is free.

.. list-table:: Frame builder with both kinds (``tbx_pkt``, 16 tones, E_max 4, record format 0)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``window_choice``, ``event_choice``
     - a window frame is taken ahead of an offered event frame only when the event frame's window is the same or later, and an event frame ahead of a waiting window frame only when the window frame's window is later. A suppressed window frame does not count as waiting.
     - unbounded (k-induction, depth 3)
   * - ``take_order``
     - every frame taken into the frame store goes after the one taken before it: its window is later, or it is the event frame of the window whose window frame was taken before it
     - bounded, 20 cycles
   * - ``beat_owed``, ``owed_room``, ``frame_whole``
     - a beat leaves only for a taken frame, at most three frames are owed, and ``tlast`` is set on the last beat of every frame and on no other, 3 + 9T/16 beats for a window frame and 3 + E for an event frame
     - bounded, 18 cycles
   * - ``head_seq``, ``head_kind``
     - the first beat of each frame carries the sequence number of the oldest frame taken and not finished, and its second beat shows its kind, so frames leave in the order taken and the records of a suppressed window frame never reach the stream
     - bounded, 18 cycles
   * - ``window_then_own_event``, ``event_then_later_window``, ``suppressed_during_event``, ``take_after_moved_offer``, ``three_owed`` (cover)
     - an event frame taken after its own window's frame (step 27), a window frame after an earlier event frame (step 12), a suppressed frame taken while an event frame is read (step 4), a take after the offered event frame was replaced by a drop (step 11), and three frames owed at once (step 22)
     - reached within 30 cycles

The choice proof needs two helper properties, which keep the waiting frames fewer than six windows behind the newest. The two bounded tasks hold the first choice between two waiting frames, at step 4 or 5, an event frame from its take to its trailer, a suppressed frame taken while an event frame is read, and, in the order task, the choice after an event frame (step 12) and a take after a drop replaced the offered event frame (step 11). They do not hold a whole window frame followed by its own event frame, which needs 27 cycles, or three frames owed at once. Runs of the order and stream tasks to 28 cycles had reached 19 and 18 cycles after about 2 minutes at a load of 26 and were stopped, and the stream task to 20 cycles took 173 s at a load of 29. In a run of the script of ``make formal`` with two proofs at a time, at a load of 14 falling to 9, the order task took 25 s, the stream task 13 s, the reach task 36 s and the choice proof 1 s, and all 22 proofs of ``make formal`` passed in 103 s.

Deliberate test bugs of capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following faults are deliberate test bugs. Each was applied to its own copy of the tree, never to the product RTL, and the proof and the checker were run in that copy with the same commands. An induction step that fails shows no real failure, so for those faults a bounded check of the same harness without the helper properties was run as well (``abc bmc3``), and a property of the tables above fails it unless the row says otherwise. On these harnesses the conversion of a failing ``abc bmc3`` trace into a witness stops with an error, so the failing property is read from the engine's output number and the model's witness map.

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Simulation
   * - ``tbx_event``: the bank being read is released when the head leaves, not the last item (``out_last_q`` made ``out_head_q`` in the next bank states)
     - ``tbx_event``: the induction step fails at ``read_bank``, and the bounded check to 40 cycles fails ``read_reading`` at step 32
     - unit ``event``: ``a_offer_ready`` fails
   * - ``tbx_event``: a drain that finds no free bank may drop the frame taken in that cycle (``!(take && oldest_wait[b])`` dropped from ``victim_mask``)
     - ``tbx_event``: the induction step fails at ``held_banks``, ``offer_ready``, ``read_bank`` and ``watched_bank``. The fault needs three frames held and a fourth drain, and a bounded check to 100 cycles of an earlier form of the harness, with only the bank properties and their helpers, failed ``held_banks`` at step 89.
     - unit ``event``: ``a_offer_ready``, ``a_drop_counted`` and ``a_head_own`` fail
   * - ``tbx_event``: the high event of a pair is written to the low event's slot (``high_index`` made ``total_q``)
     - ``tbx_event``: the induction step fails at ``bank_words`` and ``write_order``, and the bounded check to 40 cycles fails ``event_once`` at step 36
     - unit ``event``: ``a_item_own``, ``a_event_once``, ``a_event_sent`` and ``a_item_count`` fail
   * - ``tbx_pkt``: a window frame and an event frame of the same window go event first (``order_window_first_q`` cleared on an equal sequence number)
     - ``tbx_pkt_kinds choice``: the induction step fails at ``event_choice``, and a bounded check to 12 cycles fails it at step 5. ``tbx_pkt_kinds order`` to its 20 cycles passes, because the window frame that goes second is taken only at step 20, and a check to 30 cycles fails ``take_order`` there.
     - unit ``pkt``: the testbench stops on its own order check at the event frame's take
   * - ``tbx_pkt``: the records of a suppressed window frame are written (``rec_keep`` made ``rec.valid``)
     - ``tbx_pkt_kinds stream`` fails ``beat_owed`` at step 9. The engine's trace is not turned into a witness, so SymbiYosys ends with an error, which ``make formal`` counts as a failure.
     - unit ``pkt``: the testbench stops on its own check of a beat with no frame taken

Not proved in capture
~~~~~~~~~~~~~~~~~~~~~

- A reset after the first cycle. Both capture harnesses hold the reset released from cycle 1 on, so a reset in mid-drain or mid-read is checked only in simulation (the unit testbench of ``tbx_event`` and ``capture_reset_mid``).
- The veto and the coincidence marks. The event store proof cuts the marks and leaves the veto off. A vetoed event is checked in simulation, where ``a_event_sent`` requires every kept event to be sent or counted as vetoed.
- The event store's drain count and the timing of t_r, which the harness takes from the unit.
- The order of the frames taken past 20 cycles after reset and the whole frames on the stream past 18 cycles, for either kind. Beyond that, the order rests on the unbounded choice rule and on the rule that a frame of either kind is taken only into an empty frame store, which the unit's assertions ``a_take_finds_nothing_reserved`` and ``a_event_take_when_empty`` check in simulation. Frames of record format 1 beside event frames are checked in simulation only.
- The capture unit ``tbx_pulse`` and the per-tone capture region have no proof.

Deliberate test faults
----------------------

Each protocol property was shown to fail on a copy of the RTL with one planted fault. The product RTL was never changed. The copy holds the whole tree with the one line edited, and the proof and the checker were run there with the same commands. A k-induction proof that only fails its induction step does not show a real failure, so for those faults a bounded check of the same harness (``mode bmc``, depth 70) was run as well.

The proofs that now close by k-induction (``tbx_pps prove``, ``tbx_demod``, ``tbx_pkt stream`` and ``tbx_pkt order``) were shown to fail the same way, each on its own faults in the last rows below. Their bounded checks ran at least to the depth of the earlier bounded proof, and for the frame builder and the result hand-off without the helper properties, so that a property of the tables above fails rather than a helper. The three faults of ``tbx_regs protocol`` and ``tbx_regs pass`` were run again after those tasks changed engine and failed at the same steps. The frame bound's own check is ``bound_tight``, which still fails at step 46. The new faults were not run in simulation.

.. list-table::
   :header-rows: 1

   * - Fault
     - Proof
     - Simulation
   * - ``tbx_change``: the tracking pass starts while a host change is pending (``!pending`` dropped from ``track_start``)
     - ``tbx_regs protocol`` fails ``no_pass_over_host`` and ``pass_alone`` at step 17
     - unit ``regs``: ``a_no_pass_over_host``, ``a_pass_alone`` and ``a_one_change`` fail
   * - ``tbx_track``: the loop asks for a pass while a change is pending (``!ctl.hold`` dropped from ``request``)
     - ``tbx_track``: the induction step fails at ``request_alone``, and the bounded check fails it at step 34
     - unit ``track``: ``a_request_alone`` fails
   * - ``tbx_stage``: a start no longer flushes the divider (``req.cancel || req.start`` made ``req.cancel && !req.start``)
     - ``tbx_regs protocol`` fails ``no_track_word_after_cancel`` at step 44
     - case ``track_commit_cancel``: ``a_no_track_word_after_cancel`` fails
   * - ``tbx_time``: a cancel no longer cuts the planned landing (``plan_cut`` tied to 0)
     - ``tbx_time cancel`` with PDR stays undecided for 300 s. A bounded check of the same harness to 140 cycles fails ``no_landing_after_cancel`` at step 129, at the first start after reset.
     - case ``track_commit_cancel``: ``a_no_landing_after_cancel`` fails
   * - ``tbx_track``: a clearing window no longer ends the lockout (``!taken_clear`` dropped from ``lockout_kept``)
     - ``tbx_track``: the induction step fails at ``lockout_in_flight``, and the bounded check fails it at step 36
     - unit ``track``: ``a_lockout_in_flight`` fails
   * - ``tbx_stage``: the pass is one cycle longer (``PASS_CYCLES`` one more than T + ``STAGE_PIPE``)
     - ``tbx_regs pass`` fails ``pass_time`` at step 58
     - case ``track_mode_cycle``: ``a_pass_time`` fails. The register testbench stops earlier on its own check of the pass length.
   * - ``tbx_track``: the write-back puts a_t into slot 1 whatever the select bit (``slot[1]`` tied to ``decided_16``)
     - ``tbx_track``: the induction step fails at ``applied_at_landing``. A landing followed by a write-back of the tone needs about 130 cycles, and the bounded check to 70 cycles passes.
     - unit ``track``: ``a_applied_at_landing`` fails
   * - ``tbx_pps``: a miss is counted while a pulse holds the window (``!claim`` dropped from ``miss``)
     - ``tbx_pps prove``: the induction step fails at ``events``, and the bounded check to 26 cycles fails it at step 10
     - not run
   * - ``tbx_demod``: a window completes on its last drained pair, before its pairs are back from the loop (``complete`` on ``LAST_PAIR`` in place of ``READY_AT``)
     - ``tbx_demod``: the induction step fails at ``pend_follows`` and ``fill_follows``, and the bounded check to 300 cycles fails ``offer_after_drain`` at step 211
     - not run
   * - ``tbx_pkt``: the last beat index of a format 1 frame is one short (``TRACKED_FINAL - 1``)
     - ``tbx_pkt stream`` fails ``final_follows`` in its base case, and the bounded check to 45 cycles fails ``frame_whole`` at step 25
     - not run
   * - ``tbx_pkt``: a format 1 record is packed with the format 0 fill threshold (``TRACKED_EMIT_FILL`` made ``PLAIN_EMIT_FILL``)
     - ``tbx_pkt stream``: the induction step fails at ``reserved_follows``, and a bounded check with the helpers fails it at step 10. The frame then never completes, which no stream property can show, and ``tbx_pkt bound`` fails ``frame_bound`` at step 47.
     - not run
   * - ``tbx_pkt_fifo``: the stream register loads the read data in place of the queue head (``out_data_q <= read_data``)
     - ``tbx_pkt order``: the induction step fails at ``beat_order`` and ``watched_held``, and the bounded check to 50 cycles fails ``beat_order`` at step 9
     - not run
   * - ``tbx_pkt_fifo``: every write to a bank rewrites its top row (``wr_top`` dropped from the top-row write)
     - ``tbx_pkt order``: the induction step fails at ``watched_held``. The fault needs a second frame, and the bounded check to 50 cycles had reached 26 cycles without a failure when it was stopped after 9 minutes, so no trace of it was seen.
     - not run


Not proved
----------

- The result hand-off proof takes the loop as a pass-through of ``LAT_TRACK`` cycles. That the loop returns every pair unchanged apart from its offset, retune bit and pulse bit is checked only in simulation, by the loop's own assertion.

- The frame builder's completion bound is proved only to 78 cycles, which cover the first frame or two after reset.
- The PPS proof runs at a width of 2 only. You can run it at another width by adding ``-G WIDTH=<w>`` to the ``read_slang`` line of ``dv/formal/tbx_pps.sby``, and widths 0, 1 and 3 pass as well.
- The load three cycles after the start pulse's decision, which places a pulse one period after the start pulse on the expected time, is checked only in simulation, by the assertions ``a_load_after_take`` of ``tbx_time`` and ``a_load_after_pulse`` of ``tbx_pps``. The second is checked only while PPS stays enabled, because ``PPS_PERIOD`` can change between the decision and the load only while PPS is disabled, and a disabled qualifier makes no use of the expected time.
- The lockout bound of T + 4N + 119 cycles is composed from two proofs and the sequencer's and demodulators' timing rules, and is not proved as one property. The loop proof and the pass time run at 8 tones and the rest of the change control's proof at 16. The loop's logic depends on the tone count only through the pair counter and the bank addresses.
- The proof that no tracking landing follows a cancel takes the change control's hand-over as assumptions. These are proved in ``tbx_regs protocol``, but the two proofs are not run as one.
- The rule that every request of the loop starts a pass or meets a cancel in that cycle (``a_request_taken``) is checked only in the top-level cases.
- The limit of three descriptors in flight between the sequencer and the demodulators is not proved. It depends on the reference delay in ``tbx_tone``, which is outside these harnesses, and is checked in simulation by the overflow assertion of ``tbx_desc_fifo``.
- The table wait bound is proved at 16 tones only. At 64 and 1,024 tones it rests on the simulation checker.
- The 1,024-tone build, data values (accumulator sums, CRC, frame contents) and reset in mid-operation are not covered by the proofs. The concurrent checkers see the 1,024-tone build in the unit testbenches of ``tbx_regs`` and ``tbx_pkt``, and a reset in mid-traffic in the case ``reset_mid_traffic``.

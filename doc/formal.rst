Formal verification
===================

Six units are checked with formal proofs at small sizes, for the properties that simulation reaches least reliably: order through the descriptor FIFO and the frame store, ownership of the two result banks, the APB handshake, the effect of a rejected write, the gate on window starts, and the PPS qualifier's recovery from a missing pulse and its expected time after a counter load. Each proof runs on one unit. Its harness in ``dv/formal/<unit>_formal.sv`` instantiates the unit, constrains the inputs to what the neighbouring units drive and states every property as an immediate assertion, which is the form that the proof tools read. The same properties are written as concurrent assertions in ``dv/formal/sva``, bound to the units and checked in simulation.

A property that needs a choice, such as the descriptor or beat to follow, takes it from a free harness input, so the proof covers every choice. A proof is unbounded when PDR or k-induction closes it. Otherwise it is a bounded model check from reset, and the depth in cycles is given in the ``.sby`` file and in the tables below.

Running the proofs
------------------

``make formal`` runs the proofs with SymbiYosys, half as many at a time as the machine has cores (``FORMAL_JOBS``). Each proof has its work folder in ``build/formal/<unit>_<task>`` and its log in ``build/formal/<unit>_<task>.log``. The target prints a line as each proof starts and ends and closes with ``formal: N passed, M failed``. It fails when a proof fails, ends undecided or runs past its limit of 240 s, which you can change with ``FORMAL_LIMIT``. A failed proof leaves its trace in ``engine_0/trace.vcd`` of the work folder, and a failed induction step leaves ``trace_induct.vcd``.

``make formal-sva`` runs the concurrent assertions in the simulator. It runs the unit testbenches of ``tbx_regs``, ``tbx_demod`` and ``tbx_pkt`` with the checkers of the units that they contain, and thirteen top-level cases at 64 tones with every checker bound. Two of the cases (``track_mode_cycle`` and ``track_commit_cancel``) run the tracking loop, so the frame builder's checker sees frames of both record formats and a change of format between frames. A failed assertion fails the run, as in ``make test``.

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
   * - ``tbx_pkt stream_any``
     - the stream properties with the record format free
     - passes, but takes longer than the limit (see Not proved)

The proofs closest to the limit are listed below, each run alone on the 8-core machine while other jobs kept a load of 3 to 5. Every other proof takes under 20 s. Under a heavier load the times grow. The stream task took 197 s at a load of 15.

.. list-table::
   :header-rows: 1

   * - Proof
     - Time
   * - ``tbx_demod``
     - 193 s
   * - ``tbx_pkt stream``
     - 174 s
   * - ``tbx_pkt order``
     - 137 s
   * - ``tbx_pps prove``
     - 77 s
   * - ``tbx_pkt bound``
     - 46 s
   * - ``tbx_pkt reach``
     - 42 s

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
     - after such a write every register, the tracking page included, holds its value and every counter only counts its own event, except in a cycle with a landing or a tracking request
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
     - bounded (BMC, depth 26)
   * - ``accept``, ``events``, ``state``
     - qualification, the runt, outside, miss and re-acquisition events, the lock and the captured time equal those of a reference that keeps the expected time as an absolute 64-bit value. At a counter load the reference sets it to T0 - 4(W + 3) + Tp, one period after the start pulse on the new scale.
     - bounded (BMC, depth 26)
   * - ``after_miss`` (cover)
     - a miss followed by a qualified pulse is reached, at step 11, so the depth holds the whole case
     - reached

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
     - 0
     - bounded, 45 cycles
   * - ``beat_owed``, ``frames_owed``
     - no beat leaves without a taken frame, and at most two frames are owed
     - 0
     - bounded, 45 cycles
   * - ``take_after_records``, ``store_room``
     - no take while the records of the last one are due, and no write to a frame store that already holds every beat of the frame
     - 0
     - bounded, 45 cycles
   * - ``beat_kept``, ``beat_order``, ``beat_last``
     - a beat written to the frame store leaves after exactly the beats written before it, with its data and ``tlast`` unchanged
     - 0 and 1
     - bounded, 26 cycles
   * - ``frame_bound``
     - with ``tready`` held high, the last beat of a taken frame is accepted within T + 28 cycles of its take (44 at 16 tones). One cycle less fails (task ``bound_tight``, at step 46), so the bound is tight.
     - 0 and 1
     - bounded, 78 cycles
   * - ``tracked_after_plain``, ``plain_after_tracked`` (cover)
     - a frame of each format is finished after a frame of the other, both at step 54, so the bound task reaches a change of format
     - 0 and 1
     - reached

In the column of formats, "0 and 1" means that the format bit of each frame's header is a free input, so every sequence of formats is covered, and "0" means that the harness ties it to 0 (``FORMAT_PLAIN``). A frame's length is taken from the format bit of its first record: 3 + 9T/16 beats in format 0 and 3 + 3T/4 in format 1. The reach task has ``tready``, ``frame_ready`` and the first record held at their earliest, so that the search only chooses the formats.

.. list-table:: Result hand-off (``tbx_demod`` with ``tbx_result_buf``, 16 tones)
   :header-rows: 1

   * - Property
     - Meaning
     - Proof
   * - ``drain_read_apart``, ``drain_owns_bank``, ``read_owns_bank``
     - the drain writes only the filling bank and the reader reads only the taken bank, never the same one
     - bounded, 300 cycles
   * - ``offer_after_drain``
     - ``frame_ready`` is set only for a bank whose drain has completed
     - bounded, 300 cycles
   * - ``finish_finds_bank``
     - a window finish always finds a free bank
     - bounded, 300 cycles
   * - ``read_kept_0``, ``read_kept_1``
     - a taken bank stays taken until the reader is done, so a drop never hits it
     - bounded, 300 cycles
   * - ``records_taken``, ``records_whole``
     - records leave only for a taken frame, T of them with ``first`` and ``last`` in place
     - bounded, 300 cycles

In simulation the frame bound is checked for a frame whose take finds ``tready`` high, as long as it stays high. The FIFO and frame-store order is checked there for every entry and every beat against a reference copy.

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
     - a start or an arm only while ``start_allowed``, never a start with a stop or an arm with a disarm, a delay of at least ``DELAY_MIN``, legal window lengths and load times, the pulse input and the tracking requests free
   * - ``tbx_pps``
     - the settings fixed from reset as constants, PPS enabled no earlier than three cycles after reset, a miss limit of 0 to 3, counter loads in any cycle to any multiple of 16 below 4,096, the pulse input free
   * - ``tbx_pkt``
     - records 1 to 18 cycles after each take (the demodulators' 8 and the monitor's 10), T of them without a gap and with the header held, the format bit free or tied to 0 as the frame builder's table gives, the record offset free, ``frame_ready`` and ``tready`` free
   * - ``tbx_demod``
     - window markers as the sequencer issues them (an abort only with a start, an end only in an open window, a descriptor for every start), windows of at least 64 channel samples, the drained pairs returned ``LAT_TRACK`` (4) cycles later, as the loop returns them, a take only of a waiting frame and only between frames

The demodulator windows are far shorter than ``N_MIN``, so every legal length is covered. The data inputs of the demodulator are tied to zero because no property reads them. The descriptor FIFO carries a 2-bit tag and the first bit in place of a full descriptor, which it never looks into. The frame-store order check compares the low byte of each beat, because every bit takes the same path and the CRC in the top bits only slows the solver.

Tracking additions
------------------

The proofs were brought up to the tracking loop as follows.

- The frame builder's harness drives the record offset and the header's format bit and takes each frame's length from its format. The stream task ties the format to 0, and the other tasks leave it free.
- The descriptor FIFO proof covers the new ``next`` output, which the demodulators read for the land tag of the window behind the head.
- The register file's proofs cover the region hand-off, the tracking passes and their cancel, and the tracking page under a rejected write, as its table gives.
- The result hand-off harness returns the drained pairs to the demodulator through a pass-through of ``LAT_TRACK`` (4) cycles, the latency of the loop as built.
- The sequencer harness leaves the new requests (``change_track``, ``change_off``, ``change_cancel`` and ``track_on_next``) free, and its four properties hold with them.

The following parts of the loop have no proof.

- The tracking-change protocol: the request, the tracking pass, the landing at a window start with the count K, the cancel by a commit or the return to OFF, and the lockout. The sequencer's rules for it are concurrent assertions inside ``tbx_time`` (for example ``a_count_at_track_landing``, ``a_no_track_landing_after_cancel`` and ``a_loop_off_at_return``), which run in simulation only.
- ``tbx_track`` and ``tbx_track_tone``: measurement, decisions, clearing and the per-tone memory. They are checked by their unit testbench and the top-level cases against the model.
- The loop state, the count K and the tracking landing in ``tbx_time``. The sequencer harness does not look at them.
- The contents of a format 1 record (the offset, the zero byte and the retune bit), which are data like the rest of the frame.
- The tracking tags of a descriptor. The FIFO proof carries a 2-bit tag in place of the descriptor, which covers the tags only because the FIFO never looks into them.

Not proved
----------

- The stream properties of the frame builder (``frame_whole``, ``beat_owed``, ``frames_owed``, ``take_after_records`` and ``store_room``) are not proved for frames of record format 1. With the format free, the check to 45 cycles (task ``stream_any``) took 680 s, nearly three times the limit, although it passed. With the format tied to 0 it takes about 190 s. Frames of format 1 on the stream are checked in simulation by the checker ``tbx_pkt_sva`` in the unit testbench of ``tbx_pkt`` and in the two tracking cases of ``make formal-sva``.
- The result hand-off proof takes the loop as a pass-through of ``LAT_TRACK`` cycles. That the loop returns every pair unchanged apart from its offset and retune bit is checked only in simulation, by the loop's own assertion.

- The frame builder's framing, order and completion bound are proved only to the depths given, which cover the first frame or two after reset. The PDR and k-induction attempts did not converge within the time limit.
- The result hand-off is proved only to 300 cycles, which hold the first window from its start to the end of its read and the finish of the second. A PDR run of the same harness proved every depth in 483 s, beyond the time limit.
- The PPS proof runs at a width of 2 only. You can run it at another width by adding ``-G WIDTH=<w>`` to the ``read_slang`` line of ``dv/formal/tbx_pps.sby``, and widths 0, 1 and 3 pass to the same depth.
- The load three cycles after the start pulse's decision, which places a pulse one period after the start pulse on the expected time, is checked only in simulation, by the assertions ``a_load_after_take`` of ``tbx_time`` and ``a_load_after_pulse`` of ``tbx_pps``.
- The limit of three descriptors in flight between the sequencer and the demodulators is not proved. It depends on the reference delay in ``tbx_tone``, which is outside these harnesses, and is checked in simulation by the overflow assertion of ``tbx_desc_fifo``.
- The table wait bound is proved at 16 tones only. At 64 and 1,024 tones it rests on the simulation checker.
- The 1,024-tone build, data values (accumulator sums, CRC, frame contents) and reset in mid-operation are not covered by the proofs. The concurrent checkers see the 1,024-tone build in the unit testbenches of ``tbx_regs`` and ``tbx_pkt``, and a reset in mid-traffic in the case ``reset_mid_traffic``.

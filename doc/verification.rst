Verification
============

The top-level testbench runs ``tbx_top`` against the bit-accurate reference model in ``dv/model``. For each case the model's case generator writes the bus transfers, converter noise, ``tready`` pattern and every frame it expects. The testbench replays the stimulus cycle by cycle, closes the converter loop around the block, and compares every frame bit for bit. It reads only the ports and the register map, as described in the datapath and interface chapters.

Running the tests
-----------------

``make test`` generates and runs every case in ``dv/tests/cases`` except the noise-floor cases, at 64 tones. ``make case-<name>`` runs one of them, and ``make noise-floor`` runs the 1,024-tone noise-floor case. A run prints its progress every 10,000 cycles and ends with ``PASS tb_top <case>``, or stops with a fatal error that names the fault.

The testbench files are listed in ``dv/tb/files.f``, with paths from the repository root, so the file list goes after the RTL list. The top module is ``tb_top``. It builds the 64-tone configuration unless the macro ``TBX_TONES`` is set to 1,024, which the noise-floor run needs.

.. list-table:: Run options
   :header-rows: 1

   * - Option
     - Effect
   * - ``+case=DIR``
     - directory written by ``dv/model/gen_case.py`` (required)
   * - ``+tones=N``
     - stops at once unless N equals the build's tone count
   * - ``+cycles=N``
     - run length, by default the length of ``ready.txt``
   * - ``+latency_limit=N``
     - fails the run when a frame's last beat is more than N cycles after the demodulators' window end
   * - ``+reset_cycle=N``, ``+reset_length=N``
     - reset pulse in mid-traffic, see below
   * - ``+frames_out=FILE``
     - where received frames are written, by default ``DIR/received.txt``
   * - ``+read_counters``
     - reads the counters of ``counters.txt`` again after the run

The generator does not copy the case's JSON file into ``DIR``. The testbench therefore reads ``latency_limit``, ``reset_cycle`` and ``reset_length`` from ``dv/tests/cases/<name>.json``, where ``<name>`` is the last component of ``DIR``, and a plusarg overrides them. Each key must appear once in the JSON file, because it is found by name at any depth.

Testbench
---------

Every piece is a module with its own file in ``dv/tb``. The pieces share the cycle number from ``tb_top`` and read their files from the case directory themselves.

.. list-table:: Testbench pieces
   :header-rows: 1

   * - File
     - Job
   * - ``tb_top.sv``
     - clock, reset, cycle numbering, the block, the pieces, a watchdog, port checks during reset and the closing report
   * - ``tb_apb.sv``
     - replays ``apb.txt``, checks ``pslverr`` and the masked read data, then runs the closing transfers
   * - ``tb_converter.sv``
     - drives ``adc_data`` and ``adc_ovr`` from the block's own DAC samples, ``converter.txt`` and ``noise.hex``
   * - ``tb_axis_sink.sv``
     - drives ``tready`` from ``ready.txt``, assembles frames and checks the AXI4-Stream rules
   * - ``tb_frame_check.sv``
     - compares frames with the model and checks the four frame invariants
   * - ``tb_latency.sv``
     - measures the output latency of every frame against ``windows.txt``
   * - ``tb_cover.sv``
     - cover points on the ports and on received frames
   * - ``tb_pkg.sv``
     - text parsing, CRC-32, register offsets and the window record

Cycle numbering
~~~~~~~~~~~~~~~

The testbench counts cycles exactly as the block counts its sample counter. When ``rst_n`` has been sampled high at two consecutive rising edges, the next cycle is cycle 0, and the block's counter C is then 4 times the cycle number. Every cycle in the case files is on this scale. ``rst_n`` is driven on the falling edge, and everything else is driven after the rising edge that starts its cycle.

While the block is in reset, ``tb_top`` checks at every falling edge that ``axis_tvalid`` and ``pready`` are low and that ``dac_data`` is zero. A watchdog stops the run 100,000 cycles past the run length, and ``tb_apb`` stops when a transfer waits more than 20,000 cycles for ``pready``.

APB bus-functional model
~~~~~~~~~~~~~~~~~~~~~~~~

Each line of ``apb.txt`` is one transfer: ``<cycle> <W|R> <addr> <data> <pslverr> <mask>``, with address, data and mask in hex. The setup phase is driven in exactly the listed cycle and the access phase from the next cycle until ``pready``. A transfer that cannot start in its cycle, because the previous one is still waiting, stops the run with ``schedule overrun``. Two transfers therefore need at least 2 cycles between them, and more behind a table access that waits. An optional seventh column gives ``pstrb`` for a write (all ones when absent). Reads drive ``pstrb`` to zero, and ``pprot`` is random.

After the last listed transfer, and no earlier than the run length, the bus-functional model adds six closing transfers 2 cycles apart. Because the case format has no strobe field, it reads ``HEADROOM``, writes it with ``pstrb`` 0x7 and expects ``pslverr``, reads ``HEADROOM`` again and expects the first value, and expects the ``ADDRESS`` bit in ``ERROR``. It then reads ``DROPS`` for the sequence check and checks ``CONFIG`` against the build. The counters themselves are checked by the reads that the generator appends to ``apb.txt``.

Converter model
~~~~~~~~~~~~~~~

The converter model keeps the DAC samples the block has driven since cycle 0. In cycle c it drives converter sample n = 4c + i on lane i as follows, where d is the DAC sample at port index n - delay (zero for a negative index):

* re = sat16(((re(d) x gain_re + 8192) >>> 14) + noise_re[n]), and likewise for the imaginary part with gain_im
* over-range bit i = noise_ovr[n], or either part saturated.

The word is driven at the falling edge, after the DAC word of the same cycle has settled, so any delay from zero up works. After a reset the sample history and the noise sequence start again from cycle 0.

Because the ADC port has no equivalent of the one-channel-sample loopback tap, a converter delay x aligns the reference in ADC mode when D = 43 + x / 8. The cases use x = (D - 43) x 8. D = 28 cannot be aligned in ADC mode, so ``delay_min`` runs with x = 0 and the reference 15 channel samples early, which changes nothing in the comparison with the model.

AXI4-Stream sink
~~~~~~~~~~~~~~~~

The sink drives ``tready`` from ``ready.txt`` (one line per cycle, high after the end of the file). It checks that ``tkeep`` is all ones on every valid beat, that ``tlast`` marks exactly beat 2 + 9T/16 of each frame, and that a beat waiting for ``tready`` keeps ``tvalid`` high with ``tdata``, ``tkeep`` and ``tlast`` unchanged. The last rule is also a concurrent assertion. The cycle of each frame's last beat is recorded.

Frame checks
~~~~~~~~~~~~

Every received frame is written to ``received.txt`` in the layout of ``expected.txt``, which is what the noise-floor script reads. Then the frame checker tests:

#. The CRC-32, recomputed bitwise over bytes 0 to 43 + 9T (reflected polynomial 0xEDB88320, initial value and final XOR all ones).
#. The tone count, the zero header and trailer bytes, and the flag bytes. Bit 7 is clear everywhere, and bits 0 to 2 of every tone's flag byte equal the window flags.
#. Sequence numbers increase and none repeats.
#. The frame equals the line of ``expected.txt`` or ``maybe.txt`` with its sequence number. A mismatch prints the sequence number, the byte offsets and the expected and seen bytes.
#. N and epoch in the header equal the model's window in ``windows.txt``, which fixes the N samples per tone and their epoch.
#. No frame lacks a window flag whose truth column in ``windows.txt`` is set (over-range, clip, reconfiguration).

A frame whose sequence number is not in either file, but is no higher than the last one there, fails as unexpected. Frames above that number are ignored. At the end every frame of ``expected.txt`` must have arrived, while a frame of ``maybe.txt`` may be missing. When ``DROPS`` is read, the number of sequence numbers missing below the highest one received must be no more than ``DROPS``, and ``DROPS`` may exceed it only by the windows of ``windows.txt`` above that highest number.

Latency report
~~~~~~~~~~~~~~

For each frame whose window is in ``windows.txt`` the report takes the last beat's cycle minus 2e (the demodulators' window end) and minus 2(s + N) (the generator's window end), and prints the worst of each with its frame. When a limit is set, the demodulator-side worst must not exceed it.

Reset in mid-traffic
~~~~~~~~~~~~~~~~~~~~

A case with ``reset_cycle`` pulls ``rst_n`` low at the falling edge in that cycle and holds it for ``reset_length`` cycles (4 by default). Before the pulse the testbench replays the case's own stimulus from cycle 0, and frames that complete before the pulse are compared as usual. A transfer in progress is dropped with ``psel``, and a partial frame is discarded. After the pulse the cycle count, the APB schedule, the noise sequence, the ``tready`` pattern and the frame bookkeeping all restart at cycle 0, so the run after the reset must match a run from power-up exactly. The generator ignores both keys, so ``expected.txt`` already describes that run. A file ``reset.txt`` in the case directory (``<cycle> <length>``) can set the pulse instead of the JSON keys.

Top-level tests
---------------

Every case runs at 64 tones with a fixed seed and checks all of the above. The column on the right names the item of the design review that the case covers.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Case
     - What it checks
     - Review item
   * - ``loopback_basic``
     - reset values of ``ID``, ``CONFIG``, ``STATUS``, ``N_ACTIVE`` and ``DELAY``, the first landing at the start, ten frames at N = 1,024 in digital loopback
     -
   * - ``adc_converter_loop``
     - ADC mode through an 80-sample converter delay with unequal I and Q gain and noise, DC removal and I/Q correction, D = 53
     -
   * - ``sum_injection_events``
     - SUM mode with noise, two glitches and overloads, one on the last ADC sample of a window's support and one on the first sample after it, so one window boundary is flagged on both sides and the other on one side only
     -
   * - ``landing_swap_n_loopback``
     - a swap that disables most tones and a new N landing on one window start, in digital loopback, with the windows on both sides flagged
     - R1
   * - ``landing_swap_n_adc``
     - the same through the converter model in ADC mode
     - R1
   * - ``n_next_rewrite``
     - ``N_NEXT`` rewritten (and once rejected) during a staging pass. The committed N lands, and the rewrite takes effect only with the next commit
     - R5
   * - ``output_latency``
     - random 50% ``tready`` at N = 1,024 with a latency limit of 3,000 cycles
     - R8
   * - ``long_stall_drops``
     - a 10,000-cycle stall with whole-frame drops counted in ``DROPS`` and a contiguous sequence after it
     -
   * - ``start_stop``
     - start after reset, stop then start at the first accepted cycle (the cycle before is rejected), stop and a later start, stop while idle and while stopping, start while stopping
     - R2, R3
   * - ``restart_offsets``
     - restarts 1, 10, 30 and 43 channel samples after a boundary, inside the loop delay, and a restart exactly on a boundary
     - R3
   * - ``start_back_to_back``
     - a start 2 cycles after another, starts spaced inside the loop delay up to the last rejected channel sample, and the first accepted one
     - R10
   * - ``apb_errors``
     - every rejected request of the interface chapter, each error bit, write-one-to-clear, reads of write-only registers and unmapped table addresses (the partial-strobe write is checked at the end of every case)
     -
   * - ``n_next_range``
     - ``N_NEXT`` below 1,024, odd, above 65,535 and at the largest legal value, each read back
     -
   * - ``first_cycle_access``
     - transfers from cycle 0, a commit during the clear pass, a start deferred to index 64, a table read held by the clear pass, and a restart that lands the pending change with one epoch increment
     - R2
   * - ``reset_mid_traffic``
     - a reset pulse while frames are being sent, after which the run equals a run from power-up
     -
   * - ``third_harmonic``
     - in every channel, a tone on the third-harmonic bin of another tone of the same channel
     -
   * - ``clip_in_phase``
     - all tones in phase at full amplitude with ``HEADROOM`` 0, so that synthesis clips are counted and flagged and saturate without wrapping
     - R1
   * - ``delay_min``
     - ``DELAY`` = 28 in ADC mode with a zero converter delay
     - R9
   * - ``delay_max``
     - ``DELAY`` = 255 in ADC mode with the converter delay aligned at 1,696 samples
     - R9
   * - ``swap_n_start_one_window``
     - a swap, a new N and a restart in one window, once with staging complete before the restart (the change lands at the restart) and once with the restart first (it lands at the next boundary)
     -
   * - ``loopback_64``, ``stall_64``, ``events_64``
     - the reference model's own cases: digital loopback, an output stall with drops, and SUM mode with overloads, a glitch, a landing, a restart and a stop
     -
   * - ``clip_edge_64``
     - a synthesis clip 12 indices after every window start, with ``HEADROOM`` 0 written while idle, which reaches the last samples of the window before it
     - R1
   * - ``frontend_freeze_readback``
     - ADC mode with DC removal and I/Q correction, the DC estimate frozen and read back while running, then released, and readback of the front-end registers, the sample counter and both words of a table entry
     -
   * - ``output_latency_1024``
     - the output-path target at 1,024 tones: N = 1,024, D = 255, random 50% ``tready`` and a latency limit of 3,000 cycles, run on the product build
     - R8
   * - ``noise_floor``
     - 1,024 tones free of odd-harmonic collisions through the 15th, digital loopback plus white ADC noise in SUM mode, N = 1,040, 64 windows
     -

Cover points
------------

``tb_cover.sv`` holds the cover points below. The simulator that runs ``make test`` counts no coverage, so they are counted in a Verilator build of the same testbench with user coverage enabled, which also gives line and branch coverage of the RTL.

.. list-table:: Cover points
   :header-rows: 1

   * - Cover point
     - Reached by
   * - APB transfer completed with ``pslverr``
     - ``apb_errors``
   * - APB access phase with a wait state, and a wait followed by completion
     - the table read held by the clear pass in ``first_cycle_access``
   * - any ``adc_ovr`` bit, and the bit of lane 3
     - ``sum_injection_events``
   * - ``tvalid`` without ``tready``, and a last beat right after a wait
     - ``output_latency``, ``long_stall_drops``
   * - a beat held for 100 cycles without ``tready``
     - ``long_stall_drops``
   * - received frame with the over-range, clip or reconfiguration flag, and with no flag
     - ``sum_injection_events``, ``clip_in_phase``, every case

Targets
-------

.. list-table:: Measured targets
   :header-rows: 1

   * - Target
     - Measured by
     - Make target
   * - every frame bit-exact with the model and the four invariants
     - every case
     - ``make test``
   * - last beat within 3,000 cycles of the demodulators' window end at N = 1,024 and 50% random ready
     - ``output_latency_1024`` on the product build with ``latency_limit``, and every run prints the worst figure from both window ends
     - ``make product-case-output_latency_1024``, part of ``make test``
   * - noise floor within 1.5 dB of the float64 chain
     - ``noise_floor`` writes ``received.txt``, which ``dv/model/noise_floor.py --frames`` scores
     - ``make noise-floor``, part of ``make test``
   * - 90% of RTL lines and branches, and every cover point
     - every unit testbench and every 64-tone case, built with Verilator coverage
     - ``make coverage``
   * - one-line RTL faults caught
     - the table ``dv/mutants/mutants.tsv``, each fault run against its test on a copy of the tree
     - ``make mutants``

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults in the RTL. ``scripts/draw_mutants.py`` draws their lines with ``shuf`` from every unit, splits them between control and datapath lines by keyword, and gives each line the first operator of a fixed list that applies (an inverted comparison, a loosened or tightened bound, a swapped logic or arithmetic operator, a flipped constant or a removed negation). The table was committed before any run. ``make mutants`` applies each fault to a copy of the tree, checks that both builds still compile, and runs the fault's test, which must fail. A fault that the compiler refuses does not count and leaves the table, and later draws only add rows.

The first draw had 30 rows. Four of them did not compile (three part-selects and one index moved outside their arrays) and left the table, and four further draws added six rows, so the table holds 32 faults, 17 on control lines and 15 on datapath lines.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1

   * - Outcome
     - Faults
   * - caught by its test
     - 27
   * - proved equivalent to the design by eqy (``scripts/prove_mutant.py``)
     - 3 (M04, M12, M34)
   * - waived, with the reason in ``dv/mutants/waivers.txt``
     - 2 (M10, M22)

The equivalence proofs are run by hand, because each takes minutes, and ``dv/mutants/equivalent.txt`` records them. M10 changes a reset value that copies zero parameters onto zero parameters, and M22 runs a loop one index past its arrays, whose assignments SystemVerilog discards. The tool did not finish on either unit, so both stay waived.

Not checked yet
---------------

* A write with ``pstrb`` not all ones inside a running case, because the case format has no field for it. The closing transfers check it once per run.
* A csum clip at the top level. At 64 tones a channel holds 4 tones, whose sum cannot reach 16 bits, so ``clip_in_phase`` reaches synthesis clips only. The synthesis unit testbench covers csum clips at 1,024 tones.
* PPS, sweeps, the quality monitor's statistics and two instances sharing one PPS, which are not built yet.
* Tone flag bits 4 to 6, which the model leaves at zero.

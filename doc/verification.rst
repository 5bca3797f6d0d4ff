Verification
============

The top-level testbench runs ``tbx_top`` against the bit-accurate reference model in ``dv/model``. For each case the model's case generator writes the bus transfers, converter noise, ``tready`` pattern and every frame it expects. The testbench replays the stimulus cycle by cycle, closes the converter loop around the block, and compares every frame bit for bit. It reads only the ports and the register map, as described in the datapath and interface chapters.

Running the tests
-----------------

``make test`` generates and runs every case in ``dv/tests/cases`` except the noise-floor cases, at 64 tones. ``make case-<name>`` runs one of them, and ``make noise-floor`` runs the 1,024-tone noise-floor case. A run prints its progress every 10,000 cycles and ends with ``PASS tb_top <case>``, or stops with a fatal error that names the fault. ``make test`` also runs a list of 64-tone cases from a random start of the block (see Random start below).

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
   * - ``+writes_out=FILE``, ``+records_out=FILE``
     - where the logs of completed writes and of the monitor's frame entries are written, by default ``DIR/writes.txt`` and ``DIR/records.txt``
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
     - clock, reset, cycle numbering, the block, the pieces, a watchdog, port checks during reset, the DAC comparison, the logs of completed writes and monitor entries, and the closing report
   * - ``tb_apb.sv``
     - replays ``apb.txt``, checks ``pslverr``, the masked read data and the wait of capture region accesses, then runs the closing transfers
   * - ``tb_converter.sv``
     - drives ``adc_data`` and ``adc_ovr`` from the block's own DAC samples, ``converter.txt``, ``plant.txt`` and ``noise.hex``, and compares them with ``adc.txt``
   * - ``tb_axis_sink.sv``
     - drives ``tready`` from ``ready.txt``, assembles window and event frames and checks the AXI4-Stream rules
   * - ``tb_frame_check.sv``
     - compares window and event frames with the model and checks the frame invariants
   * - ``tb_latency.sv``
     - measures the output latency of every frame against ``windows.txt``
   * - ``tb_cover.sv``
     - cover points on the ports, on received frames, on the tracking loop and on capture
   * - ``tb_pkg.sv``
     - text parsing, CRC-32, register offsets and the window record
   * - ``tb_chip.sv``, ``tb_two_chips.sv``
     - one chip with its own bus program, frame check and DAC check, and the bench of two chips sharing one PPS

Cycle numbering
~~~~~~~~~~~~~~~

The testbench counts cycles exactly as the block counts its sample counter. When ``rst_n`` has been sampled high at two consecutive rising edges, the next cycle is cycle 0, and the block's counter C is then 4 times the cycle number. Every cycle in the case files is on this scale. ``rst_n`` is driven on the falling edge, and everything else is driven after the rising edge that starts its cycle.

While the block is in reset, ``tb_top`` checks at every falling edge that ``axis_tvalid`` and ``pready`` are low and that ``dac_data`` is zero. A watchdog stops the run 100,000 cycles past the run length, and ``tb_apb`` stops when a transfer waits more than 20,000 cycles for ``pready``.

DAC comparison
~~~~~~~~~~~~~~

``tb_top`` compares ``dac_data`` with the model's word in ``dac.txt`` at the falling edge of every cycle of the run, in every top-level case at both build sizes and on a netlist. The file holds one word a cycle as 32 hex digits in port layout. A digit ``x`` is left open and the testbench prints how many words have one. The model predicts every word, so no case has open digits today.

Before a reset in mid-traffic the words are compared from cycle 0 until ``rst_n`` falls, and after it from cycle 0 again, because the run before the pulse replays the same stimulus. The run fails on any word that differs, when the run after the last reset compares fewer words than the file holds or none, and when fewer words than the reset cycle are compared before the pulse. The closing report gives both counts.

The file takes 33 bytes a cycle, which is 5 MB for the 152,000 cycles of ``noise_floor`` and a little less than its ``noise.hex``.

APB bus-functional model
~~~~~~~~~~~~~~~~~~~~~~~~

Each line of ``apb.txt`` is one transfer: ``<cycle> <W|R> <addr> <data> <pslverr> <mask>``, with address, data and mask in hex. The setup phase is driven in exactly the listed cycle and the access phase from the next cycle until ``pready``. A transfer that cannot start in its cycle, because the previous one is still waiting, stops the run with ``schedule overrun``. Two transfers therefore need at least 2 cycles between them, and more behind a table access that waits. An optional seventh column gives ``pstrb`` for a write (all ones when absent). Reads drive ``pstrb`` to zero, and ``pprot`` is random.

After the last listed transfer, and no earlier than the run length, the bus-functional model adds six closing transfers 2 cycles apart. Because the case format has no strobe field, it reads ``HEADROOM``, writes it with ``pstrb`` 0x7 and expects ``pslverr``, reads ``HEADROOM`` again and expects the first value, and expects the ``ADDRESS`` bit in ``ERROR``. It then reads ``DROPS`` for the sequence check and checks ``CONFIG`` against the build. A case that writes ``CAPTURE_MODE`` also reads ``CAPTURE_DROPS`` after ``DROPS``, for the sequence check of the event frames. The counters themselves are checked by the reads that the generator appends to ``apb.txt``.

An access to the per-tone capture region (0x4000 to 0x7FFF) fails the run when it waits more than T/2 + 32 cycles for ``pready``, the bound that the interface chapter gives. The wait is counted from the first cycle of the access phase.

Crest meter and search
~~~~~~~~~~~~~~~~~~~~~~

The testbench has no meter or search of its own. The model computes the report of every reported window from the synthesis bank's samples before the output saturation, ranks each search's candidates and commits the best as the block would, and the generator turns the results into read data in ``apb.txt``. A case that writes the crest page (0x300 to 0x37F) therefore has every register of the page read at the end of the run, ahead of the counter reads, and any read of the page that a case lists is checked as well. A report is exact to the cycle, so a read of a result register is checked in every cycle, while the running, done and ended bits of ``SEARCH_STATUS`` are left unchecked within 8 cycles of GO and of the search's end. In SQUARE mode the DAC comparison and the frames check the square lanes and the reference signs. The generator refuses a case whose SQUARE windows run a tone set that breaks the square-mode pair rule, unless the case sets ``square_collisions`` to run that collision on purpose. ``dv/model/README.rst`` gives the case fields and the readings the model takes where the specification leaves timing open.

Converter model
~~~~~~~~~~~~~~~

The converter model keeps the DAC samples the block has driven since cycle 0. In cycle c it drives converter sample n = 4c + i on lane i as follows, where d is the DAC sample at port index n - delay (zero for a negative index):

* re = sat16(((re(d) x gain_re + 8192) >>> 14) + noise_re[n]), and likewise for the imaginary part with gain_im
* over-range bit i = noise_ovr[n], or either part saturated.

The word is driven at the falling edge, after the DAC word of the same cycle has settled, so any delay from zero up works. After a reset the sample history and the noise sequence start again from cycle 0.

The noise term can also carry tone glitches, which the converter model computes itself from ``glitch`` lines in ``converter.txt``. A glitch is a decaying complex exponential that starts at converter sample n0 with the integer value z_0 and is added to both parts ahead of the saturation above. Sample n0 + k receives z_k for k below the glitch's length, and

* z_(k+1) = (rnd(re(z_k) x r_re - im(z_k) x r_im, 15), rnd(re(z_k) x r_im + im(z_k) x r_re, 15))

with the rotor (r_re, r_im) in units of 2^-15. The model and the testbench use the same integers, so the ADC samples agree bit for bit. The case generator derives them from the case's glitch entry as follows.

.. list-table:: Tone glitch parameters
   :header-rows: 1

   * - Case field
     - Meaning
     - Line field
   * - ``tone``
     - tone whose frequency the glitch takes, from its word and N in the window running at ``cycle`` (or the last one started before it)
     - rotor angle 2 pi (c / 16 + f / 8), where c is the tone's channel and f = w' / N taken into [-0.5, 0.5)
   * - ``frequency``
     - optional, turns per converter sample, replaces the tone's frequency
     - rotor angle
   * - ``cycle``
     - first cycle, lane 0
     - n0 = 4 x ``cycle``
   * - ``amplitude``
     - peak amplitude in LSB
     - \|z_0\|, rounded per part
   * - ``phase``
     - start phase in turns (default 0)
     - angle of z_0
   * - ``decay``
     - magnitude of the rotor per converter sample, below 1 (default 0.999)
     - round(32768 x ``decay`` x (cos, sin) of the rotor angle)
   * - ``length``
     - optional number of samples
     - by default the smallest k with ``amplitude`` x ``decay`` to the power k below 0.5, plus one
   * - ``repeat``, ``every``
     - optional, the same glitch ``repeat`` times, ``every`` cycles apart (a lasting level shift when ``every`` is 2N)
     - one line per copy

A glitch entry with ``sample`` instead of ``tone`` is the older real glitch, which the generator folds into ``noise.hex``.

A case can also give each of the 16 channels its own complex gain G_c with ``channel_gains`` in its converter settings, 16 pairs [re, im] from channel 0 on, each of magnitude 1 or less. The generator turns them into 97 complex taps h[k] in units of 2^-14 and writes them as ``tap`` lines of ``converter.txt``. It shifts a low-pass prototype p to every channel centre and weights each copy with that channel's gain:

* h[k] = round(2^14 x p[k] x sum over c of G_c x e^(j 2 pi c (k - 48) / 16)), for k = 0 to 96
* p[k] = sinc((k - 48) / 16) / 16 x w[k], where w is the 97-point Kaiser window with beta 5.

The prototype's cutoff lies halfway between two channel centres, and its response is flat within 0.2% up to 22.5 MHz from a centre. When taps are given, the converter model filters the delayed DAC samples before the gain above, so d is replaced by

* f[n] = sat16(rnd(sum over k = 0..96 of h[k] x d[n - k], 14)), a complex product whose parts are rounded and saturated separately,

where d[n - k] is the DAC sample at port index n - k - delay (zero for a negative index), and a saturated part of f also sets the over-range bit. The taps delay the signal by their centre, 48 samples, and with equal gains in every channel they reduce to that one tap. In the physical truth of ``windows.txt`` the model counts both ends of the taps as converter lags.

To show that the gains reach the frames, the generator runs such a case a second time with the taps replaced by 48 more samples of converter delay. For every channel it divides the tone values of the clean frames by those of the second run and prints the measured gain next to the setting. It stops with an error when a channel is more than 0.05 off its setting or two channels are less than 0.1 apart. The tolerance covers tones of the neighbouring channels, which leak into a channel through the analysis bank with their own gain.

A case can also place resonators in the converter path with ``plants`` in its converter settings. Each plant is a one-pole complex notch whose resonance is given in bins from a tone's frequency and can step or ramp during the run. The generator computes the integer coefficients of every plant, block by block, and writes them to ``plant.txt``. The converter model passes each sample through the plants after the taps and before the gain, in the integer arithmetic that ``dv/model/README.rst`` states under Resonator plant, so the ADC samples still agree bit for bit. A plant can also carry photon pulses, listed or drawn as a seeded random train: each is a jump of the resonance by a given height at one channel sample, which decays by x - (x >>> k) every channel sample in units of 2^-16 bin. While a pulse lives the generator gives its plant a block every channel sample, so the converter model applies the pulses with no change of its own. The generator lists every pulse in ``pulses.txt`` (tone, arrival cycle and channel sample, height and k).

The converter model compares every word and over-range nibble it drives with the model's word for that cycle in ``adc.txt``, from cycle 0 after each reset. The run fails on any difference, and when the run after the last reset compares fewer words than the file holds.

Because the ADC port has no equivalent of the one-channel-sample loopback tap, a converter delay x aligns the reference in ADC mode when D = 43 + x / 8. The cases use x = (D - 43) x 8, counting the 48 samples of the taps in x where a case has them. D = 28 cannot be aligned in ADC mode, so ``delay_min`` runs with x = 0 and the reference 15 channel samples early, which changes nothing in the comparison with the model.

AXI4-Stream sink
~~~~~~~~~~~~~~~~

The sink drives ``tready`` from ``ready.txt`` (one line per cycle, high after the end of the file). It checks that ``tkeep`` is all ones on every valid beat, that ``tlast`` marks exactly beat 2 + 9T/16 of a frame of record format 0, beat 2 + 3T/4 of a frame of record format 1 and beat 2 + E of an event frame, and that a beat waiting for ``tready`` keeps ``tvalid`` high with ``tdata``, ``tkeep`` and ``tlast`` unchanged. The last rule is also a concurrent assertion. The kind of a frame is taken from byte 21 in beat 1 (0 or 1 for a window frame, 2 for an event frame), and E from bytes 24 to 25 in the same beat. An event frame with E above E_max (16 at 64 tones, 256 at 1,024) is a fault, and the sink then takes E_max. The cycle of each frame's last beat is recorded.

Frame checks
~~~~~~~~~~~~

Every received frame is written to ``received.txt`` in the layout of ``expected.txt``, which is what the noise-floor script reads. Frames are of two kinds, told apart by byte 21: window frames (record format 0 or 1) and event frames (2). The model lists both kinds in ``expected.txt`` and ``maybe.txt``, one frame a line, and the checker keys them by kind and sequence number. It then tests:

#. The CRC-32, recomputed bitwise over bytes 0 to 43 + 9T, 43 + 12T in record format 1, or 43 + 16E in an event frame (reflected polynomial 0xEDB88320, initial value and final XOR all ones).
#. In a window frame, the tone count, the record format (0 or 1, matching the frame's length), the zero header and trailer bytes, and the flag bytes. Bits 0 to 2 of every tone's flag byte equal the window flags. In record format 0 bit 7 is clear everywhere. In record format 1 the byte after the flag byte is zero and the offset lies within 1,023 bins of zero.
#. In an event frame, the tone count, the zero trailer and bits 3 to 7 of the flag byte, E plus the vetoed events at most E_max, lost events only when E plus the vetoed events is E_max, and no more triggers than tones. Bytes 0 to 23 other than byte 21 must equal those of the window frame of the same window when that frame arrived.
#. In each event, a tone below T with bits 10 and 11 clear, tones in increasing order, a length n of at least 2 with the peak position below n, 1 <= peak <= area, and a trigger sequence number equal to the low 16 bits of S - n + 1, where S is the frame's window. No event carries the coincident bit in a frame that counts vetoed events, because the veto was then on and would have vetoed it.
#. Sequence numbers of each kind increase and none repeats. Across the kinds, frames leave in window order, and the window frame of a window goes before its event frame.
#. The frame equals the line of ``expected.txt`` or ``maybe.txt`` with its kind and sequence number, which must have the same length. A mismatch prints the sequence number, the byte offsets and the expected and seen bytes.
#. N and epoch in the header equal the model's window in ``windows.txt``, which fixes the N samples per tone and their epoch.
#. No frame of either kind lacks a window flag whose truth column in ``windows.txt`` is set (over-range, clip, reconfiguration).

The trigger rule of item 4 holds because every completed window passes its records through capture, one record a tone, and because an epoch change clears capture. A pulse of n records that ends in window S therefore began in window S - n + 1.

A digit ``x`` in an expected frame is not compared. The generator writes it only for a case that leaves the frame of a monitor write to the run (see Monitor settings while frames flow), and the checker then prints how many frames and digits it left open.

The model also writes ``kinds.txt``, which gives for every window of ``windows.txt`` whether capture is on, the output select, and what becomes of its window frame and of its event frame. A line reads ``<seq> <epoch> <on|off> <WINDOWS|BOTH|EVENTS> <window frame> <event frame>``, and each frame is one of the following.

.. list-table:: Frame kinds in ``kinds.txt``
   :header-rows: 1

   * - Kind
     - Meaning
   * - ``expected``
     - sent for certain, listed in ``expected.txt``
   * - ``maybe``
     - sent or dropped depending on output timing that the specification leaves open, listed in ``maybe.txt``
   * - ``dropped``
     - dropped for certain
   * - ``suppressed``
     - a window frame of a window with capture on in EVENTS mode
   * - ``none``
     - no event frame, because capture is off or the output select is WINDOWS
   * - ``open``
     - a window frame that follows one whose fate is open while the monitor is enabled, so the model cannot know its records and lists it nowhere

The checker stops at once when ``kinds.txt`` disagrees with the frame lists, with the epochs of ``windows.txt`` or with its own capture setting and output select, and when a top-level case has no such file. A received frame of a window in ``kinds.txt`` is compared with the model when its kind is ``expected`` or ``maybe``, is left alone when it is ``open``, and fails as unexpected otherwise, with the reason in the message (dropped, suppressed, or sent none). This holds for every window the model completes, also past the last frame it lists, so an epoch whose event frames are all dropped is judged like any other. Frames of windows after the last one in ``kinds.txt`` are ignored, because the run ends before the model can place them. At the end every frame of ``expected.txt`` must have arrived, while a frame of ``maybe.txt`` may be missing. A unit vector set without ``kinds.txt`` (``unit-frames``) is judged by the frame lists alone: a frame missing from both fails as unexpected when its sequence number is no higher than the last one of its kind there, and later frames are ignored.

The drop counts are checked for each kind. When ``DROPS`` is read, the number of window frames missing below the highest one received, leaving out the windows whose window frame is ``suppressed``, must be no more than ``DROPS``, and ``DROPS`` may exceed it only by the windows of ``windows.txt`` above that highest number that can send a window frame. ``CAPTURE_DROPS`` is held in the same way to the event frames missing from the windows whose event frame is not ``none``. An event frame received in a run that never reads ``CAPTURE_DROPS`` is a fault.

``make kinds-fault`` shows that the checker flags an event frame that the model does not expect in ``capture_epoch_events_dropped``, in which every event frame of epoch 2 is dropped. It generates the case, copies its folder to ``deliberate_faults/capture_epoch_events_dropped_kinds_fault`` under the build folder, and there, as a deliberate test fault, marks the event frame of the first window after the dropped ones that the model expects as ``dropped`` and takes it off ``expected.txt``. The copy's ``FAULT.txt`` says so. The target passes only when the testbench fails with exactly one error, ``unexpected event frame, the model drops it`` for that frame. ``make test`` runs it.

The checker also counts the truncated, flagged, retuned and coincident events it receives. A case can require retuned events with ``retuned_events_min`` in its JSON file, which the checker reads like ``latency_limit``.

Latency report
~~~~~~~~~~~~~~

For each window frame whose window is in ``windows.txt`` the report takes the last beat's cycle minus 2e (the demodulators' window end) and minus 2(s + N) (the generator's window end), and prints the worst of each with its frame. When a limit is set, the demodulator-side worst must not exceed it. Event frames are measured apart, from the demodulators' window end only, and their worst figure is printed on a line of its own. The limit does not apply to them.

Reset in mid-traffic
~~~~~~~~~~~~~~~~~~~~

A case with ``reset_cycle`` pulls ``rst_n`` low at the falling edge in that cycle and holds it for ``reset_length`` cycles (4 by default). Before the pulse the testbench replays the case's own stimulus from cycle 0, and frames that complete before the pulse are compared as usual. A transfer in progress is dropped with ``psel``, and a partial frame is discarded. After the pulse the cycle count, the APB schedule, the noise sequence, the ``tready`` pattern and the frame bookkeeping all restart at cycle 0, so the run after the reset must match a run from power-up exactly. The generator ignores both keys, so ``expected.txt`` already describes that run. A file ``reset.txt`` in the case directory (``<cycle> <length>``) can set the pulse instead of the JSON keys.

PPS pulses
~~~~~~~~~~

``tb_top`` drives ``pps`` from ``pps.txt`` in the case directory, one pulse a line as ``<cycle> <width>``. The port is high from the listed cycle for ``width`` cycles, driven after the rising edge that starts the cycle like every other input. It is low while the block is in reset, and after a reset in mid-traffic the pulses start again from cycle 0 with the rest of the stimulus. Without the file ``pps`` stays low.

The generator writes ``pps.txt`` from the case's ``pps`` object, which can list single pulses and a pulse train. Pulses must not touch, and the generator stops when two of them do.

.. list-table:: PPS fields of a case
   :header-rows: 1

   * - Field
     - Meaning
   * - ``pulses``
     - list of ``{"cycle", "width"}`` objects (width 1 when absent)
   * - ``train``
     - ``first``, ``period`` and ``count`` of a regular train, with ``width``, ``jitter`` (largest offset in cycles, drawn uniformly from the case's seed), ``missing`` (numbers of the pulses left out, from 0) and ``runts`` (pulse number to width)

Two chips on one PPS
~~~~~~~~~~~~~~~~~~~~

``make pps-two-chips`` runs ``tb_two_chips`` with two reduced builds of ``tbx_top`` on one clock. Chip B leaves reset 1, 2 and 3 cycles after chip A, in three runs of ``pps_two_chips``, and 2 cycles after it in a fourth run of ``pps_two_chips_track``, which has the loop on. Each chip sits in its own ``tb_chip``, which numbers its own cycles, replays the bus program from its own reset, ties the ADC port to zero for digital loopback, holds ``tready`` high, and compares every frame with the model. It takes the frame length from the record format in byte 21. It also compares its DAC word in every cycle of the run with the model's word in ``dac.txt``. Both chips see one ``pps`` wire, driven from chip A's ``pps.txt``, so chip B sees each pulse 1 to 3 cycles earlier on its own count.

``dv/model/gen_two_chips.py`` writes chip A's files from the case and chip B's from the same case with every pulse moved by the skew. It stops unless the model gives both chips the same frames, loads both counters in the same cycle and gives both the same DAC words from that cycle on. It also stops when the synthesis pipeline holds no old samples at the load, because the bench would then not test that the DAC port drives zero. Both cases start windows before the PPS start, so that the load cuts them, and set a tolerance of 0, which is below 4(W + 3) = 44, so the two pulses after the load in ``pps_two_chips`` qualify only when the expected time follows the start pulse.

The bench compares the DAC words of both chips in every cycle from chip A's load cycle (the first line of ``loads.txt``) to the end of the run. It fails when the model does not load chip B exactly skew cycles earlier on its own count, when a DAC word of the 128 cycles after the load is not zero, when no DAC word after the load is non-zero, and when the chips send different numbers of frames or frames that differ in any byte. Its files are listed in ``dv/tb/two_chips.f``.

Random start
~~~~~~~~~~~~

``make case-random-<name>.<seed>`` runs a 64-tone case with every flop and memory word inside ``tbx_top`` started from a random two-state value drawn from the seed. ``make case-random-<name>`` takes the seed from ``SEED`` (1 by default). Reset then clears the control state as usual, and a datapath flop that is read before it is written carries its random value into a frame, where the frame check reports the mismatch. ``rst_n`` falls 1 ns after time zero, so the synchronizer's flops see an edge from any start. The synchronized reset can start low already, and then no flop behind it would see an edge before the first clock edge, although silicon resets on the level. ``tb_top`` therefore forces the synchronized reset high for the first half nanosecond and releases it, so every flop behind it is reset before the first clock edge and the checks of quiet outputs in reset hold from that edge. The generated files of a run go to ``<build>/random/seed<seed>/<name>``.

``make test-random`` runs the cases below with seeds 1 and 2 (``RANDOM_SEEDS``), and ``make test`` runs the same list after the other tests. The list takes one case for each input select, the converter features, starts, stops, restarts, reset in mid-traffic, the first cycle, clipping and an output stall, rather than every case, to keep CI within its time: ``loopback_basic``, ``adc_converter_loop``, ``channel_gain_adc``, ``sum_injection_events``, ``reset_mid_traffic``, ``first_cycle_access``, ``start_stop``, ``restart_offsets``, ``long_stall_drops``, ``clip_in_phase``, ``frontend_freeze_readback``, ``landing_swap_n_adc`` and ``output_latency``. Set ``RANDOM_CASES`` to run others. A case that fails only from a random start points to state that is read, or checked by an assertion, before reset or the datapath has written it. Such a case is listed in ``dv/known_issues.txt`` with its seed until the design is fixed. A random-start run of a case whose ``case-<name>`` line is in that list counts as known for the same reason.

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
   * - ``channel_gain_adc``
     - ADC mode with a different complex gain in each channel's band, a 32-sample converter delay plus the taps' 48 and noise, D = 53. The generator measures all 16 gains in the frames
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
   * - ``start_early_status``
     - a start in cycle 8 after reset, with ``STATUS`` read every few dozen cycles while the sequencer's stop count could still be running from reset, so a stop count left over from reset shows as a wrong state
     -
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
   * - ``plant_notch_adc``
     - ADC mode through four plants beside their tones, at rest between bins, stepped on an odd cycle, ramped over 9,000 and 4,003 cycles, with noise, unequal I and Q gain and a tone glitch. Every ADC word is compared with the model
     -
   * - ``plant_overrange_adc``
     - sixteen plants whose coupling is turned by half a turn, so they double their tones, with every tone in phase and ``HEADROOM`` 1 in ADC mode. The plants' output saturates, sets the over-range bits and flags every window
     -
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
   * - ``pps_first_cycle``
     - a pulse from cycle 0, already high when PPS is enabled by a write in cycle 0, which is not a pulse, the reset values of the PPS page, rejected PPS writes (settings while enabled, low bits of T, ARM with DISARM, a read-only register), unmapped page addresses, and a counter clear
     - S1
   * - ``pps_runts``
     - two runts, each counted in its first low cycle and followed by a miss with the lock kept, and a start armed before a runt that the next pulse of valid width takes
     - R4
   * - ``pps_width_edges``
     - a pulse one cycle shorter than W (a runt) and one of exactly W (qualified), a pulse that begins before the load and would be decided after it (dropped, not counted), a pulse being measured when PPS is disabled (dropped) whose remainder at the re-enable is no pulse, and W = 0 with one-cycle pulses
     - R4
   * - ``pps_early_outside``
     - a pulse 100 cycles early and one in the middle of a period, both counted as outside, then a pulse 40 cycles early (inside the tolerance) and a start taken by a later pulse, with ``PPS_CAPTURE_LO`` read after each qualified pulse
     - R4
   * - ``pps_missing_pulse``
     - one missing pulse, after which the window moves on by one period and the next pulse qualifies and takes a start armed before the miss
     - R4
   * - ``pps_jitter``
     - a train with up to 15 cycles of jitter (60 counter units against a tolerance of 200), every pulse qualifying before and after the load
     - R4
   * - ``pps_reacquire``
     - a miss limit of 2. Two misses return the qualifier to acquiring, an off-grid train then locks it and takes the armed start
     - R4
   * - ``pps_load_far_back``
     - a first PPS start that loads the counter near 2^63, then a second one, taken while windows run, that loads it to 16. The pulses after each load qualify, and rejected ``PPS_LOAD_LO`` writes (low bits set, or while armed) leave T unchanged
     - S5
   * - ``pps_period_at_load``
     - an armed start taken by a pulse, PPS disabled by a write completing in the cycle after the decision and ``PPS_PERIOD`` rewritten by one completing in the cycle before the load. The load and the PPS start still happen, and after PPS is enabled again the next pulse qualifies while acquiring and locks the qualifier
     -
   * - ``pps_start_parity``
     - PPS starts while windows run. The first load changes C mod 8 while a finished window is still in the loop, the second changes only the parity while a completed window's flags are open. Every window in flight is discarded and counted in ``ABORTS``, the open window carries the reconfiguration flag, and no frame mixes the two phases
     - S2
   * - ``pps_swap_n_start``
     - a swap, a new N and a PPS start in one window while windows run, the change landing at the PPS start with one epoch increment, then a swap committed after a second load, too late for its PPS start, landing at the next boundary
     -
   * - ``pps_reset_armed``
     - a reset while windows run and a PPS start is armed, after which the replayed run arms again and equals a run from power-up
     -
   * - ``pps_requests_meet``
     - the PPS rows of the requests that meet: a STOP that cancels an armed start, an ARM and a DISARM in the deciding cycle, an armed start kept while PPS is disabled, a ``DELAY`` write while armed and idle, a commit whose staging pass spans the load and lands at the PPS start, a pulse between the load and the PPS start (outside), and a STOP before the PPS start, whose window then ends at its first boundary
     - S5
   * - ``pps_two_chips``
     - the case of ``make pps-two-chips`` on one chip: lock, arm and a PPS start while windows run, with a load that changes C mod 8, a tolerance of 0 and two later pulses that qualify
     - R7
   * - ``pps_two_chips_track``
     - the loop-on case of ``make pps-two-chips`` on one chip: two tones moved by the loop in digital loopback, and a PPS start whose counter load comes while a tracking change is in flight, which lands at the PPS start
     -
   * - ``pps_exact_period_w1``, ``pps_exact_period_w40``
     - at ``PPS_WIDTH`` 1 and 40, a PPS start from idle at a tolerance of 0 with pulses exactly one period apart, then a second start while windows run at a tolerance of 8 with pulses moved by up to one cycle, which gives errors of +4 counter units before the load and -8, +8 and -4 after it. Every pulse after each load qualifies, and ``PPS_CAPTURE_LO`` shows the start pulse on the old scale and the later pulses on the new one. Two of the four loads of the pair change C mod 8
     - A5
   * - ``pps_dc_tracking``
     - two PPS starts while windows run in ADC mode, with a DC offset, noise and DC removal tracking at shift 10. The first load changes C mod 8 and the second does not, so the skipped DC update is that of a one-cycle and of a two-cycle channel sample. The shift is slow enough that ten frames after the loads change when the update is not skipped. The estimate is frozen at the end and read
     -
   * - ``pps_clip_before_load``
     - every tone at word 0 in phase with ``HEADROOM`` 0, so synthesis clips at every index while windows run into a PPS start whose load changes C mod 8. The events whose decision cycle comes before the load are counted. The event of index m0 - 18 loses its decision cycle to the one-cycle channel sample, and the later ones, with the bank's old samples after the load, are not counted. The windows of the PPS start clip again and are counted until a stop, so the clip counters read after the run are exact
     -
   * - ``sweep_r6_1024``
     - a sweep of eight steps and a return at 1,024 tones, N = 1,024 and K = 1. Every step lands on the next window start while the host writes the shadow bank every 2 cycles, ``SWEEP_STATUS``, ``EPOCH`` and ``ERROR`` are read in every window, and the written bank is then swapped in. Run on the product build
     - R6
   * - ``sweep_k3_hold``
     - K = 3 with a negative step. Each step is staged right after the previous landing and held to its third window start, the sweep holds its last step, the host writes the shadow bank and reads the active bank between passes, and a headroom write lands with the last step under one epoch increment
     - R6
   * - ``sweep_return``
     - K = 2 with the return action, whose last step restores the table words with sweep index 0 and ends the sweep
     -
   * - ``sweep_wrap``
     - table words near and above N with offsets that carry them past N, then a second sweep whose offset takes every word below zero
     -
   * - ``sweep_stop_staging``
     - a sweep STOP and later an engine stop, each in the middle of a step's staging pass. The step never lands, the tones keep the last landed step, and the next start from idle lands nothing
     -
   * - ``sweep_stop_armed``
     - a sweep STOP in the cycle that arms a step, which then lands as an ordinary change while a commit is rejected, and a STOP one cycle before arming, which abandons the step
     - R6
   * - ``sweep_commit_rejected``
     - ``COMMIT``, GO, ``SWEEP_K``, ``SWEEP_COUNT``, ``SWEEP_CONTROL`` and ``SWEEP_STATUS`` requests during a sweep with their error bits and rule order, accepted ``N_NEXT``, sweep register and shadow-bank writes, a rejected active-bank write, and a commit after the sweep that lands with sweep index 0
     -
   * - ``sweep_restart``
     - a restart that is the K-th start after a landing lands the armed step on time, and a restart before the next step is armed makes it land one start late and sets the late flag until the next GO
     - R6
   * - ``sweep_corners``
     - with K = 2 a restart right after a landing reaches the count before the staging pass completes, so the step is armed at completion and lands at a second restart. A step armed before an engine stop does not land at the stop boundary, keeps ``COMMIT`` and GO rejected while idle, and lands at the next start from idle
     - R6
   * - ``sweep_random_mix``
     - two sweeps with steps, K and end actions drawn from a fixed seed, mixed with restarts, settings writes while running, shadow-bank writes, rejected commits and GOs, an engine stop and a start, with ``SWEEP_STATUS``, ``EPOCH`` and ``STATUS`` read throughout
     -
   * - ``sweep_n_shortened``
     - a sweep of one step of +2,500 at N = 3,000 with the hold action, a commit that shortens N to 1,024, and a second sweep of one step of -100 whose GO comes while the first step, reduced for the old N, is not below the new one. No assertion fires, and ``SWEEP_STATUS``, ``EPOCH`` and ``N_ACTIVE`` are read after each landing
     -
   * - ``settings_headroom_running``
     - ``HEADROOM`` written while windows run. Each write lands at the first start it is decided for with a new epoch, writes join pending settings until the start's channel sample, a write in either cycle of that channel sample waits for the next start, and a write while stopping lands at the next start from idle. Both windows around each landing are flagged
     -
   * - ``settings_select_running``
     - the input select switched from loopback to ADC, SUM and back while windows run, with the ADC path aligned at D = 44, and an overload in a loopback window (not captured) and in a SUM window (flagged)
     -
   * - ``settings_dc_running``
     - DC enable, freeze, shift and disable written while windows run in ADC mode with the estimate read while frozen, then writes while idle after a stop, which apply from the next channel sample without a new epoch
     -
   * - ``settings_idle_edge``
     - a front-end write in the last channel sample of stopping is held until the next start, one in the first idle channel sample applies at once, and the DC estimate frozen by a second idle write is read back and used by the next windows
     -
   * - ``settings_iq_running``
     - I/Q gain and phase written in one window land together, then the enable, then writes in both cycles of a start's channel sample, in ADC mode at D = 60
     -
   * - ``monitor_glitch_substitute``
     - ADC mode with noise and tone glitches on four tones, the monitor enabled with substitution. Flagged records carry the glitch and substituted bits and the tone's means, and ``GLITCHES`` is read, cleared and read again
     -
   * - ``monitor_glitch_flag_only``
     - the same glitches with substitution off, so flagged records keep their values and carry the glitch bit alone, and ``GLITCHES`` is read
     -
   * - ``monitor_level_shift``
     - a lasting level shift on tone 20 (the same glitch at the start of 14 consecutive windows) with R = 3. The tone is flagged and substituted twice, restarts with the glitch and warm-up bits, warms up and then passes the shifted values unflagged, and the end of the shift restarts it again
     - S3
   * - ``monitor_epoch_drop``
     - a restart while a stall holds the last frame of epoch 1 in the FIFO, so the first frame of epoch 2 is dropped and ``DROPS`` reads 1. Every tone must warm up again at the next frame
     - S4
   * - ``monitor_reset_mid_traffic``
     - a reset pulse in the middle of a frame with the monitor enabled, the monitor registers read in the first cycle after power-up and after the reset (``MON_CONTROL`` reads zero again), and a tone glitch in the run after the reset
     -
   * - ``monitor_registers``
     - the monitor page from cycle 0: reset values, ``MON_SETTINGS`` with k = 0 or W = 0 rejected with ``VALUE_REJECTED`` and left unchanged, undefined bits ignored, unmapped and misaligned offsets of the page rejected with ``ADDRESS``, a ``GLITCHES`` clear, and the monitor disabled for two frames in digital loopback and enabled again, after which every tone warms up
     -
   * - ``monitor_settings_flowing``
     - monitor settings written while frames flow under 50% random ``tready``, in a frame's records, one cycle before and in the cycle of a first record, and during a long stall. ``case-monitor_settings_flowing`` checks what the model knows, and ``make monitor-switch`` checks that each write reaches exactly the first frame whose first record leaves the result buffer after it
     -
   * - ``track_registers``
     - the tracking page and the per-tone region from reset: reset values, fields, every rejection and its order, the loop turned on as a held setting, HOLD, the return to OFF as a pending change with its staging pass, and a sweep and the loop keeping each other out
     -
   * - ``track_step_converge``
     - closed loop through four plants in ADC mode whose resonances step by three to four bins, and the loop moves each tone a bin per landing into its resonance's bin
     -
   * - ``track_ramp_follow``
     - two plants ramping by four and three bins over 30,000 and 24,000 cycles, and the generator prints the worst distance between tone and resonance once the loop has settled and stops above 1.25 bins
     -
   * - ``track_rest_between_bins``
     - two plants at rest halfway between bins, with noise, and no tracking landing for either tone over 52 windows after settling
     -
   * - ``track_bound_step``
     - open loop in digital loopback with eta set to read a large detuning: steps of the maximum step, the bound of 3 bins reached and counted in ``TRACK_BOUND_HITS``
     -
   * - ``track_sweep_rejects``
     - sweep GO while the loop moves tones and a mode write while a sweep runs, both rejected, and the loop turned on after a sweep
     -
   * - ``track_commit_cancel``
     - N = 1,024 and D = 255: commits while a pass runs, while a landing is armed for a start within three channel samples of the commit (it lands) and for a later start (it never lands), with every record's offset compared, and ``TRACK_STATUS`` bit 1 read on both sides of a request, of the drain that takes a landing window and of a cancel
     -
   * - ``track_restart_pps``
     - a restart and a PPS start, each inside the first window after a tracking landing, whose discarded windows end the lockout, and the loop moves the tones again after each
     -
   * - ``track_outlier_glitch``
     - a resonance step beyond the outlier limit, re-acquired after the run count, and one tone glitch beyond it that moves nothing, and ``TRACK_OUTLIERS`` and ``TRACK_REACQUIRES`` read
     -
   * - ``track_overload_clip``
     - an ADC overload and four windows of synthesis clips during resonance steps, and the flagged windows hold the loop
     -
   * - ``track_swap_new_n``
     - a swap with a new N of 1,040 while tones are tracked, and the landing clears the loop and the tones run on the new bank's words
     -
   * - ``track_mode_cycle``
     - OFF to RUN to HOLD to RUN to OFF while frames flow under 60% random ``tready``, and the record format switches at the epoch boundaries and the tones return to their table words
     -
   * - ``track_off_idle``
     - the loop setting while idle: RUN and then OFF before any window runs with the loop on leave nothing pending, ``TRACK_STATUS`` shows the loop on from the start that turns it on and still after a stop, OFF after that stop is the return to OFF, and so is OFF written after a start from idle before its first window
     -
   * - ``track_settings_landing``
     - settings landing at the same start as a tracking landing, with one epoch increment
     -
   * - ``track_reset_mid``
     - reset while a tracking pass runs, and reads of the tracking page and the per-tone region from the first cycle after it
     -
   * - ``track_param_writes``
     - loop enables, the maximum step, the gain and HOLD written just before and in the first cycle of a drain's busy span, each applying to the drain the write rules give
     -
   * - ``track_readback``
     - p_t, a_t and f_t read before, in the first cycle of, and inside a drain's busy span and inside the pass that follows, so that reads wait for the span
     -
   * - ``track_monitor_retune``
     - the monitor on with k = 5 and substitution while tones are retuned and two other tones glitch, and glitch flags, re-seeds and ``GLITCHES`` as the model says
     -
   * - ``track_output_1024``
     - the output path target in record format 1 at 1,024 tones, N = 1,024, D = 255 and 50% random ``tready``, with no frame lost and every last beat within 3,000 cycles of the window end
     -
   * - ``track_closed_1024``
     - a short closed loop at 1,024 tones through two plants stepping by two bins, each tracking pass completing after the next window start
     -
   * - ``track_commit_at_request``
     - a commit completing in the cycle t_r of a tracking request, so the pass never starts and the commit's landing clears the loop
     -
   * - ``track_commit_at_landing``
     - a commit completing in the first cycle of a tracking landing's start, so the change still lands and the loop learns of it from the count
     -
   * - ``track_commit_at_take``
     - a commit completing in the first cycle of the drain that lands a tracking change, with a_t read after it
     -
   * - ``track_return_at_request``
     - the return to OFF written in the cycle t_r of a tracking request, with ``TRACK_STATUS`` and a_t read just after it
     -
   * - ``track_load_in_pass``
     - a PPS start whose counter load falls inside a tracking pass, and the change landing at the PPS start
     -
   * - ``track_load_in_drain``
     - a PPS start whose counter load discards a landing window while the drain before it runs, so the window waits for that drain and then ends the lockout
     -
   * - ``track_stop_landing``
     - a stop at the boundary where a tracking change was due, and the change landing at the next start from idle
     -
   * - ``track_return_settings``
     - a held headroom write and the return to OFF landing at one start, with one epoch increment
     -
   * - ``capture_events_single``
     - EVENTS mode in ADC mode: single pulses of -1 to -2.5 bins on six tones, each sent as one event after warm-up, with the other tones quiet and no window frame sent
     -
   * - ``capture_both_monitor``
     - BOTH mode with the monitor at k = 5 and substitution: pulse records pass unchanged in the window frames and re-seed their tones, tone glitches on two other tones are flagged and substituted, and every window sends its window frame and then its event frame. With the monitor's pulse gate off the model predicts 8 glitch flags and 8 substitutions on pulse records, and the generator refuses the case when it predicts none
     - P4
   * - ``capture_track_rest``
     - the loop in RUN with two tones at rest and pulses of -2.5 and -3 bins, with an outlier limit of half a bin and a run count of 2. With the loop's pulse gate the pulses give no outlier, re-acquisition or tracking landing. The generator runs the model again with that gate off (``pulse_gate_checks``), which predicts 18 outliers, 9 re-acquisitions and 5 tracking landings, and refuses the case when it predicts none beyond the gated run
     -
   * - ``capture_across_landing_1024``
     - at 1,024 tones, N = 1,024 and D = 255 a move lands at the third start after its decided window, so a pulse on the moved tone triggers in the window between, runs across the landing, skips its retuned records and sends an event with the retuned bit. The case requires one with ``retuned_events_min``
     -
   * - ``capture_track_d184_1024``
     - at 1,024 tones, N = 1,024 and D = 184 with capture on in BOTH mode and the loop in RUN, every move lands two starts after its decided window, the last D at which it does, while pulses on two other tones are sent as events
     - P2
   * - ``capture_shower_early``, ``capture_shower_mid``, ``capture_shower_late``
     - two showers of pulses on 12 tones at one arrival early, in the middle and late in a window, the first with the veto off (coincident events sent) and the second with the veto on (events vetoed and counted), and a lone pulse between them that is not coincident. In the late case the triggers of each shower split between two windows, neither of which alone exceeds C = 9
     - P3
   * - ``capture_emax_lost``
     - 22 tones end the same pulse in one window, so the events beyond E_max = 16 in tone order are lost and counted in the frame and in ``CAPTURE_LOST``
     -
   * - ``capture_stall_drops``
     - BOTH and then EVENTS mode with pulse trains on 22 tones, under 70% random ``tready`` held low for one, two and three window periods at different phases. Window frames and an event frame are dropped whole and counted, and every frame sent is exact
     - P1
   * - ``capture_stall_empty_events``
     - EVENTS mode with most event frames empty (three beats), under 70% random ``tready`` held low for seven window periods and then for three and seven window periods from the cycle in which the last beat of an empty event frame waits in the output register. The next event frame passes whole into the output queue and the one after it starts, so three frames lie between header and ``tlast``. Event frames are dropped whole and counted in ``CAPTURE_DROPS``, and every frame sent is exact
     -
   * - ``capture_stall_empty_both``
     - BOTH mode with most event frames empty (three beats), under 70% random ``tready`` held low for four window periods and then for 1.7 and four window periods from the cycle in which the last beat of a window frame waits in the output register. Its event frame passes whole into the output queue and the next window frame starts, so three frames lie between header and ``tlast``. Frames of both kinds are dropped whole and counted in ``DROPS`` and ``CAPTURE_DROPS``, and every frame sent is exact
     -
   * - ``capture_epoch_events_dropped``
     - BOTH mode with pulses on 16 tones and ``tready`` low for ten window periods, while two headroom writes start epoch 2 at window 7 and epoch 3 at window 12. The event banks fill, so every frame of epoch 2 of either kind is dropped whole and counted in ``DROPS`` and ``CAPTURE_DROPS``, which the checker can only judge from ``kinds.txt``. The generator refuses the case unless every event frame of epoch 2 is dropped for certain
     -
   * - ``capture_step_truncate``
     - a lasting step of the resonance by 1.5 bins down with a maximum length of 6: the pulse is cut and counted, the tone warms up on the new level and triggers no more
     -
   * - ``capture_holdoff_zero``
     - a hold-off of zero: a pulse ends below T_t >> R and its tone goes straight back to IDLE, so a short second pulse two windows later triggers and is sent as its own event. The generator requires both triggers, and with a hold-off of 4 the second pulse would not trigger
     -
   * - ``capture_epoch_abort``
     - long pulses in progress at a settings landing, a restart and a PPS start, each counted in ``CAPTURE_ABORTED`` without an event, and the tones warm up again
     -
   * - ``capture_output_switch``
     - the output select switched from WINDOWS to BOTH to EVENTS to WINDOWS and capture turned OFF while frames flow under 60% random ``tready``. Each write lands at a start with a new epoch, ``CAPTURE_STATUS`` follows it, the window frames of the EVENTS epoch are suppressed without counting in ``DROPS``, and the pulses in progress at each landing are aborted
     -
   * - ``capture_flagged``
     - over-range from ADC overloads inside pulses sets the events' flagged bit without ending them. Headroom 0 written while a pulse runs lands with a new epoch and clips, and the pulse is aborted, because a clip flag always comes with the epoch of a settings landing
     -
   * - ``capture_rejects``
     - the capture page and region from reset: reset values, L = 1, OFF with BOTH or EVENTS, output select 3 and G_b = 13 rejected and left unchanged, L = 2 and G_b = 12 accepted, the region at its first and last tone, one tone past it and at its end, writes of words 2 and 3, unmapped and misaligned offsets, and region accesses in the first cycle of, inside and just after a drain's busy span, each within T/2 + 32 cycles
     - P3, P5
   * - ``capture_settings_running``
     - per-tone writes whose access starts one cycle before and in the first cycle of a drain's busy span, polarity, maximum length and coincidence writes completing in the cycle before and in the first cycle of a drain, each applying to the drain that the write rules give. The maximum length of 3 is written while one pulse has already run 5 records, which the next record then cuts
     -
   * - ``capture_reset_mid``
     - a reset while a pulse runs and frames of both kinds flow, with the capture page, the region and a capture counter read from the first cycle after power-up and after the reset
     -
   * - ``output_latency_both_1024``
     - the output-path target in BOTH mode: 1,024 tones, N = 1,024, D = 255, 50% random ``tready`` and about 60 events a window from the noise on 342 tones. No frame of either kind is lost and every window frame's last beat comes within 3,000 cycles, and the run prints the event frames' worst figure
     - R8
   * - ``capture_events_1024``
     - EVENTS mode at 1,024 tones through six plants, with two events in one window in tone order
     -
   * - ``square_loopback``
     - SQUARE mode written while idle, which applies at once and reads back in ``EXCITATION`` and ``EXCITATION_STATUS``, and eight frames at N = 1,024 in digital loopback from a tone set free of square-mode pair collisions
     -
   * - ``square_adc_noise``
     - SQUARE mode in ADC mode through an 80-sample converter delay with unequal I and Q gain and 4 LSB of noise, D = 53
     -
   * - ``square_switch_ready``
     - SINE to SQUARE to SINE and back to SQUARE under 50% random ``tready``. Each write is held, shows in ``EXCITATION_STATUS`` bit 1 and ``STATUS`` bit 9, and lands at a start with a new epoch. A write that completes in channel sample s - 4 lands at s, and one in s - 3 waits a window
     -
   * - ``square_switch_capture``
     - the same switches with capture on in BOTH mode, in ADC mode with noise and a resonator on tone 4 under 60% random ``tready``. The pulse in a SINE window gives an event, and the one in a SQUARE window, where the SINE calibration no longer fits, gives none
     -
   * - ``square_pair_33``
     - a (3, 3) pair in SQUARE mode at N = 65,520, tone 1 sitting N/3 above tone 0, whose fixed pickup the frames carry as the model predicts. The generator prints the pickup of each tone (I about -135,000 and Q about +38,000 on tone 0) over two windows, the second of them clean
     -
   * - ``square_held_idle``
     - ``EXCITATION`` written while idle with a ``HEADROOM`` write held through a stop. The mode is held with it and both land at the next start from idle with one new epoch
     -
   * - ``square_track_writes``
     - ``EXCITATION`` refused with ``TRACK_MODE`` RUN and HOLD and while the return to OFF is pending, and accepted with the loop off, and ``TRACK_MODE`` RUN and HOLD refused while an excitation write is held. ``SEARCH_CONTROL.GO`` is refused with ``TRACK_MODE`` RUN and HOLD and while the return to OFF is pending
     -
   * - ``plan_commits``
     - reset values of the plan registers, commits with PLAN alone, SWAP alone (which keeps the plan), NEW_N with PLAN and all three bits with the plan off, ``PLAN_NEXT_SEED`` written while a change is pending, a second commit refused and ``COMMIT`` with no bit
     -
   * - ``plan_track_cancel``
     - a commit with PLAN alone while a tracking change is in flight. It cancels the change, and the plan's landing clears the loop, which then moves the tones again
     -
   * - ``plan_sweep_track_dither``
     - a plan in force from the first landing through a sweep of two steps with the return and through two tracking passes, each of which stages every tone with its dither, and ``SEARCH_CONTROL.GO`` refused during the sweep and with the loop in RUN
     -
   * - ``crest_registers``
     - reads that complete in a report cycle (the previous window's values) and in the next cycle (the new ones), the peak limit, ``CREST_OVERS`` and the sticky OVER bit, writes completing in a report cycle that take effect together with the report (a counter clear reads 1, an OVER clear leaves it set, a sticky maximum clear leaves the report's peak, and a raised limit is not yet compared), the sticky maximum and ``CREST_WINDOWS`` cleared in other cycles, and the counter cleared in the cycle before a report cycle
     -
   * - ``crest_load_before_report``
     - a PPS counter load in the cycle before a window's report cycle, on the first cycle of a channel sample. The window is not reported, and the PPS start's window is reported next with timestamp T0 + 512
     -
   * - ``crest_load_in_report``
     - a PPS counter load in a window's report cycle, which the load shortens to one cycle. The window is reported
     -
   * - ``crest_load_after_report``
     - a PPS counter load in the cycle after a window's report cycle. The window stays reported
     -
   * - ``crest_longest_1024``
     - the meter at N = 65,534 with 1,024 tones at amplitude shift 0 and headroom 0, a full-scale composite whose channel sums and DAC samples saturate, with a power above 2^48 read from the first cycle in which the report reads back. It runs at 1,024 tones, because at 64 tones the four tones of a channel add to at most about 17,400 in magnitude, too little for that power
     -
   * - ``search_go_running``
     - GO, ``COMMIT``, ``SWEEP_CONTROL.GO``, ``TRACK_MODE`` and ``EXCITATION`` refused while a search of two candidates runs, GO also after the last candidate's landing and between the last report and the best's landing, and a ``HEADROOM`` landing at a candidate's landing start with one new epoch
     -
   * - ``search_stop_points``
     - STOP while the second candidate's pass runs, in the second candidate's measured window, and between the last report and the best's landing, with the candidates that still land and the reports that are not ranked
     -
   * - ``search_stop_report_edges``
     - STOP completing in the last candidate's report cycle, whose report is then not ranked and commits nothing, and STOP completing in the cycle after the report cycle, when the report is ranked and the best, whose pass has started, still lands
     -
   * - ``search_stop_last``
     - STOP in the last candidate's measured window with no pass pending. The search ends in the next cycle with the best so far, stages nothing more, and the plan in force stays the last candidate's
     -
   * - ``search_best_rejected``
     - a ``COMMIT`` refused in the cycle after the last candidate's report cycle, in which the search starts the best's staging pass. The best still lands, and the case runs in ``make formal-sva`` so that the rejected-write checker sees that cycle
     -
   * - ``search_base_seeds``
     - GO refused with b = 0, with b = 0xFFFFFFFF and M = 2, with both bits, while idle and while a change is pending, bad counts and a zero seed refused, and searches from b = 0xFFFFFFFF (M = 1) and b = 0xFFFFFFFE (M = 2) run to the end
     -
   * - ``search_restart_stop``
     - a restart in mid-search that aborts the meter's window and lands the staged candidate at its start, and an engine stop in mid-search whose running window is still reported and whose staged candidate lands at the next start from idle
     -
   * - ``search_pps_load``
     - a PPS counter load in mid-search between a window's finish and its report. Neither that window nor the one running is reported, and the staged candidate lands at the PPS start, whose window reports timestamp T0 + 512
     -
   * - ``search_reset_mid``
     - a reset in mid-search in SQUARE mode with a plan in force, with the crest page read and ``EXCITATION`` written from the first cycle after power-up and after the reset
     -
   * - ``search_saturate_1024``
     - a search of eight candidates at 1,024 tones at a headroom at which some candidates saturate a channel sum. A saturating candidate with a lower peak loses to one that does not saturate, and the best lands after the last report
     -

Every ``GLITCHES`` read in these cases is checked against the model, which counts one event for every flagged record of every frame that reaches the monitor. A dropped frame never reaches it. The model leaves a read unchecked when it falls within 100 cycles of the span in which a frame with glitches may pass the monitor. Monitor settings must be written where the model knows which frame they start at, and the generator stops when a write falls inside the span in which a frame's first record may enter the monitor, unless the write is marked as observed (below).

Monitor settings while frames flow
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make monitor-switch`` runs ``monitor_settings_flowing`` and then judges its records with ``dv/model/check_monitor_switch.py``. A write of ``MON_CONTROL`` or ``MON_SETTINGS`` that carries ``"from_frame": "observed"`` in its case may complete while frames flow. The model cannot know the frame it reaches, so from the first frame that such a write may reach, the generator writes the frames with an ``x`` for every digit that the monitor's settings or state decide: the CRC, bits 4 to 7 of every usable record's flag byte, and I and Q of every usable record when a setting the frame may use substitutes. The in-simulation check therefore compares the header, the trailer, the sequence, bits 0 to 3 of every flag byte, the unusable records, and I and Q while substitution is off.

To find the frame that each write reaches, ``tb_top`` probes the record stream from the result buffer into the monitor (``demod_rec`` inside ``tbx_top``) and logs the cycle, sequence number and epoch of each frame's first record and the cycle and record count of its last one in ``records.txt``. It also logs every write as it completes (the cycle in which ``psel``, ``penable`` and ``pready`` are high) in ``writes.txt``. Only the timing comes from the probe, and every expected value comes from the model. A netlist run has no such stream, so it must define ``TB_NO_RECORD_PROBE``.

After the run the checker runs the model without its monitor to get every window's records as they leave the demodulators. It then walks the frames that entered the monitor in order and keeps every switch sequence that explains them, in which each frame equals, record for record, the monitor's output under one setting, and each write once applied stays applied for every later frame, with the tone state that evolved under it. A write can only be placed at a frame still in the monitor when the write completes. The run fails when any of the following holds:

#. The probe never fired, no frame was received, or a received frame never entered the monitor.
#. A frame that entered the monitor was not received, other than the last ones of the run.
#. The log of monitor writes differs from the case's transfers, or a header, trailer or CRC differs from the model.
#. No switch sequence explains every frame. The report names the first such frame, how many records differ under each setting, and the tones that follow each setting when the frame mixes two.
#. For an observed write, the switch sequences that remain place it at more than one frame, or at any frame other than the first whose first record leaves the result buffer in cycle c + 1 or later, where c is the cycle in which the write completes.
#. No observed write completes while a frame's records leave the result buffer, or none completes inside an output stall of 1,000 cycles or more.

A write that the case places outside every entry span is held to the frame the rule gives, and a write that leaves the settings unchanged is reported and not judged. The model's tests in ``dv/model/tests/test_monitor.py`` feed the checker frame streams that switch one frame late, one frame early, mix two settings within a frame, return to the old settings, or switch where no frame can show it, and every one of them must be refused.

.. list-table:: Writes of ``monitor_settings_flowing``
   :header-rows: 1

   * - Write
     - Settings after it
     - Where it completes
     - First frame
   * - ``MON_SETTINGS`` 0x03030311
     - k = 1, s_m = 1, s_v = 3, W = 3, R = 3, substitution on
     - 30 cycles after frame 6's first record
     - 7
   * - ``MON_CONTROL`` 1
     - substitution off
     - the cycle before frame 9's first record
     - 9
   * - ``MON_SETTINGS`` 0x02050133
     - k = 3, s_m = 3, s_v = 1, W = 5, R = 2
     - the cycle of frame 11's first record
     - 12
   * - ``MON_SETTINGS`` 0x02050403
     - s_m = 0, s_v = 4 (shifts alone)
     - 10 cycles after frame 13's first record
     - 14
   * - ``MON_SETTINGS`` 0x04020202, then ``MON_CONTROL`` 3
     - k = 2, s_m = 2, s_v = 2, W = 2, R = 4, substitution on
     - both inside the stall from cycle 33,000 to 41,000, which drops frames 16 and 17
     - 18
   * - ``MON_SETTINGS`` 0x02060201
     - k = 1, W = 6, R = 2
     - in the second to last record of frame 22
     - 23
   * - ``MON_CONTROL`` 0, later 3
     - disabled, then enabled with substitution
     - between frames
     - 24, 26

The settings before the run are k = 2, s_m = 2, s_v = 2, W = 3 and R = 3 with substitution, and ``tready`` is high on a random 50% of cycles outside the stall. Noise of 4 LSB on the converter and repeated tone glitches on tones 10, 41 and 57 make every change show in the records. The last column is the frame that the rule gives and the run shows. In the run only that one switch sequence explains the 28 frames received.

Unit testbenches
----------------

A unit testbench drives one unit, or a short chain of units, on its own ports. You run one with ``make unit-<name>``, which first runs ``dv/unit/<name>/gen_vectors.py`` to write the stimulus and the expected values into ``build/unit/<name>``, and then the simulator on ``dv/unit/<name>/files.f`` with the top module ``tb_<name>`` and ``+vectors`` pointing to that folder. A run prints its progress and ends with ``PASS tb_<name>``, or stops with a fatal error that names the first fault. The testbenches share two pieces in ``dv/unit/``. ``tb_unit_pkg.sv`` takes the vector folder from ``+vectors`` and opens the vector files, and a missing folder or file stops the run. ``tb_watchdog.sv`` stops a run that passes the testbench's cycle limit with an ``ERROR`` line that gives the state of the run. The unit file lists do not define ``TBX_SMALL``, so a testbench built on ``CFG_BUILD`` runs the 1,024-tone configuration. The tone testbench is fixed at 64 tones, and the output-path and register testbenches run both builds side by side on one clock.

The generators in the table below do not call ``dv/model``, except that the crest meter's takes its window arithmetic from ``tbx_model/crest.py`` and the output path's its event frames from ``tbx_model/capture.py``. Each holds its own model of the datapath sections that its unit implements, and the analysis and synthesis generators read the prototype from ``dv/model/prototype.txt``. The register testbench has no generator and computes its expected values itself.

.. list-table:: Unit testbenches
   :header-rows: 1

   * - Target
     - Units driven
     - Reference
     - Checks
     - Length of a run
   * - ``unit-tone``
     - ``tbx_tone`` at 64 tones, a separate ``tbx_cordic``, and ``tbx_table`` with its staging pass and ``tbx_time``, each on its own reset
     - the generator's model of the phase accumulator, CORDIC and reference delay, and the testbench's own models of the staging pass and of tracking landings
     - all CORDIC angles, then in each cycle the lane values, the CORDIC input angle of each lane and the reference signs and sideband, across a tracking landing that keeps N and in SINE and SQUARE mode across mode switches; then every word, loop request and completion cycle of tracking, sweep and commit passes, each with a random plan, and commits and cancels that abandon tracking passes; then the epoch, N, first-of-epoch, tracking tags, loop state and landing pulses of every window start around tracking landings, commits, the return to OFF, settings landings, a stop, a restart and three PPS starts
     - 65,536 angles, then 153,538 cycles, 4,443 cycles of staging passes and 76,398 cycles of window starts
   * - ``unit-crest``
     - ``tbx_crest``
     - the per-window arithmetic of ``tbx_model/crest.py`` over the generator's own windows, markers and loads
     - the cycle of every report and its timestamp, peak, power and both saturation counts, held until the next report, and no report from an aborted window, a window cut by a load or a reset, or while in reset
     - 184,141 cycles in eight segments, 21 reports, one window of N = 65,534
   * - ``unit-synth``
     - ``tbx_csum`` and ``tbx_synth`` at 1,024 tones, and ``tbx_fft16`` at 16-bit and 18-bit inputs
     - the generator's model of the channel sum, transform and synthesis bank, and ``numpy.fft`` within a tolerance
     - channel sums, csum and synth clip flags and events, each DAC and loopback word, transform outputs, and the prototype's response
     - 344 generator indices, a 743-cycle run with two counter loads, and 200 transforms at each width
   * - ``unit-anly``
     - ``tbx_adcfe`` and ``tbx_anly``
     - the generator's model of the front end, transform and analysis bank
     - the 16 channel outputs, over-range flag and event, the DC estimate, and flatness over ±84 MHz
     - six segments from reset, 2,502 cycles and 1,095 outputs
   * - ``unit-demod``
     - ``tbx_demod`` at 1,024 tones
     - the generator's model of demodulation, window sequencing, descriptors, window flags and frames, and of the drain and discard hand-over to the tracking loop
     - each record of each frame (header, I, Q, flags, offset, first and last), each drained pair with its window fields, the cycles of each drain, its announcement and its offer, each discarded window's tag and cycle, and the drop, abort and saturation events
     - 102,732 demodulator indices (205,669 cycles), 33 windows, 31 frames and 16 discards
   * - ``unit-pkt``
     - ``tbx_qmon``, disabled, in front of ``tbx_pkt``, both builds
     - frames packed with Python's ``struct`` and ``zlib.crc32``
     - the stream beat by beat, the take handshake, records through the monitor, whole-frame drops and latency
     - 32 frames at 64 tones and 24 at 1,024, 45,024 cycles
   * - ``unit-regs``
     - ``tbx_regs`` and ``tbx_time``, both builds
     - values computed in the testbench from the interface chapter
     - register accesses and error bits, counters, table, staging, markers, descriptors, time base, settings landings and sweep
     - 140,296 cycles
   * - ``unit-frames``
     - the top-level testbench's sink and frame checker, at 64 tones, with no RTL
     - frames of both record formats packed with Python's ``struct`` and ``zlib.crc32``
     - six clean frames in turn of both formats, seven frames with one fault each that the checker must count exactly (an offset, the CRC, the pad byte, an offset beyond 1,023 bins, bit 7 in format 0, a tone's window flag, the wrong format), and a format 1 frame cut at the format 0 length that the sink must fault
     - 15 frames at 60% random ``tready``

Tone
~~~~

After the CORDIC sweep the testbench stages two tone sets, lands N = 1,024 and then N = 1,040, restarts 333 channel samples into a window and stops. It then writes the shortest and the longest reference delay (28 and 255) while idle, starts and stops windows after each, and ends with a whole window at N = 65,520 in which four tones are enabled. Finish, start and abort markers and both clip inputs are random, so the sideband carries all four bits. The angles are read from inside the lanes. A tone's reference signs are compared only once its first window has started. The sideband is not compared for generator indices from 7 before to 1 after the reset or a delay write, and the whole reference word is not compared in the 2 channel samples after a delay write, because where the cut falls depends on the write latency of the delay line. The counter is never loaded, and there is no reset in mid-traffic.

The run then sets SQUARE mode while idle and lands a new tone set at N = 1,024 in it. It switches back to SINE at a start, to SQUARE at the next start, to SINE and SQUARE again inside a window (one channel sample in SINE), to SQUARE at a landing of N = 1,040, to SINE at the next boundary and to SQUARE at a restart 400 channel samples later, and to SINE and SQUARE on consecutive channel samples while idle. Every lane value and reference sign of both modes is compared, the signs of disabled tones included. Each staging pass of the table's own test takes a random plan, two thirds of them enabled and a quarter with seeds 1 to 3, and every staged offset is compared with (o + d_t) mod 2^16. The plan input is random in every cycle but the pass's start.

Synthesis
~~~~~~~~~

The lane values run through stretches of random tones with random amplitude, enable and headroom, the full 13-bit lane range with both rails, a single tone in channel 5, all tones in phase at each headroom from 0 to 7, the upper half of the tones alone, strong channels in phase that overload the bank, and zeros to flush it. That gives 38 csum and 97 synth clip events, and each clipped index must raise one event. After a second reset the testbench replays a 743-cycle run cycle by cycle with counter loads at cycles 239 and 461. The first load moves the channel-sample phase and the second keeps it and moves the parity. Each load meets clipped indices on both sides of its last decision cycle while the lanes still carry clipping samples of the old phase, and the DAC port must drive zero and count no clip until the time base settles again. The testbench also computes the response of the RTL coefficient package and fails above 0.1 dB of flatness over ±84 MHz or below 60 dB of rejection beyond ±141 MHz (0.0433 dB and 79.93 dB are measured). The generator also writes a 64-tone set, which the run does not use.

Crest meter
~~~~~~~~~~~

The crest meter testbench drives ``tbx_crest`` on its own ports: the time base, the generator control with its start, finish and abort markers, the csum clip and the tap. The tap carries yr[C + i - 132] in lane i of the cycle with counter C, one cycle ahead of the DAC word, and the csum clip of index g is held through both cycles of channel sample g + 10. Every report is compared with the generator's, in its cycle (the second cycle of channel sample s + N + 23) and in all five fields, which must then hold until the next report. The generator takes each window's arithmetic from ``tbx_model/crest.py``.

Samples outside every window are random over the whole 20-bit range, so a window that takes one sample too many or too few fails. The land, tracking-landing and clip bits of the generator control are set at random, because the meter must not take them. The windows hold moderate random samples, random samples over the whole 20-bit range, samples on and one step beyond both DAC rails, full-scale samples that all saturate at the DAC, the most negative value everywhere (peak 2^19) and silence, at N = 1,024 to 3,000 and at N = 65,534, whose power exceeds 2^48. The run also has a restart 333 indices into a window and one a single index after a boundary start, which the marker rule allows because it counts from the last commanded start, stops, a start from idle 35 indices after a stop's boundary, a counter load 10 channel samples after a finish, which takes that window's report and the running window, a load to just below the wrap of the timestamp that shortens a channel sample, a load far above 2^32, a reset inside a window, and loads in the cycle after a report and in its report cycle (where it stands) and in the cycle before one (where it is lost). A window that a restart aborts or that a load or the reset cuts must not report, and a window ended by a stop must.

Front end and analysis bank
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each segment starts from a reset during which the converter words are unknown, all over-range bits are set and the settings are random. The segments are:

* random full-scale input, with both rails reached in even and odd channels
* five tones with a DC offset and noise, while the DC shift changes, the estimate is frozen and DC removal is turned off for a while, and the I/Q correction is turned on, changed once and turned off
* digital loopback with 20% of the over-range bits set, which must be ignored
* the summed input, with spikes that saturate the sum
* over-range bits on the first and last samples of an output's support, a single saturating sum, and over-range just before the next reset
* a sweep of 31 offsets across ±84 MHz in channels 0, 4, 8 and 12 together

The over-range event is compared 2 cycles after its samples and the DC estimate 3 channel samples late, because the datapath chapter leaves the timing of these outputs open. The first 16 outputs after each reset, whose support reaches back before the reset, are only checked for a clear flag. The reported flatness is the worst of the four swept channels (0.0424 dB against the 0.1 dB limit). The time base never loads the counter.

Demodulators
~~~~~~~~~~~~

Each flag edge is placed where nothing else sets the same flag, so that an error of one index in any reach changes a frame. Clip bits sit on the edge of each reach and one index outside it (40 indices before the window and 36 after), restarts fall at e + 36 and e + 37, and over-range marks the last index of one window and the first of the next. The run also has back-to-back restarts, a stop with a start at the next index, a window of 34,000 indices of large inputs that saturates 768 tones, and a window that ends as the sums cross full scale, so that some tones saturate only at its last index. Six counter loads follow, 1, 35, 36, 36, 37 and 37 indices after a boundary, each with a clip and a finish in the held sideband that must change nothing. The loads at 35, at the second 36 and at the first 37 leave the index before them one cycle long, as a load that changes C mod 8 does.

A pass-through in the testbench stands in for ``tbx_track``. It returns each drained pair TRACK_LATENCY cycles later (12 in ``make unit-demod``), with offset 0 and no retune bit for a window with the loop off, and with a pattern of offsets and retune bits for a window with the loop on, so that every stored bit shows in the records. Every descriptor carries a random tag. Each drain must start four cycles after the first cycle of index e + 34, with ``drain_soon`` four cycles before it, and each pair must carry its two tones, the window's tag, after-land bit and flags. ``frame_ready`` must rise exactly in the cycle after t_r. A closing stretch has a restart far from any drain, a restart and a load held behind a drain with the load's first discard in the drain's last cycle, and a load that finds two descriptors. Every discarded window must reach the port with its tag in the cycle that the datapath chapter gives.

The testbench takes a frame at once, after up to 700 cycles, in the cycle in which the next window completes (three times, found from a strobe inside the unit), or not at all (twice, and each must give a drop event). A frame's first record must leave within 8 cycles of its take and the rest must follow without a gap, and no frame may wait at the end. The generator adds a stretch of short windows only below 1,024 tones, so ``make unit-demod`` does not run it. There is no reset in mid-traffic.

Output path
~~~~~~~~~~~

The testbench stands in for the demodulators. It offers a frame at a fixed period and sends the frame's records after each take, one a cycle, after a random wait of 0 to 7 cycles. Header and record fields mix zero, all ones, the sign bit alone and the largest positive value with random values. Frames of both record formats alternate at random after a fixed start of formats 0, 1, 1 and 0, and every record carries a random offset and flag byte. A frame of format 0 must send bit 7 as zero, and one of format 1 sends it and the offset. Each build runs four frames with ``tready`` high, then 50% random ``tready`` (12 frames at 64 tones, 5 at 1,024), then a stall over 6 windows, then a reset at the middle beat of a frame, and 3 frames after it. The stall must drop whole frames, take at most one, and account for each of its windows. A frame's last beat must come within 3,000 cycles of its offer, and the run reports at most 135 cycles at 64 tones and 1,589 at 1,024. The monitor's settings are all zero, so it only has to pass each record on 10 cycles later with its flags reduced to the retune bit, the saturation bit and the window flags. Its statistics are left to ``unit-qmon``. At the end of the run each build stalls ``tready`` under the last 4 beats of a frame after a reset, so that a whole frame of record format 1 waits in the store before it is sent, and then runs 4 trials in which a suppressed frame is offered while the records of a window frame taken late are still arriving, and must wait for them.

Registers and time base
~~~~~~~~~~~~~~~~~~~~~~~

Each build runs twelve tests in order, most of them from a fresh reset: reset values, reads and writes, rejected requests, counters, the tone table, staging passes (four at 64 tones, two at 1,024), window sequencing, the carry of the sample counter, settings while windows run, a sweep of three steps with the return action, sweep stops with a late step, and the PPS page. An access held across reset must complete in cycle 0, and the reset-value, table, staging and sequencing tests begin with one. The table test also places register reads and writes, table reads, a rejected table write and a word 1 write of another entry between a word 0 write and its word 1 write, and both entries must read back with the held word 0. A checker follows the counter, the channel-sample phase and parity, the markers and descriptors, the staging writes, the headroom and the front-end settings in each cycle, and keeps its own copy of the lane registers, so landings are compared with the table words split for the new N.

Two tests write inside the design. The counter test sets a counter near its top to reach saturation, and the carry test moves the low half of the sample counter close to its wrap with the time base's assertions off for that step. The ``pps`` input stays low, so the qualifier, armed starts and counter loads are left to the top-level PPS cases. The monitor page is not accessed, the time base's flush output is not compared, and ``DC_RE`` and ``DC_IM`` read a fixed status input.

Quality monitor unit
--------------------

``make unit-qmon`` drives ``tbx_qmon`` on its own ports at T = 64 (``CFG_SMALL``), one record a cycle, from vectors that ``dv/unit/qmon/gen_vectors.py`` writes with the model's monitor. The testbench compares every output record with the model in order, all fields of the record, checks that each record leaves exactly 10 cycles after it enters, and counts the glitch events. ``out.valid`` and the glitch event must be low in reset. A reset in mid-traffic starts a new segment, in which the model starts again from reset. The records still in the pipeline when the reset falls (at most 10) may be lost, and every record sent before them must match.

The vectors hold 170 frames. Each tone has its own mean and Gaussian noise (σ from 2 to 2^22 LSB), with spikes of 3 to 30 σ on some records and a level shift on ten tones. Tone 0 is constant, tone 1 has σ = 2^29 and tone 2 sits at the ends of the 32-bit range, so the difference saturates and the variance reaches 2^58 and more. Some frames carry window flags and some records the saturation bit. The epoch changes five times, twice in consecutive frames. The settings change between frames, among them substitution off, k = 1, 3 and 15, shifts of 0, 1, 8 and 15, W = 1 and 255, R = 0, 1 and 255, and a disabled stretch of three frames. Every fifth frame has other settings on all its records after the first, which the monitor must ignore. Gaps between frames run from 0 to 16 cycles, including odd gaps below 9, which make a write-back wait for its bank. A reset of 3 cycles cuts frame 120 after 30 records, and the next frame starts in the first cycle after the reset. Frames 20 to 39 and 140 to 149 have record format 0 and every other frame format 1, with an offset in each record. In format 1, a tone is retuned with a chance of 4% a frame: its records carry bit 7 in that frame and the next, its offset moves by up to 3 bins and its level moves, and 1% of the records carry bit 7 alone. The run has 765 retune records and 338 re-seeds, and the generator stops when it has none of either. Format and offset must pass through unchanged.

Glitch target
~~~~~~~~~~~~~

``make glitch-target`` runs the same testbench over 200,000 records (3,125 frames of 64 tones, seed 2027) and then scores the flags that the simulator sent. It fails when any record differs from the model or when a figure misses its target. Both figures are printed for the model and for the simulator, with every missed glitch.

.. list-table:: Glitch target stimulus
   :header-rows: 1

   * - Item
     - Value
   * - settings
     - enabled with substitution, k = 5, s_m = 4, s_v = 4, W = 64, R = 8 (the reset values of ``MON_SETTINGS``)
   * - records
     - per-tone mean, uniform in ±2^24 for I and Q, plus Gaussian noise of σ = 4,096 LSB on each part, rounded. One epoch, no window flags, gaps of 0 to 9 cycles between frames
   * - glitch
     - an excess A x 0.5^j (cos φ, sin φ) on the tone's record j frames after the start, rounded per part, as long as either part is not zero. φ is uniform and A is log-uniform from 3 σ to 40 σ
   * - peak
     - max(\|excess of I\|, \|excess of Q\|) of the first record, in units of σ
   * - spacing
     - on every tone, the first glitch 84 to 283 frames after the start, and each next one 100 to 199 frames after the previous
   * - glitch record
     - every record with a non-zero excess
   * - flagged glitch
     - its first record carries the glitch bit
   * - clean record
     - no excess, and no warm-up bit in the model's output for it

The targets are at least 99% of the glitches with a peak above 8 σ flagged, and at most 0.1% of the clean records flagged. The run holds 1,291 glitches, 756 of them above 8 σ, and 174,311 clean records.

Tracking loop unit
------------------

``make unit-track`` drives ``tbx_track`` on its own ports at 64 and at 1,024 tones side by side on one clock. ``dv/unit/track/gen_vectors.py`` runs the loop model of ``dv/model/tbx_model/track.py`` and writes one command file for each build, ``track_64.txt`` and ``track_1024.txt``. The testbench plays the commands in order, from a drain with its settings, holds, cancel and deferred discard, to a region access, a cancel, a discard or a hold between drains, and checks every output in every cycle.

.. list-table:: Timing that the testbench checks
   :header-rows: 1

   * - Output
     - Rule
   * - ``out``
     - pair k of a drain in cycle c_d + k + L, whole and equal to the model's, with ``first`` and ``last`` on pairs 0 and T/2 - 1 and ``valid`` low in every other cycle. L is taken from the first pair of the run, must be 20 or less, and holds for every later pair
   * - ``status.request``
     - high in cycle t_r = c_d + T/2 + 24 exactly when the model asks for a pass, and low in every other cycle
   * - ``status.pass_offset``
     - a_t of the tone asked for with ``pass_read`` two cycles before. The testbench reads every tone, one a cycle from t_r + 1, after each request, and stops two cycles before a cancel that falls in the pass
   * - ``status.region_done``
     - once for each access and never without one. An access made outside a busy span is answered within 4 cycles and not inside the next one. An access made from c_d - 4 to the end of the span (t_r, or t_r + T after a request) is answered in the 4 cycles after the span. Read data must equal the model's values after every window and event before the access
   * - counter pulses
     - 0 to 2 each cycle, summed over each drain and compared with the model's outliers, re-acquisitions and bound hits, and none between drains
   * - ``status.in_flight``
     - equal to the model between drains, except after a cancel, whose status the chapters leave open

The settings, mode and hold that a drain must use are driven from 0 to 3 cycles before c_d up to c_d, and other values follow from c_d + 1. The hold level may change at t_r, and a cancel falls 14 cycles before c_d, 2 before, at c_d, 5 after, at t_r - 1, at t_r or inside the pass. Fields whose valid is low carry random values. Drains start 2,048 cycles apart or more, because finishes are at least N_MIN channel samples apart. An unknown bit on an output that the testbench checks is a fault. The testbench prints the first 30 faults and fails at the end of the run when there is any.

The stimulus follows a sequencer: the count K of each window, landings one or two windows after each request (a late one now and then), after-land bits, commits and returns to OFF that cancel, hold the loop and land with a clear, stretches with the loop off, and HOLD stretches. About 6% of the windows get random tags on top of that, and one start in ten is discarded. Each tone has one of five kinds of eta, and its record is built from a resonance that drifts, jumps now and then, and carries outliers at and past the limit, saturation flags, window flags and records at both ends of the 32-bit range. A reset falls in the middle of a drain in each build, and the next access, in the first cycle after it, must read zero. The last 36 windows of each build start from a discarded host landing and run the loop with B = 1,023, M = 255 and H = 0 on two enabled tones, which see e = 32,767 and e = -32,768, so that their offsets reach +1,023 and -1,023 and their estimates the bound. The generator stops when the stimulus lacks a request, landing, clear, cancel, outlier, re-acquisition, bound hit, retune, discard, deferred discard, undecided window, held drain, loop-off window, HOLD window, reset or an offset at the rail.

.. list-table:: One run
   :header-rows: 1

   * - Build
     - Drains
     - Requests
     - Region accesses
     - Discards
     - Cancels
   * - 64 tones
     - 161 (5,129 pairs)
     - 37
     - 21,430
     - 30
     - 16
   * - 1,024 tones
     - 94 (48,008 pairs)
     - 27
     - 9,878
     - 12
     - 5

The run takes 329,089 cycles. ``--seed N`` of the generator gives another stimulus of the same kind.

Capture unit
------------

``make unit-pulse`` drives ``tbx_pulse`` on its own ports at 64 and at 1,024 tones side by side on one clock (``+tones=64`` runs the small build alone). ``dv/unit/pulse/gen_vectors.py`` plays windows of drained pairs with their headers, measurements and settings through the capture model of ``dv/model/tbx_model/capture.py`` and writes the commands and the expected outputs. The testbench checks the pulse bits at stage 10, the events and trigger counts at stage 12, the aborted count in the second cycle of a clearing window (c_d + 1), the truncation count of every window, and every region read with its wait. The generator refuses a vector set that misses warm-up, triggers, ends below the end level, truncation and the new warm-up after it, hold-off, unusable records inside a pulse (window flags, saturation and retune), a clearing with active pulses, windows with capture off, settings changed between windows (a lowered maximum length and warm-up among them), both polarities, G_b of 0 and 12, region accesses between and during drains, and a reset in mid-drain with an access in the first cycle after it.

``make pulse-target`` runs the same testbench on a seeded set from ``gen_vectors.py --pulse-target``. Each tone's measurement is a baseline with Gaussian noise of a stated sigma, and each pulse adds the window averages of an exponential decay from a random arrival inside a window, so the arrival window sees only part of it. The set holds at least 1,000 pulses with peaks of 8 σ to 50 σ and thresholds of 5 σ. ``score_pulses.py`` reads the events the simulator produced, which the testbench has checked against the model, and prints the share of pulses that gave an event whose trigger window is the arrival window or the next, the share of pulse-free records that triggered, and every miss. A record counts as pulse-free when the pulses add less than half of 1/256 bin to it, and the warm-up windows are left out. The script fails when a target is missed or a file cannot be read. The figure is taken on measurements fed to the unit, not through the converters and the banks.

Event store unit
----------------

``make unit-event`` drives ``tbx_event`` at 64 and at 1,024 tones (E_max 16 and 256) with drains, window headers, events and settings as ``tbx_pulse`` and ``tbx_demod`` give them, and with a reader that takes the offered frames after random delays. ``dv/unit/event/gen_vectors.py`` computes the expected frames, drops and counts from ``EventHistory``, ``store_events`` and ``event_frame_bytes`` of the capture model, and from the reader's timing, which it writes into the vectors. The generator refuses a set that misses empty windows, E_max reached and passed, showers in one window, in the next and across both, the veto on and off, stalls that drop frames, a take and a drain start in the same cycle, resets in mid-read and mid-drain, a drain right after reset, windows with capture off or the output select WINDOWS, and triggers 256 or more windows back. Reader takes fall at least E_max + 30 cycles before a drain start, apart from exact ties, so a read that frees its bank a few cycles before a drain start is not exercised.

RAM wrapper unit
----------------

``make unit-ram`` drives ``tbx_ram_sp`` on its own ports at every parameter set that the two builds instantiate, and at seven more sets that reach the 64x256 macro and both sides of each shape rule. The sets run one after another, each from its own fixed seed, and ``+seed=N`` changes all of them. Each set writes every address once in a random order and reads every address back in another random order. It then runs 4 x DEPTH + 64 random steps that mix writes, reads, a read right after a write to the same address, and idle cycles, and finally reads every address again. In an idle cycle ``en`` is low while ``we``, ``addr`` and ``wdata`` take random values, so the later reads also show that such a cycle writes nothing.

After every read the testbench compares ``rdata`` in each cycle up to the next access, so the word must appear in the cycle after the read and hold through idle cycles. It does not compare ``rdata`` after a write or before the first read, where it is not defined. The first mismatch stops the run with an ``ERROR`` line that gives the set, the address and the expected and seen words. A watchdog stops the run after 200,000 cycles, and a full run takes about 33,000.

.. list-table:: RAM wrapper parameter sets
   :header-rows: 1

   * - DEPTH x WIDTH
     - Used in
     - Storage
   * - 64 x 36, 13 x 128
     - 64-tone build
     - flops
   * - 256 x 132
     - 64-tone build
     - 256x128 macros
   * - 32 x 130, 32 x 222
     - 64-tone build
     - 32x46 macros
   * - 1,024 x 36
     - 1,024-tone build
     - 2048x39 macros
   * - 256 x 2,052
     - 1,024-tone build
     - 256x256 macros
   * - 512 x 130, 512 x 222
     - 1,024-tone build
     - 256x128 macros in two rows
   * - 193 x 128
     - 1,024-tone build
     - 256x128 macros
   * - 64 x 300, 40 x 120
     - testbench only
     - 64x256 macros
   * - 23 x 45, 1 x 9, 91 x 45 (4,095 bits)
     - testbench only
     - flops
   * - 100 x 41 (4,100 bits)
     - testbench only
     - 256x128 macros
   * - 130 x 40
     - testbench only
     - 2048x39 macros, two columns

Cover points
------------

``tb_cover.sv`` holds the cover points below. The simulator that runs ``make test`` counts no coverage, so they are counted in a Verilator build of the same testbench with user coverage enabled, which also gives line and branch coverage of the RTL. That build starts every variable from a random value instead of zero (unique initial values, drawn at run time from the fixed seed ``COV_SEED``, 1 by default), so the coverage runs are random-start runs too.

The points on the ports and frames come first. The tracking loop's points read signals inside ``tbx_top``, which ``tb_top`` passes to ``tb_cover`` by hierarchical reference. A netlist run defines ``TB_NO_RECORD_PROBE`` and leaves those ports open. Each tracking point has a label, which the coverage report prints in front of its property, and the report names the group of each point after the first line of the comment above it.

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

The tracking points follow the terms of Resonance tracking in the datapath chapter. A mode is in force for a window when the loop takes the window's first drained pair with that mode. The phase of a cancel is that of the tracking change in flight when the commit or the return to OFF completes, in channel sample m.

.. list-table:: Tracking cover points
   :header-rows: 1

   * - Label
     - Event
     - Reached by
   * - ``c_mode_off``, ``c_mode_run``, ``c_mode_hold``
     - a drained window with the loop off, on in RUN, on in HOLD
     - most cases, ``track_step_converge``, ``track_mode_hold``
   * - ``c_off_to_run``, ``c_off_to_hold``
     - the first start with the loop on, with RUN or HOLD in ``TRACK_MODE``
     - most tracking cases, ``track_mode_hold``
   * - ``c_run_to_hold``, ``c_hold_to_run``
     - a mode write between RUN and HOLD while windows run with the loop on
     - ``track_mode_hold``, ``track_mode_cycle``
   * - ``c_run_to_off``, ``c_hold_to_off``
     - the return to OFF written in RUN or in HOLD
     - ``track_mode_cycle``, ``track_mode_hold``, ``track_registers``
   * - ``c_off_over_held_setting``
     - OFF written while the loop is off and its setting is held as pending settings
     - ``track_off_held``
   * - ``c_reacquire``
     - an outlier run reaching the run count, counted in ``TRACK_REACQUIRES``
     - ``track_outlier_reacquire``, ``track_outlier_glitch``
   * - ``c_bound_hit``
     - a record counted in ``TRACK_BOUND_HITS``
     - ``track_bound_step``, ``track_bound_clamp``, ``track_decision_edges``
   * - ``c_step_limited``
     - a decided tone whose nearest bin lies more than M bins from p_t, so a_t = p_t + M or p_t - M
     - ``track_bound_clamp``, ``track_count_wrap``, ``track_cancel_phases``
   * - ``c_cancel_at_request``
     - a cancel in the cycle t_r of the request, so the pass never starts
     - ``track_commit_at_request``, ``track_return_at_request``
   * - ``c_cancel_pass_running``
     - a cancel while the tracking pass runs
     - ``track_commit_cancel``, ``track_cancel_phases``, ``track_cancel_edges``
   * - ``c_cancel_pass_done_landing_cut``
     - a cancel after the pass completed, before the landing start, with no tracking landing at a start up to m + 3
     - ``track_commit_cancel``, ``track_cancel_phases``
   * - ``c_cancel_pass_done_landing_kept``
     - a cancel after the pass completed, before the landing start, with the landing at a start up to m + 3
     - ``track_cancel_still_lands``, ``track_commit_cancel``
   * - ``c_cancel_landed_not_taken``
     - a cancel after the landing start, before the loop takes the window with count c*
     - ``track_commit_at_landing``, ``track_commit_at_take``
   * - ``c_lockout_ends_on_discard``
     - a window with count c* that is discarded, not drained, and ends the lockout
     - ``track_restart_pps``, ``track_load_in_drain``, ``track_load_two_discards``, ``track_count_wrap``
   * - ``c_landing_idle_start``, ``c_landing_restart``, ``c_landing_pps_start``
     - a tracking landing at a start from idle, at a restart, at a PPS start
     - ``track_stop_landing``, ``track_restart_landing``, ``track_load_in_pass`` and ``track_pps_idle_landing``
   * - ``c_clear_after_landing``
     - a clearing window taken after a tracking landing
     - ``track_cancel_phases``, ``track_swap_new_n``
   * - ``c_clear_ends_lockout``
     - a clearing window taken while a tracking change is in flight or cancelled before its landing window
     - ``track_commit_cancel``, ``track_cancel_edges``, ``track_commit_at_request``

A tracking landing comes at most three channel samples after a cancel, so ``c_cancel_pass_done_landing_cut`` waits eight cycles for it. A restart on a window boundary carries the same markers as a boundary, so ``c_landing_restart`` counts it only when the start begins a new epoch and no settings land there. The PPS start is taken to be the first start after a counter load.

The capture points of the table below read only the ports and the received frames, so a netlist run keeps them. An output select counts when a read of ``CAPTURE_STATUS`` shows it with capture on. The veto state is not in the frames, but a coincident event can be sent only while the veto is off, and events are counted as vetoed only while it is on.

.. list-table:: Capture cover points
   :header-rows: 1

   * - Label
     - Event
     - Reached by
   * - ``c_select_windows``, ``c_select_both``, ``c_select_events``
     - ``CAPTURE_STATUS`` read with capture on and the output select WINDOWS, BOTH or EVENTS
     - ``capture_output_switch``, also ``capture_both_monitor`` and ``capture_events_single``
   * - ``c_events_none``, ``c_events_some``
     - an event frame with E = 0, and with E > 0
     - every capture case
   * - ``c_events_lost``
     - an event frame with lost events
     - ``capture_emax_lost``
   * - ``c_event_frame_dropped``
     - a read of ``CAPTURE_DROPS`` that is not zero
     - ``capture_stall_drops``
   * - ``c_event_truncated``, ``c_event_flagged``
     - an event with the truncated bit, with the flagged bit
     - ``capture_step_truncate``, ``capture_settings_running``, ``capture_flagged``
   * - ``c_event_coincident_sent``, ``c_event_vetoed``
     - a coincident event sent with the veto off, an event frame with vetoed events
     - ``capture_shower_early``, ``capture_shower_mid``, ``capture_shower_late``

A retuned event has no cover point, because it needs a tracking pass that completes after the next window start, and that happens only at 1,024 tones, which ``make coverage`` does not build. At 64 tones a move lands at the second start after its decided window, so both windows after it carry the retune bit on the moved tone, which therefore cannot trigger before the landing, and a pulse record in the decided window is not used by the loop. ``capture_across_landing_1024`` requires the retuned event instead.

The capture state points follow the per-tone rules and the clearing of Photon-pulse capture in the datapath chapter. Like the tracking points, they read signals inside ``tbx_top`` and are left open in a netlist run. A phase point counts a record of a window with capture on as ``tbx_pulse`` writes back its tone's state, by the phase the record found and the phase it left. ``tb_cover`` keeps the phase last written for every tone and returns every tone to WARMUP at reset and at each first-of-epoch drain, as the clearing does, so a clearing point counts a first-of-epoch drain that finds at least one tone in that phase. A coincidence point counts a window as ``tbx_event`` marks it, with the veto in force for the drain that marks it. The output-select points count the drain start of a window with capture on, whatever the frames show, and the pulse-record point counts a record with the pulse bit as it enters ``tbx_qmon``.

.. list-table:: Capture state cover points
   :header-rows: 1

   * - Label
     - Event
     - Reached by
   * - ``c_warmup_stays``, ``c_idle_stays``, ``c_active_stays``, ``c_holdoff_stays``
     - a record that leaves its tone in WARMUP, IDLE, ACTIVE or HOLDOFF
     - most capture cases
   * - ``c_warmup_to_idle``
     - the record that completes the warm-up
     - every capture case
   * - ``c_idle_to_active``
     - a trigger
     - every capture case with a pulse
   * - ``c_active_to_holdoff``, ``c_active_to_idle``
     - a pulse that ends below T_t >> R, with H > 0 and with H = 0
     - most capture cases, ``capture_holdoff_zero``
   * - ``c_active_to_warmup_truncated``
     - a truncated pulse, after which the tone warms up again
     - ``capture_step_truncate``, ``capture_settings_running``
   * - ``c_holdoff_to_idle``
     - the last hold-off record
     - most capture cases
   * - ``c_clear_idle``, ``c_clear_active_aborted``, ``c_clear_holdoff``
     - a first-of-epoch drain that finds a tone in IDLE, in ACTIVE (an aborted pulse) or in HOLDOFF
     - ``capture_epoch_abort``, ``capture_epoch_events_dropped``, also ``capture_output_switch`` and ``capture_flagged``
   * - ``c_window_windows``, ``c_window_both``, ``c_window_events``
     - the drain start of a window with capture on and the output select WINDOWS, BOTH or EVENTS
     - ``capture_output_switch``, also ``capture_both_monitor`` and ``capture_events_single``
   * - ``c_coincident_veto_off``, ``c_coincident_veto_on``
     - a window marked coincident with the veto off, and with it on
     - ``capture_shower_early``, ``capture_shower_mid``, ``capture_shower_late``
   * - ``c_event_max_lost``
     - an event of a window lost beyond E_max, with any output select
     - ``capture_emax_lost``
   * - ``c_bank_drop``
     - an event frame dropped at a drain start because no bank is free
     - ``capture_stall_drops``, ``capture_epoch_events_dropped``
   * - ``c_pulse_record_monitor``
     - a pulse record entering the quality monitor
     - every capture case with a pulse

Only ``capture_holdoff_zero`` sets H = 0, and only ``capture_output_switch`` runs windows with capture on and the output select WINDOWS. The stay points do not tell a usable record from an unusable one.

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
   * - the same target in BOTH mode with about 60 events a window, no frame of either kind lost
     - ``output_latency_both_1024`` with ``latency_limit`` and reads of ``DROPS`` and ``CAPTURE_DROPS``, and every run prints the event frames' worst figure apart
     - ``make product-case-output_latency_both_1024``, part of ``make test``
   * - every tone's noise within 1.5 dB of the float64 chain, above or below
     - ``noise_floor`` writes ``received.txt``, which ``dv/model/noise_floor.py --frames`` scores. It prints every tone outside the limit with its side, and the lowest, median and highest difference
     - ``make noise-floor``, part of ``make test``
   * - each monitor settings write reaches exactly the first frame whose first record leaves the result buffer after the write completes, and every later frame
     - ``monitor_settings_flowing``, judged by ``dv/model/check_monitor_switch.py`` from the received frames, the probe's entry cycles and the write log
     - ``make monitor-switch``, part of ``make test``
   * - at k = 5, 99% of glitches above 8 σ flagged and at most 0.1% of clean records
     - 200,000 records through ``tbx_qmon``, scored by ``dv/unit/qmon/score_glitches.py`` from the simulator's flags
     - ``make glitch-target``, part of ``make test``
   * - with T_t at 5 σ, at least 99% of pulses of at least 8 σ give an event whose trigger window is the arrival window or the next, and at most 0.1% of pulse-free records trigger
     - over 1,000 seeded pulses through ``tbx_pulse``, every event and pulse bit checked against the model, scored by ``dv/unit/pulse/score_pulses.py`` from the simulator's events
     - ``make pulse-target``, part of ``make test``
   * - the same frames from a random start of every flop and memory word
     - the random-start list, seeds 1 and 2
     - ``make test-random``, part of ``make test``
   * - 90% of RTL lines and branches, and every cover point
     - every unit testbench and every 64-tone case, built with Verilator coverage
     - ``make coverage``
   * - one-line RTL faults caught
     - the table ``dv/mutants/mutants.tsv``, each fault run against its test on a copy of the tree
     - ``make mutants``

Mutants
-------

``dv/mutants/mutants.tsv`` holds one-line faults in the RTL. ``scripts/draw_mutants.py`` draws their lines with ``shuf`` from every unit, splits them between control and datapath lines by keyword, and gives each line the first operator of a fixed list that applies (an inverted comparison, a loosened or tightened bound, a swapped logic or arithmetic operator, a flipped constant or a removed negation). The table was committed before any run. ``make mutants`` applies each fault to a copy of the tree, checks that both builds still compile, and runs the fault's test, which must fail. A fault that the compiler refuses does not count and leaves the table, and later draws only add rows.

The first draw had 30 rows. Four of them did not compile (three part-selects and one index moved outside their arrays) and left the table, and four further draws added six rows, which made 32. When the timing work rewrote two of their lines (M16 in ``tbx_demod_acc``, M23 in ``tbx_adcfe``), those rows left the table because their lines are gone, and so did M14 when the settle counter of ``tbx_synth`` moved into the time base. ``scripts/follow_mutants.py`` moves the line numbers of the other rows along with edits, and rows whose lines moved into ``tbx_table`` and ``tbx_counters`` follow them there. Three later draws (``--since``) added four rows each on lines that the monitor, PPS and sweep work added, half on control lines, each with a test of its feature (``unit-qmon``, ``cases-monitor``, ``cases-pps``, ``cases-sweep`` and ``cases-settings`` run every top-level case of a feature). Two of them needed another test: M43, a sequencer line that only the sweep counts, runs ``cases-sweep``, and M41, a reset value of the stop count, runs ``case-start_early_status``, which was written for it. These 41 rows hold 22 faults on control lines and 19 on datapath lines.

The last draw gave every RTL file over 150 lines at least three rows, on lines that no earlier draw had reached. It drew each file on its own, with the test of the unit that holds the file, and ``unit-ram`` was written for the RAM wrapper's rows, whose macro shapes a 64-tone case cannot tell apart. Eleven of its faults did not compile. Their lines are listed with their text and the compiler's message in ``dv/mutants/refused.tsv``, which later draws skip and ``scripts/follow_mutants.py`` moves along with edits, dropping a line whose text has changed. A replacement was drawn from the same file. The replacements were drawn as control lines at first, so eight more rows were drawn from datapath lines of the files whose new rows were mostly control. Two files stay short of three rows. ``tbx_top`` only connects the units and has one line to which an operator of the list applies, and the one drawable line of ``tbx_pkg``, in a function, did not compile, so that file has no row. That draw added 47 rows, 25 on control lines and 22 on datapath lines, and the table then held 88 faults.

The tracking loop rewrote the drain lines of M36 and M57, so those rows left the table. A draw on the lines that the loop added or changed then gave ``tbx_track``, ``tbx_track_tone``, ``tbx_track_regs``, ``tbx_change``, ``tbx_main_regs`` and every RTL file it changed by more than a few lines up to three rows on control lines and three on datapath lines, with replacements for the faults that did not compile. When the error products of ``tbx_track_tone`` were re-pipelined, the line of M114 was rewritten and that row left the table too. The table then held 169 faults, 90 on control lines and 79 on datapath lines. The register file's tracking counters made M12, an extra counter select, a caught fault, so its proof was dropped.

A file changed since release 1.0 counts as drawn when at least three rows stand on its lines added or changed since then (``--since`` of the drawer), with both kinds among them whenever the drawer's keyword rule finds both control and datapath lines among those drawable lines. Rows on older lines of the file are kept but do not count toward the three.

By that count five files were short. ``tbx_pkg``, ``tbx_top``, ``tbx_table`` and ``tbx_desc_fifo`` had no row on a changed line, and ``tbx_tone`` had one. Their changed lines are constants, port connections and plain copies, which no operator of the fixed list reaches. The drawer therefore has a second list (``--operators second``), which takes only the lines that the first list misses. It raises a ``localparam`` constant by one, connects an instance input to the net of the same declared type nearest in the declarations (or to zero when the type has no other net), or inverts a plain operand with ``~``. The rows were drawn file by file with seed ``tabuaeran``:

.. code-block:: sh

   python3 scripts/draw_mutants.py --operators second --since fa34b25 --seed tabuaeran --count 3 pkg=case-track_step_converge:rtl/tbx_pkg.sv
   python3 scripts/draw_mutants.py --operators second --since fa34b25 --seed tabuaeran --count 3 top=case-track_step_converge:rtl/tbx_top.sv
   python3 scripts/draw_mutants.py --operators second --since fa34b25 --seed tabuaeran --count 3 regs=unit-regs:rtl/tbx_table.sv
   python3 scripts/draw_mutants.py --operators second --since fa34b25 --seed tabuaeran --count 1 demod=unit-demod:rtl/tbx_desc_fifo.sv
   python3 scripts/draw_mutants.py --operators second --since fa34b25 --seed tabuaeran --count 2 tone=unit-tone:rtl/tbx_tone.sv

Here ``fa34b25`` is the commit of release 1.0. The draw added M199 to M210, and every one of them compiled. The package and top-level rows run ``case-track_step_converge``, which compares the DAC words and frames of a closed loop with the model, because a package constant also reaches the expectations of a unit testbench. The keyword rule classes all twelve lines as datapath, as it does every line of these files that the second list reaches, although some of the connections and copies carry strobes (``drain_soon``, the staging pass's tracking flag). ``tbx_desc_fifo`` stays two rows short, because its change adds a single drawable line. ``tbx_counters`` has only control lines by the keyword rule, since its counter sums match the word ``count``. M211 then replaced M114 on the tone estimator's changed lines as a control row (``--kind control --count 1 track=unit-track:rtl/tbx_track_tone.sv``, same seed and revision). The keyword rule classes its line as control for the word ``error``, although the line is an addition. The table now holds 182 faults, 91 on control lines and 91 on datapath lines.

.. list-table:: Rows of the files changed since release 1.0
   :header-rows: 1

   * - File
     - Control rows on changed lines
     - Datapath rows on changed lines
     - All rows
   * - ``tbx_change``
     - 5
     - 3
     - 8
   * - ``tbx_counters``
     - 3
     - 0
     - 4
   * - ``tbx_demod``
     - 3
     - 3
     - 9
   * - ``tbx_desc_fifo``
     - 0
     - 1
     - 2
   * - ``tbx_main_regs``
     - 6
     - 6
     - 12
   * - ``tbx_pkg``
     - 0
     - 3
     - 3
   * - ``tbx_pkt``
     - 3
     - 3
     - 9
   * - ``tbx_qmon``
     - 3
     - 3
     - 9
   * - ``tbx_regs``
     - 4
     - 4
     - 11
   * - ``tbx_result_buf``
     - 3
     - 3
     - 9
   * - ``tbx_settings``
     - 2
     - 3
     - 9
   * - ``tbx_stage``
     - 3
     - 3
     - 10
   * - ``tbx_table``
     - 0
     - 3
     - 6
   * - ``tbx_time``
     - 4
     - 3
     - 14
   * - ``tbx_tone``
     - 1
     - 2
     - 6
   * - ``tbx_top``
     - 0
     - 3
     - 4
   * - ``tbx_track``
     - 3
     - 3
     - 6
   * - ``tbx_track_regs``
     - 3
     - 3
     - 6
   * - ``tbx_track_tone``
     - 3
     - 3
     - 6

Twelve of the thirteen new faults are caught. M201 widens the loop's estimate by one bit and survives its case, because the estimate is clamped to 256 times the bound, which needs 19 bits. It is proved equivalent to the design as described below. The thirteen rows were run with ``scripts/run_mutants.py --only``, and the counts of the older rows below are those of their last full run.

Photon-pulse capture added the capture unit (``tbx_pulse`` with ``tbx_pulse_tone``) and the event store (``tbx_event``), and it added or changed fifteen other RTL files. Their rows follow the same rule, with release 1.1 (commit ``cd055d8``) as the revision of ``--since``, and every file was drawn on its own with the test of the unit that holds it. The three new files were drawn first, with three control and three datapath rows each:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 pulse=unit-pulse:rtl/tbx_pulse.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 pulse=unit-pulse:rtl/tbx_pulse.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 pulse=unit-pulse:rtl/tbx_pulse_tone.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 pulse=unit-pulse:rtl/tbx_pulse_tone.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 event=unit-event:rtl/tbx_event.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 event=unit-event:rtl/tbx_event.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 1 pulse=unit-pulse:rtl/tbx_pulse_tone.sv

The first six commands added M212 to M229. M222 selects two bits past the end of the area addend and did not compile, so it left the table for ``refused.tsv``, and the last command drew M230 in its place.

The other files were drawn once their capture changes were in the tree, with up to three control and three datapath rows each. The changed lines of ``tbx_demod``, ``tbx_result_buf`` and ``tbx_time`` are copies and connections, which only the second list reaches, so their rows come from that list, as does the third row of ``tbx_change``:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 track=unit-track:rtl/tbx_track.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 track=unit-track:rtl/tbx_track.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 track=unit-track:rtl/tbx_track_tone.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 track=unit-track:rtl/tbx_track_tone.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --count 3 demod=unit-demod:rtl/tbx_demod.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --count 2 demod=unit-demod:rtl/tbx_result_buf.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 2 qmon=unit-qmon:rtl/tbx_qmon.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 1 qmon=unit-qmon:rtl/tbx_qmon.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 pkt=unit-pkt:rtl/tbx_pkt.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 pkt=unit-pkt:rtl/tbx_pkt.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 pkt=unit-pkt:rtl/tbx_pkt_fifo.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 pkt=unit-pkt:rtl/tbx_pkt_fifo.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 2 regs=unit-regs:rtl/tbx_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 regs=unit-regs:rtl/tbx_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 regs=unit-regs:rtl/tbx_capture_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 regs=unit-regs:rtl/tbx_capture_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 2 regs=unit-regs:rtl/tbx_settings.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 1 regs=unit-regs:rtl/tbx_settings.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --count 3 regs=unit-regs:rtl/tbx_time.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 2 regs=unit-regs:rtl/tbx_change.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --count 1 regs=unit-regs:rtl/tbx_change.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 regs=unit-regs:rtl/tbx_counters.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 regs=unit-regs:rtl/tbx_counters.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 1 pkt=unit-pkt:rtl/tbx_pkt.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --kind control --count 1 regs=unit-regs:rtl/tbx_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 1 regs=unit-regs:rtl/tbx_counters.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 1 regs=unit-regs:rtl/tbx_counters.sv

The first 23 commands added M231 to M288. Six of those faults did not compile. M253 trips the frame builder's check that an event frame fits the store, M263 and M264 reverse the tone selects of the register file's table and region, and M283, M286 and M287 select past the end of a counter step or sum. The next three commands drew their replacements, M289, M290 and M291. M291 did not compile either, and the last command replaced it. The drawer numbers a row one past the highest id in the table, so it named that row M291 again, and the row was renumbered M292 so that no id names two faults. The keyword rule finds no other control line of ``tbx_regs`` that the first list reaches, so M290 comes from the second list, and ``tbx_counters`` has no datapath line left, so it keeps one datapath row. M264 is the fault refused earlier as M195. Its refused line had not followed the register file's capture edits, so the refused lines were moved along with the edits since release 1.1, and the three whose text changed left ``refused.tsv``.

The first list reaches one changed line in each of ``tbx_pkg`` and ``tbx_top``, and their other changed lines are constants and connections for the second list. A package constant also reaches the expectations of the unit testbenches, so the rows of both files take a top-level capture case as their test, as the tracking rows of both files run ``case-track_step_converge``. The package rows run ``case-capture_events_single``, and the top-level rows run ``case-capture_track_rest``, the closed loop with capture in BOTH mode, because the connections they change reach the loop, the event store and the register file. They were drawn with the missing datapath rows of ``tbx_settings``, which come from the second list:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --kind datapath --count 2 regs=unit-regs:rtl/tbx_settings.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 1 pkg=case-capture_events_single:rtl/tbx_pkg.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --kind datapath --count 2 pkg=case-capture_events_single:rtl/tbx_pkg.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 1 top=case-capture_track_rest:rtl/tbx_top.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --kind datapath --count 3 top=case-capture_track_rest:rtl/tbx_top.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --operators second --kind datapath --count 2 pkg=case-capture_events_single:rtl/tbx_pkg.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 1 anly=unit-anly:rtl/tbx_pkg.sv

The first five commands added M293 to M301. M295 and M297 did not compile: M295 makes the event frame's beat count negative, which trips the frame builder's check that an event frame fits the store, and M297 raises the pulse lead, which trips the loop's check that pairs leave in the cycle after their pulse bits. Both left the table for ``refused.tsv``, and the sixth command drew M304 and M305 in their place.

Two rows were added by hand beside the draw, one on each term of the loop's pulse gate in ``tbx_track_tone``, the terms that make a pulse record neither usable nor an outlier. M302 drops the pulse term from the usable test and M303 drops it from the outlier test, so that the loop takes pulse records as it would with capture off. Their test is ``case-capture_track_rest``, in which two tones at rest take pulses that the loop would follow if it used them.

The front end's clip test then moved from ``tbx_adcfe`` into the package beside the sample clamp. ``scripts/follow_mutants.py`` moved the four rows below it (M04, M19, M50, M89), and it dropped five refused lines whose recorded line no longer held their text (those of M61, M77, M97, M104 and M117, whose lines had moved or changed before). The last command drew M306 on the clip test, with the front end's unit testbench as its test. The change removes lines from ``tbx_adcfe`` and adds none, so that file has no changed line to draw.

The channel sums then took the package clamp and clip test too, which made ``tbx_csum`` a changed file with one drawable line, and a timing fix registered the capture unit's aborted count. Both were followed, and three more rows were drawn, the last two on the lines of the fix alone (``--since d06bbb9^``), whose drawable lines are both control lines by the keyword rule:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 1 synth=unit-synth:rtl/tbx_csum.sv
   python3 scripts/draw_mutants.py --since d06bbb9^ --seed tabuaeran --kind control --count 1 pulse=unit-pulse:rtl/tbx_pulse.sv
   python3 scripts/draw_mutants.py --since d06bbb9^ --seed tabuaeran --kind control --count 1 pulse=unit-pulse:rtl/tbx_pulse.sv

They added M307 to M309. No row left the table in either follow.

The event store then took its drain start from the capture unit rather than from a gate in the top level, and the capture unit's connections in ``tbx_top`` were realigned. The lines of M298 (the drain start gate) and M299 (a realigned connection) are gone, so both rows left the table. ``tbx_top`` then has no drawable control line, and its third datapath row was drawn again, as M310, with ``--operators second --kind datapath --count 1 top=case-capture_track_rest:rtl/tbx_top.sv`` and the same seed and revision.

Last, the register file came to decode its unit selects and the main page's word select in the setup cycle, which rewrote most of the address decode of ``tbx_regs`` and ``tbx_main_regs``. Fourteen rows left the table because their lines are gone: M05, M07, M47, M48, M131, M132, M133, M136 and M197 in ``tbx_main_regs``, and M25, M139, M140, M198 and M266 in ``tbx_regs``. ``tbx_main_regs`` is then a changed file, and the new decode gives ``tbx_regs`` control lines that the first list reaches, so both files were drawn again with ``unit-regs`` as the test, which added M311 to M319:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 3 regs=unit-regs:rtl/tbx_main_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 3 regs=unit-regs:rtl/tbx_main_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind control --count 2 regs=unit-regs:rtl/tbx_regs.sv
   python3 scripts/draw_mutants.py --since cd055d8 --seed tabuaeran --kind datapath --count 1 regs=unit-regs:rtl/tbx_regs.sv

The 94 rows whose test is ``unit-regs``, M311 to M319 among them, were then run again on the new register file (``scripts/run_mutants.py --only``) in 246 s: 83 were caught and the other 11 are proved rows, which the run lists as proved. The proofs themselves were not run again on the new register file.

.. list-table:: Rows of the files changed since release 1.1
   :header-rows: 1

   * - File
     - Control rows on changed lines
     - Datapath rows on changed lines
     - All rows
   * - ``tbx_adcfe``
     - 0
     - 0
     - 3
   * - ``tbx_capture_regs``
     - 3
     - 3
     - 6
   * - ``tbx_change``
     - 0
     - 3
     - 11
   * - ``tbx_counters``
     - 3
     - 1
     - 7
   * - ``tbx_csum``
     - 0
     - 1
     - 4
   * - ``tbx_demod``
     - 0
     - 3
     - 12
   * - ``tbx_event``
     - 3
     - 3
     - 6
   * - ``tbx_main_regs``
     - 3
     - 3
     - 9
   * - ``tbx_pkg``
     - 0
     - 4
     - 7
   * - ``tbx_pkt``
     - 3
     - 3
     - 10
   * - ``tbx_pkt_fifo``
     - 5
     - 6
     - 11
   * - ``tbx_pulse``
     - 5
     - 3
     - 8
   * - ``tbx_pulse_tone``
     - 3
     - 3
     - 6
   * - ``tbx_qmon``
     - 2
     - 1
     - 12
   * - ``tbx_regs``
     - 3
     - 3
     - 9
   * - ``tbx_result_buf``
     - 0
     - 2
     - 11
   * - ``tbx_settings``
     - 2
     - 3
     - 13
   * - ``tbx_time``
     - 0
     - 3
     - 17
   * - ``tbx_top``
     - 0
     - 3
     - 6
   * - ``tbx_track``
     - 3
     - 3
     - 9
   * - ``tbx_track_tone``
     - 5
     - 3
     - 11

``tbx_pkt_fifo`` is new, so every line counts as changed, and the rows that followed the frame store out of ``tbx_pkt`` count too. The two hand rows count among the control rows of ``tbx_track_tone``. The table now holds 250 faults.

Eleven files stay short of three rows of a kind on their changed lines, because they have fewer drawable changed lines of that kind or because faults on those lines did not compile. The counts below are the changed lines that either operator list reaches, by the drawer's keyword rule:

* ``tbx_adcfe`` has no changed line left, as its only change since release 1.1 removes the clip test.
* ``tbx_change``, ``tbx_demod``, ``tbx_pkg``, ``tbx_time`` and ``tbx_top`` have no drawable control line (8, 5, 19, 3 and 19 drawable datapath lines).
* ``tbx_csum`` has 1 drawable changed line, a datapath line, and no control line.
* ``tbx_counters`` has 3 drawable datapath lines, and the faults on two of them (M286, M287) did not compile.
* ``tbx_qmon`` has 2 drawable control lines and 1 datapath line, and ``tbx_result_buf`` 2 datapath lines and no control line.
* ``tbx_settings`` has 2 drawable control lines.

Of the 73 capture rows, 65 are caught by their unit testbench. M229 is caught only by the event store's own assertion that the header counts settle by t_r, because the flag that it changes feeds nothing else. Eight are proved equivalent as described below. Three survived their testbenches at first, and each got the stimulus that catches it:

* M252 drops the reset of the frame builder's pending-records flag, which then never holds back a take. The frame builder testbench now offers a suppressed EVENTS-mode frame at t_r + 1 while the records of a frame taken late are still arriving, which the demodulators' timing allows, and the mutant takes it at once.
* M261 enables a frame-store RAM on a top-row write as well, and the top row's index wraps to RAM row 0 of the bank, so the write lands there too. It corrupts a beat only when the store holds more than 48 of its 51 beats at 64 tones (768 of 771 at 1,024 tones). The frame builder testbench now stalls the stream after a reset until a whole record format 1 frame waits in the store.
* M265 loads the held word 0 of a table entry on every completed access, so any access between the two words of a table write changes the entry that word 1 writes. The register testbench now places reads, writes and a rejected word 0 write between the two words.

The capture rows were run with ``scripts/run_mutants.py --only``, three at a time, in 239 s of wall time and 692 s of CPU, about 9.5 s a row with the shared vectors of seven unit testbenches. ``make mutants`` grows by about that much, and the counts of the older rows below are those of their last full run, less the fourteen rows whose lines the capture changes removed.

Of the 15 rows drawn or added since (M293 to M309 less the two refused), 13 were caught by their tests at once. M302 is among them, but it is caught only by the loop's own assertion that no pulse record is used. On a copy of the tree with that assertion removed, ``case-capture_track_rest`` passed with M302, because the pulse records within the outlier limit move the estimate too little for a move, while ``unit-track`` caught it in its comparison of the tracking passes. M303 was caught on that copy by both, the case through the moved tone's DAC words. The case alone therefore does not see a gate that lets pulse records within the outlier limit into the estimate. Two rows survived, and each got a proof or a test:

* M304 widens the coincidence history from 256 to 512 windows. No event's trigger window lies more than 254 windows back, because a pulse ends within the maximum length of 255 records and a new epoch clears every pulse, so no test can catch it. SymbiYosys proves it equal to the design by 1-induction on a miter of the event store at 64 tones (``dv/mutants/equivalence/M304.sby``), which reads the mutated package under a name of its own and relates every final slot of one history to the slot of the same window in the other. The miter assumes that completed windows are numbered one after another, that each drain sends its pairs from first to last and closes before the next drain starts, and that no event's trigger window lies more than 255 windows back. No tool checks these facts of the drain schedule and the capture unit. The proof took 50 s, and the same miter fails its induction step on a copy whose lookup takes ages 2 and 3 as not recent, and on the mutant with the age bound raised to 300.
* M309 narrows the registered aborted count by two bits, which loses only counts of 512 or more. The pulse unit vectors at 1,024 tones now start a pulse on nearly every idle tone in the window before the forced clearing, which then aborts 574 pulses, and the generator refuses stimulus whose largest clearing aborts no more than half the tones. ``unit-pulse`` catches M309 with these vectors, and the 64-tone vectors are unchanged.

``scripts/run_mutants.py``, which ``make mutants`` runs, was then run on the whole table of 254 rows at commit ``7da9608``, three at a time on a machine shared with other jobs at a load of about 25, in 1,688 s of wall time and 4,837 s of row time. Every row but M304 was caught, proved or waived, and M304 is proved since. The rows of ``unit-pulse``, M308 and M309 among them, were run again after the timing fix with the new vectors (``scripts/run_mutants.py --only``), and all 14 were caught in 21 s. The 13 new rows of the whole run took 428 s of its row time, about 9% of the whole, and M308 and M309 take 3 s each, so the CI run of ``make mutants`` grows by about a tenth, roughly 100 s at its last 1,092 s. After the drain start moved, the 31 rows of the capture unit, the event store, the top level and the top-level capture cases were run again (``scripts/run_mutants.py --only``) in 81 s. M310 and every other row of them was caught, apart from the proved M227, M228 and M304.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1

   * - Outcome
     - Faults
   * - caught by its test
     - 217
   * - proved equivalent to the design (``scripts/prove_mutant.py``), by eqy or by a SymbiYosys miter
     - 31 (M04, M34, M45, M68, M94, M62, M92, M50, M84, M103, M106, M85, M52, M105, M115, M119, M175, M176, M163, M164, M156, M201, M227, M228, M231, M234, M236, M237, M239, M272, M304)
   * - waived, with the reason in ``dv/mutants/waivers.txt``
     - 2 (M10, M22)
   * - survived
     - 0

``make mutant-proofs`` reruns every proof that ``dv/mutants/equivalent.txt`` records, ``PROOF_JOBS`` at a time (3 by default) with an hour's limit each, and fails on a proof that does not finish, does not hold or whose line is gone. A proof can take several GB, so set ``PROOF_JOBS=2`` on a machine that also runs synthesis or other proofs. The run takes too long for CI, so it runs before a release. Its last result is in the README's mutant row. On release 1.1 (commit ``b23c0ec``, whose RTL, macro models, table and proof configurations are those of the release) it proved all 24 in 80 minutes, three at a time on a machine shared with other jobs. The longest were M52 (42 minutes), M85 (34), M84 (28) and M105 (23).

M04 is proved on the package's clamp function alone, for every argument, since the front end, the analysis bank and the channel sums all call it, and it takes seconds. M45 changes the reset value of a flag that only matters once a sweep has started, and GO sets it. The partitions of eqy match that flag between the copies and cannot prove it, so M45 is proved by k-induction on a miter of the sweep sequencer and its mutant, whose invariant holds every register of the two copies equal but the flag, and the flag equal once a sweep runs. The same miter fails at its second step on a copy in which GO no longer sets the flag. M10 changes a reset value that copies zero parameters onto zero parameters, and M22 runs a loop one index past its arrays, whose assignments SystemVerilog discards. The tool did not finish on either unit, so both stay waived.

The survivors of the last draw change a reset value, drop bits in an assignment narrower than the slice, run a loop one index past an array, read an unused table entry, or change read data that is never passed on, and each is proved as M04 or M45 is. The miters rest on facts that the tools do not check, which matter when you change these units:

* M62 drives ``frame_ready`` and ``event_ready`` from flops that are low in reset and in the first cycle after it, as the bank states of ``tbx_demod`` and ``tbx_event`` make them. Every other input of the frame builder, the event stream and the header of the waiting window frame among them, is free, so the proof covers the event frames too.
* M84 and M85 start both copies in reset from one power-up state and compare the reference delay's input word rather than its output. M85 also assumes that a landing follows a staging write of every tone since reset, which the staging pass guarantees.
* M52 is proved by eqy with the parity stages and the transform's valid pipe unmatched and an induction nine cycles deep, which covers every cycle from the ninth after reset on. The base case of eqy did not show a reset-value difference on a trial fault (the reset value of ``ovr_q``, which the proof left undecided), so the first nine cycles rest on the valid pipe being cleared by reset.
* M163 and M164 leave the pulse qualifier out and tie its outputs between the copies, which its inputs, all compared, allow.
* The miters are proved at 64 tones, and the register file's proof (M105) at its default configuration, the product build.
* M201 is proved on the tone estimator alone, in a wrapper with 20-bit estimate ports, from the estimate in at stage 3 to the estimates out at stages 13 and 16. That ``tbx_track`` stores the estimate in its state word, reads it back only with the word's valid bit and gives it to the host sign-extended rests on reading the code, and so does the state word taking the same memory shape at both widths in both builds.
* The configurations of the event store and the tracking unit read the banks that are macros as black boxes, so they compare what the copies write to the macros but not what the macros hold.

Each miter of release 1.0 was run on a copy with a real fault and does not pass there: M62 fails with a take flag that never grants, M84 and M85 fail their induction step with a run flag held high and an inverted group match. The group match has since been dropped, and M85 fails its induction step with the group staging flag taken one cycle early. The eqy configurations of M68, M94, M103 and M105 fail on a copy with a real fault in the same line or unit (for M105, a read decode that never answers a read). M106 uses the configuration of M94.

The capture survivors are proved by eqy, and M304 by a miter of the event store (see M304 in ``dv/mutants/equivalent.txt``). M227 and M228 share one configuration of the event store, and M231, M234 and M236 one of the tracking unit. Each reads both builds in one wrapper, an instance of each. M237 and M239 use the configuration of M115, and the configuration of M272 binds the capture page in a wrapper as that of M119 binds the tracking page. The configurations of M237, M239 and M272 fail on a copy with a real fault in the same line (a reversed bound test for the first two, the hold-off slice moved up by one bit for M272), and that of M227 and M228 leaves the partition of the previous window's slot unproved on a copy that subtracts two there.

Proofs on the capture tree
~~~~~~~~~~~~~~~~~~~~~~~~~~

Five configurations had to follow the capture change and the timing work after it. The miter of M62 drives the frame builder's event ports and holds the frame store of ``tbx_pkt_fifo`` equal between the copies. The wrapper of M201 follows the estimator's renamed stage ports and its new pulse, tracking and measurement ports, and its deep strategy is 15 cycles deep for the 13 stages from the estimate in to the last estimate out. The miters of M163 and M164 hold the time base's capture setting equal, and the configuration of M105 reads the capture page and leaves its requests unmatched as it does those of the other pages. It also leaves the doubled remainders of the staging divider unmatched, because on a copy with a fault two of them merged in one copy only and partitioning stopped on a bit with two matches. The register file of the final RTL decodes its unit selects in the setup cycle, and the configuration does not prove M105 on it (see below). Each changed configuration was run on a copy with its mutant and one real fault more, and none passes:

.. list-table:: Fault checks of the changed configurations
   :header-rows: 1

   * - Proof
     - Added fault
     - Result
   * - M62
     - an event frame taken without the take flag (``tbx_pkt``)
     - the induction step fails, and a bounded run of 8 cycles from reset finds the outputs apart in the fourth
   * - M201
     - a low target clamped to the positive bound (``tbx_track_tone``)
     - the partition of ``estimate_13`` fails
   * - M163
     - the capture setting never loaded at a window start (``tbx_time``)
     - the induction step fails on the capture setting and the outputs
   * - M164
     - the capture setting's reset value inverted (``tbx_time``)
     - the base case fails in the first cycle after reset
   * - M105
     - the PPS page's read decode answering writes only (``tbx_pps_regs``)
     - not meaningful, the configuration does not prove M105 on the final RTL

The configuration of M105 was first run with two faults on the capture page's read path, the read data taken from the tracking page in ``tbx_regs`` and the page's read data held at zero. On both, eqy stopped while partitioning, before any proof, which led to the unmatched remainders above. No capture-page fault was run on the final configuration.

The proofs were run with ``scripts/prove_mutant.py``, the script that ``make mutant-proofs`` calls, with its limit of an hour, one row at a time in two queues, so two proofs ran at once. Each ran on a copy of the commit that the table below names, taken from git. No single ``make mutant-proofs`` run was made on this tree. The final RTL is that of commit ``91e5e24``. Where the RTL of a listed commit differs from it, it differs only in ``tbx_adcfe``, ``tbx_csum``, ``tbx_pkg``, ``tbx_pulse``, ``tbx_top``, ``tbx_regs`` and ``tbx_main_regs``, and never in the file that the mutant changes. The package gained the clip test, which only the front end and the channel sums call. No configuration reads ``tbx_pulse`` or ``tbx_top``, only that of M50 reads ``tbx_adcfe``, and only that of M105 reads ``tbx_regs`` and ``tbx_main_regs``. M50 was proved on the final front end, and M105 was not proved on the final register file (below). The machine was shared with synthesis and other proofs, at a load of 17 to 29 on 8 cores until about 18:00 and of 4 to 9 after it, so the times vary with the load and are not comparable with each other or with those of release 1.1.

.. list-table:: Mutant proofs on the capture tree (``scripts/prove_mutant.py``)
   :header-rows: 1

   * - Mutant
     - Mutated file
     - Prover
     - Commit
     - Time (s)
     - Result
   * - M04
     - ``tbx_pkg``
     - eqy
     - ``65f3ee6``
     - 1
     - proved
   * - M34
     - ``tbx_time``
     - eqy
     - ``65f3ee6``
     - 112
     - proved
   * - M45
     - ``tbx_sweep``
     - SymbiYosys
     - ``65f3ee6``
     - 1
     - proved
   * - M68
     - ``tbx_pps_regs``
     - eqy
     - ``65f3ee6``
     - 25
     - proved
   * - M94
     - ``tbx_stage``
     - eqy
     - ``65f3ee6``
     - 128
     - proved
   * - M62
     - ``tbx_pkt``
     - SymbiYosys
     - ``1c743be``
     - 359
     - proved
   * - M92
     - ``tbx_fft16``
     - eqy
     - ``65f3ee6``
     - 436
     - proved
   * - M50
     - ``tbx_adcfe``
     - eqy
     - ``65f3ee6``
     - 83
     - proved
   * - M84
     - ``tbx_tone``
     - SymbiYosys
     - ``1c99d3c``
     - 1,385
     - proved
   * - M103
     - ``tbx_settings``
     - eqy
     - ``65f3ee6``
     - 28
     - proved
   * - M106
     - ``tbx_stage``
     - eqy
     - ``65f3ee6``
     - 126
     - proved
   * - M85
     - ``tbx_tone``
     - SymbiYosys
     - ``1c99d3c``
     - 1,321
     - proved
   * - M52
     - ``tbx_anly``
     - eqy
     - ``1c743be``
     - 1,123
     - proved
   * - M105
     - ``tbx_pps_regs``
     - eqy
     - ``003e0b8``
     - 893
     - not proved
   * - M115
     - ``tbx_track_tone``
     - eqy
     - ``65f3ee6``
     - 17
     - proved
   * - M119
     - ``tbx_track_regs``
     - eqy
     - ``65f3ee6``
     - 57
     - proved
   * - M175
     - ``tbx_result_buf``
     - SymbiYosys
     - ``65f3ee6``
     - 3
     - proved
   * - M176
     - ``tbx_result_buf``
     - SymbiYosys
     - ``65f3ee6``
     - 4
     - proved
   * - M163
     - ``tbx_time``
     - SymbiYosys
     - ``65f3ee6``
     - 6
     - proved
   * - M164
     - ``tbx_time``
     - SymbiYosys
     - ``65f3ee6``
     - 6
     - proved
   * - M156
     - ``tbx_stage``
     - SymbiYosys
     - ``65f3ee6``
     - 526
     - proved
   * - M201
     - ``tbx_pkg``
     - eqy
     - ``65f3ee6``
     - 84
     - proved
   * - M227
     - ``tbx_event``
     - eqy
     - ``1c743be``
     - 939
     - proved
   * - M228
     - ``tbx_event``
     - eqy
     - ``cb6b067``
     - 1,604
     - proved
   * - M231
     - ``tbx_track``
     - eqy
     - ``65f3ee6``
     - 773
     - proved
   * - M234
     - ``tbx_track``
     - eqy
     - ``65f3ee6``
     - 794
     - proved
   * - M236
     - ``tbx_track``
     - eqy
     - ``65f3ee6``
     - 794
     - proved
   * - M237
     - ``tbx_track_tone``
     - eqy
     - ``65f3ee6``
     - 16
     - proved
   * - M239
     - ``tbx_track_tone``
     - eqy
     - ``65f3ee6``
     - 16
     - proved
   * - M272
     - ``tbx_capture_regs``
     - eqy
     - ``65f3ee6``
     - 84
     - proved
   * - M304
     - ``tbx_pkg``
     - SymbiYosys
     - ``1c743be``
     - 39
     - proved

M105 is not proved on the final RTL. It was proved on ``65f3ee6`` in 1,037 s, with the register file from before the timing fix of its read path. On ``91e5e24`` the configuration left one partition (``apb_rsp``) unproved in 929 s, and with the unit selects, read selects and access phase flops unmatched (commit ``003e0b8``, the table's row) 37 partitions unproved in 893 s, so ``make mutant-proofs`` fails on M105 until its configuration follows the new register file. The other 30 proofs passed, and none ended undecided or past its limit. The longest were M52 (30 minutes on ``1c99d3c``, 19 on ``1c743be``), M227 (28 and 16), M228 (27), M84 (23) and M85 (22), all but the reruns under the heavier load.

Faults of square-wave excitation and crest-factor control
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lines added or changed since release 1.2 (``--since bb28a66``) were drawn file group by file group, each with the test that checks it, seed 1221:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 6 crest=unit-crest:rtl/tbx_crest.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 6 search=cases-search:rtl/tbx_search.sv,rtl/tbx_step_arm.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 6 crestregs=cases-crest:rtl/tbx_crest_regs.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 4 lane=unit-tone:rtl/tbx_tone_lane.sv,rtl/tbx_tone.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 4 stage=unit-tone:rtl/tbx_stage.sv,rtl/tbx_table.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 4 settings=unit-regs:rtl/tbx_settings.sv,rtl/tbx_change.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 4 pages=unit-regs:rtl/tbx_main_regs.sv,rtl/tbx_track_regs.sv,rtl/tbx_regs.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1221 --count 2 sweep=cases-sweep:rtl/tbx_sweep.sv
   python3 scripts/draw_mutants.py --since bb28a66 --seed 1222 --count 1 synth=cases-crest:rtl/tbx_synth.sv

``cases-square``, ``cases-plan``, ``cases-crest`` and ``cases-search`` run every 64-tone case of their feature, and ``build-product-case-%`` lets a row run a 1,024-tone case. The draw gave M320 to M356, and six of its faults did not compile (part-selects and indices moved outside their arrays). Datapath draws with seeds 1301 to 1313 replaced them with M357, M360 and M361. Five of the replacements did not compile either: a first crest replacement, whose index fell below zero, and four lane faults (M358, M359, M362, M363). The 11 lines are listed in ``dv/mutants/refused.tsv``. Every drawable datapath line of the lane is an index that the first operator moves outside its array, so the lane has one datapath row (M340), and the tap of ``tbx_synth`` has none. M345 and M360 are the datapath rows of the staging pass's dither.

Of the 34 new rows that stand, three survived their first test and moved to a test that reaches their line (M329 to ``product-case-search_saturate_1024``, M333 to ``cases-square``, M334 to ``cases-search``), or were caught after ``crest_registers`` gained a write of another crest register with bit 0 set while OVER is set (M335). Four are equivalent and proved: M323 and M361 in ``tbx_crest``, M340 in the lane and the moved row M45 (see ``dv/mutants/equivalent.txt``). The M340 configuration fails on a copy whose square value is taken one stage early, and the new M45 miter fails its base case on a copy whose GO clears the first-step flag.

The change moved 81 rows of the table with their lines (``scripts/follow_mutants.py bb28a66``). M45 and M80 followed the sweep's start count into ``tbx_step_arm``, and the rewritten lines of M276, M281 and M300 took the same faults on their new text. The configurations of M94 and M106 (the staging divider's wrapper takes the plan), M119 (the tracking page's wrapper takes the held excitation write and the search's status) and the miters of M84 and M85 (the lane's mode and square registers, 931 s and 1,151 s) and M156 (a free plan into the staging pass, 438 s) were brought to the new RTL and proved again by ``scripts/prove_mutant.py``, with M34, M103 and M163, which needed no change. M105's configuration now reads the arming, the search and the crest page, but M105 stays unproved as before. The other proofs were not rerun on this tree.

The baseline update of ``tbx_pulse_tone`` was later split into two halves with a registered carry. ``scripts/follow_mutants.py 20e732b`` moved the file's six rows with their lines, and a draw on the changed lines gave M364 to M366, all datapath rows, because the changed lines hold no control keyword. All three are caught by ``unit-pulse``:

.. code-block:: sh

   python3 scripts/draw_mutants.py --since 20e732b --seed tabuaeran --count 3 pulse=unit-pulse:rtl/tbx_pulse_tone.sv

The drawer numbers new rows past every id in the table and every id that ``dv/mutants/refused.tsv`` records, so a refused draw's id is never given to another fault.

Continuous integration
----------------------

CI runs ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and ``mutants`` side by side from ``.ci/run``. It makes one job server with a slot per core, and every make, suite script and proof script under it takes a slot for each job it starts. The proofs run outside the job server on half the cores, because each has a limit of 240 s, and when the last proof ends its slots are handed to the job server. Every simulation runs and compiles on one thread in CI, so a slot is a core. The six targets must finish within half an hour.

Each target writes its log to ``build/ci/<target>.log``. CI prints the log when the target ends, with the target's wall time and its CPU time (user and system time of every process that it waited for), then a table of both times per target and the totals. A failing target does not stop the others. CI fails when any target fails and closes with ``ci: N passed, M failed``.

The work is ordered and shared as follows:

* ``test`` starts the targets that took longest in the previous run first, from ``build/logs/durations.tsv``. Without that record it starts the 1,024-tone cases, the two-chip test and the long unit testbenches first.
* ``mutants`` starts the mutants of the slowest tests first. It generates the vectors of each unit testbench once, from the tree's own generators, and the mutants of RTL files copy them (``UNIT_VECTORS``). The generators read nothing under ``rtl/``, and two runs of each gave identical files.
* ``formal`` starts the longest proofs first.
* ``coverage`` builds every testbench at once through the job server, the register testbench first, and starts each run as soon as its own testbench is built. The model of the register testbench is compiled at ``-O0``, because the testbench's tasks are inlined at every call into about 37 MB of C++. The coverage points are written by Verilator, so the compiler's level cannot change them, and the runs of models built at ``-O0`` and ``-O1`` wrote identical coverage files.
* The simulator keeps each compiled testbench in ``build/sim-cache`` and compiles it again when a source or an option changes, so the cases of one testbench compile it once. Each mutant has its own tree and cache.

The figures below are CPU times (user and system), which the load of a shared machine changes little. They were measured on the tracked design while other jobs kept a load of 20 to 40 on the 8 cores.

.. list-table:: CPU time of the changed steps
   :header-rows: 1

   * - Step
     - Before
     - After
   * - C++ of the register coverage testbench
     - 629 s at ``-O1``. The default ``-Os`` took 660 s of wall time on 4 cores in the last CI run, and its largest file took 1.8 times as long as at ``-O1``
     - 209 s at ``-O0``, with a run of 21 s instead of 5 s
   * - One 64-tone case, compile and run
     - 9 to 10 s
     - 2.4 to 3.5 s from the cache
   * - Compile of the 64-tone testbench
     - 10.2 s on the simulator's own thread count
     - 7.0 s on one thread
   * - Vectors of the mutants' unit tests
     - about 860 s, generated for every mutant
     - about 70 s, generated once a unit

Verilator's conversion of the register testbench takes 171 s of CPU on one thread before its C++ is compiled. That conversion, the compile and the run make the longest chain of ``coverage``.

On release 1.2, ``.ci/run`` from a clean clone with an empty HOME passed in 887 s of wall time on the 8-core machine, with a synthesis of the 64-tone build running beside it for about three minutes:

.. list-table:: CI run of release 1.2
   :header-rows: 1

   * - Target
     - Wall time
     - CPU time
   * - ``lint``
     - 56 s
     - 46 s
   * - ``test`` (182 targets)
     - 729 s
     - 1,849 s
   * - ``elab``
     - 7 s
     - 7 s
   * - ``coverage`` (141 runs)
     - 887 s
     - 2,432 s
   * - ``formal`` (22 proofs)
     - 50 s
     - 155 s
   * - ``mutants`` (250 faults)
     - 857 s
     - 1,788 s

On release 1.1 the schedule needed the machine to itself, because at a load of 15 to 45 from other jobs the four longest proofs ran past their 240 s limit. On release 1.2 the longest proof took 33 s.

Not checked
-----------

* A write with ``pstrb`` not all ones inside a running case, because the case format has no field for it. The closing transfers check it once per run.
* A csum clip at the top level. At 64 tones a channel holds 4 tones, whose sum cannot reach 16 bits, so ``clip_in_phase`` reaches synthesis clips only. The synthesis unit testbench covers csum clips at 1,024 tones.
* The csum clip count around a counter load at the top level, for the reason above. ``pps_clip_before_load`` covers the synth clip count, and the model's tests cover both rules.
* A pulse that begins in the cycle in which ``PPS_CONFIG`` enables PPS, and counter reads within 5 cycles of a PPS event, which the model leaves unchecked.
* A fault in one term of the loop's pulse gate. The generator's check on ``capture_track_rest`` turns the whole gate off, so that a pulse record is both usable and an outlier candidate, and the model has no run with only one of the two terms gone. Such a fault is caught only when the case's counter reads and frames show it.
* ``GLITCHES`` after a monitor settings write that the case leaves to the run. The model leaves such reads unchecked, and the post-run check does not read the counter.
* A monitor settings write while frames flow from a random start or on a netlist, since ``monitor-switch`` runs only the RTL from reset.

# Tabuaeran-FMUX

Tabuaeran-FMUX is a frequency-multiplexed readout engine for one feedline of superconducting resonators, written in SystemVerilog. It drives up to 1,024 tones through a 16-channel, 2x-oversampled synthesis filter bank at 450 MHz (four converter samples per cycle), takes the returning signal through the matching analysis bank, demodulates every tone by the sign bits of its own generator, judges every tone's output against its own running statistics, and sends one CRC-protected frame of I, Q and flags per window on AXI4-Stream. A resonance-tracking loop can keep every tone on its resonator by moving its frequency word in whole bins, and then each record also carries the offset in force. In photon-pulse capture mode it watches every tone's resonance window by window and sends one event per pulse in an event frame, beside the window frames or instead of them. The tones can also be square waves formed from the signs of each tone's angle, and a seeded phase plan, a crest meter at the DAC and a search over plan seeds keep the composite's peak down in either mode. You control it over APB4, and a PPS input starts several chips on the same sample.

```
 APB4 --> tbx_regs (registers, tone table, staging, sweep) -----+
 PPS  --> tbx_time (sample counter, PPS, window sequencer) +     |
                                                         v       v
 tbx_tone --> tbx_csum --> tbx_synth --+--> DAC port
 (CORDIC or    |                       +--> tbx_crest (peak, power, saturations per window)
  square)      +-- clip sideband ------^
    |                                  | loopback tap
    | reference signs and sideband     v
    | (reference delay)  ADC port --> tbx_adcfe --> tbx_anly
    v                                                  |
 tbx_demod <-------------------------------------------+
    | drain, two tones a cycle
    v
 tbx_track (resonance tracking) --> double-buffered result buffer
    |     ^    | tracking passes to the staging pass in tbx_regs
    |     | pulse bits
    v     |
 tbx_pulse (photon-pulse trigger) --> tbx_event (event store, coincidence veto) --+
    |                                                                            | event frames
    v                                                                            v
 tbx_qmon (running mean and variance, k-sigma flags) --> tbx_pkt (frames, CRC-32, one-frame FIFO) --> AXI4-Stream
```

## Releases

Release 1.2 (2026-12-21) is the current release. After it, main also carries square-wave excitation and crest-factor control, complete in the RTL and the tests but not yet closed as a release:

- the square generator in the tone lanes (`tbx_tone`, `tbx_tone_lane`), the excitation mode as a held setting, the phase plan in the staging pass (`tbx_stage`) and the change control with the PLAN bit of `COMMIT`, the crest meter `tbx_crest` with its tap in `tbx_synth`, the search sequencer `tbx_search` beside the sweep sequencer, whose window-start arming the two share (`tbx_step_arm`), and the crest page `tbx_crest_regs`, with their registers in `sw/tbx_regs.h`
- their specification ("Square-wave excitation and crest-factor control" in `doc/datapath.rst`, "Crest registers" in `doc/interface.rst`) and their review findings in `doc/design_review.rst`
- their bit-accurate model (square tones, dither, meter, search, with the square-mode pair rule in the tone-set generator), the square mode of the float64 chain, a unit testbench of `tbx_crest`, square tones and plans in the tone unit testbench, 25 top-level cases (two at 1,024 tones), the square-mode noise-floor and crest-factor figures (three more cases at 1,024 tones), and seeded faults on the new and changed lines

The whole flow has been run on this tree: synthesis of both builds, the layout of all 15 units of the 64-tone build with `tbx_crest` as a unit of its own, joined timing, and the equivalence and gate-level runs with the three gate-level cases of release 1.2. The rest of the closure of release 1.3 (a gate-level run of a square-mode case with a search, cover points and proofs of the search and the meter, seeded faults on every changed line, and the release itself) has not been done.

Release 1.2 adds photon-pulse capture to release 1.1:

- the capture mode in the RTL (`tbx_pulse` with `tbx_pulse_tone`, `tbx_event`, the event frames, output select and window-frame suppression in `tbx_pkt` with its frame store in `tbx_pkt_fifo`, the pulse gate in `tbx_track` and `tbx_qmon`, the held capture setting, and the capture page `tbx_capture_regs` with the per-tone capture region), with its registers in `sw/tbx_regs.h`
- its specification ("Photon-pulse capture" in `doc/datapath.rst`, "Capture registers" in `doc/interface.rst`) and its review findings in `doc/design_review.rst`
- its bit-accurate model, photon pulses in the resonator plant of the converter model, unit testbenches of `tbx_pulse` and `tbx_event`, top-level capture cases at 64 and 1,024 tones, the pulse-detection figure, and a frame checker that takes every window's kind (capture setting, output select, and which frames are expected, suppressed or may be dropped) from the model
- case checks that the pulse gates of the loop and the monitor change what the model predicts, and a deliberate fault in a copy of a case's expected files that the frame checker must flag
- cover points of the capture phases and their transitions, unbounded proofs of the event store and of the frame choice between the two kinds, bounded proofs of their order, and the capture draw of seeded faults
- synthesis of both builds, the layout of all 14 units of the 64-tone build, `tbx_pulse` and `tbx_event` with their RAMs among them, equivalence and gate-level runs with a capture case, and joined timing, which misses on the release tree (see Known issues)
- the register file's unit and word selects decoded in the setup cycle, which takes the read select off the 64-tone build's critical path, and the event store's drain start taken from the capture unit, so that the top level holds no gate
- unbounded proofs, with helper properties, of the result hand-off, the frame builder's streams of both record formats, its order and the PPS qualifier, which were bounded or slow before
- the channel sums and the front end's clip test on the package clamp, and one vector reader and watchdog for every unit testbench

Release 1.1 (2026-12-21) adds the per-tone resonance-tracking loop to release 1.0:

- the loop in the RTL (`tbx_track` with `tbx_track_tone`, and the drain, tracking pass, tracking landing, record format 1 and tracking register page in the units around it), with its registers in `sw/tbx_regs.h`
- its specification ("Resonance tracking" in `doc/datapath.rst`, "Tracking registers" in `doc/interface.rst`) and its review findings in `doc/design_review.rst`
- its bit-accurate model, a resonator plant in the converter model for closed-loop cases, unit testbenches, 42 top-level tracking cases (two of them at 1,024 tones), 24 cover points, formal proofs of the tracking-change protocol, and seeded faults on every changed file
- the 64-tone layout of every unit of the tracked design with joined timing, equivalence and gate-level runs with a tracking case, and synthesis of both builds
- CI targets that run side by side under one job server

Release 1.0 (2026-12-21) contains:

- the RTL of the 1,024-tone product build and the 64-tone reduced build (`rtl/tbx.f`, `rtl/tbx_small.f`) and the register header `sw/tbx_regs.h`
- the user guide in `doc/`
- the bit-accurate reference model, the unit testbenches, the top-level cases, the formal proofs and the seeded faults with their equivalence proofs (`dv/`)
- the synthesis, layout, joined-timing, equivalence and gate-level flow (`syn/`, `tools/`)

## Features

- 1,024 tones (64 in the reduced build), each with a mod-N mixed-radix phase accumulator, phase offset, amplitude shift and enable, and a pipelined three-iteration CORDIC with 6-bit outputs.
- Channel sums with headroom shift, saturation and clip counting; 16-point transforms and 128-tap polyphase synthesis and analysis banks, flat to 0.05 dB over +/-84 MHz.
- Front end with input select (ADC, digital loopback, or both summed), DC-offset tracking, I/Q correction and over-range capture stretched over the analysis support.
- Sign demodulators with 32-bit saturating accumulators, a reference delay of 28 to 255 channel samples, window flags for over-range, clip and reconfiguration, and a double-buffered result buffer.
- Frames with sequence number, epoch, timestamp and CRC-32; a one-frame FIFO that drops whole frames and counts them.
- Two-bank tone table with staging, landings on one window boundary in both paths, epochs, and rejection of illegal requests with `pslverr` and sticky error bits.
- A sweep sequencer that steps every frequency word by a signed step every K windows, each step landing on exactly its K-th window start, then holds or returns.
- Headroom and front-end settings written while windows run are held and land at the next window start with a new epoch, so every window they reach is flagged.
- A quality monitor with per-tone running mean and variance in SRAM, a k-sigma decision without square root or divide, warm-up, substitution by the mean, restart after consecutive flags or a new epoch, and a glitch counter.
- PPS qualification (minimum width, period and tolerance, missing pulses, re-acquisition, capture) and a start armed on a qualified pulse that loads the sample counter, so chips fed the same PPS and program drive the same samples cycle by cycle.
- A resonance-tracking loop (`tbx_track`) on the demodulators' drain, two tones a cycle: per tone a calibrated error Im(eta x z), an outlier test with a run count that re-acquires after a lasting jump, a filtered estimate of the resonance with gain shift and bound, and a decision with hysteresis and maximum step. A move is staged by a tracking pass and lands at a window start without a new epoch or a reconfiguration flag, so only the records of the moved tones around the landing are marked. Modes OFF, RUN and HOLD, exclusion with the sweep, cancellation by a commit, and a return to OFF that puts every tone back on its table word.
- While the loop is on, frames carry 12-byte records with the offset in force, flag bit 7 marks the records around a retune, and the quality monitor re-seeds a retuned tone's mean instead of flagging it.
- Photon-pulse capture (`tbx_pulse`, `tbx_event`), two tones a cycle on the same drain as the loop: per tone a baseline of the resonance position m = 256 p + e with warm-up, a trigger above a per-tone threshold with a programmed polarity, the pulse followed to its end or to a maximum length, hold-off, and a new warm-up after a truncated pulse. Each pulse gives a 16-byte event (tone, trigger window, length, peak and its position, area, baseline, flags), and the records of a pulse are kept out of the loop and the monitor's statistics. A coincidence veto marks windows whose triggers together with a neighbour's exceed a limit, and three event banks keep every started event frame whole. The output select sends window frames, event frames or both, and window frames are suppressed, not dropped, in EVENTS mode.
- Square-wave excitation: in SQUARE mode each tone is (+/-24, +/-24) from the top two bits of its angle, scaled and gated as a CORDIC tone, and the same bits are its reference signs. The mode is a held setting that lands with a new epoch, and it is refused while the loop is on. The case generator keeps square-mode tone sets free of collisions for every excitation and reference harmonic pair with \|n m\| <= 15, including the neighbouring-channel mapping.
- Crest-factor control: a phase plan adds a seeded xorshift32 dither to every tone's offset in every staging pass, and lands through the change control like a commit. The crest meter (`tbx_crest`) measures each window's peak before the output saturation, its 50-bit power, its saturated DAC samples and its channel-sum saturations, with a sticky maximum and a peak limit with its counter. A search tries up to 16 seeds, each for exactly two windows, ranks them by saturations and then peak, and lands the best.
- A register header for software in `sw/tbx_regs.h`.

## Documents

The user guide is in `doc/` (reStructuredText): `index.rst` (overview), `datapath.rst` (numerics and timing, exact enough to reproduce every frame), `interface.rst` (ports and registers), `verification.rst` (test plan), `formal.rst` (proofs), `implementation.rst` (synthesis, layout and equivalence, with their results) and `design_review.rst` (review findings and their tests).

## Building and testing

The test command is:

```
make lint test elab coverage formal mutants
```

CI (`.ci/run`) runs the same six targets side by side under one make job server with a slot per core. The proofs keep half the cores until they end, because each has its own time limit, and then the other targets take over their slots. In CI every simulation runs and compiles on one thread, so a slot is a core. Each target's log is written to `build/ci/`, and CI prints every log as its target ends, then the wall and CPU time of each target. The suites start the slowest targets, tests and proofs first. You can run the same schedule on your machine with `bash .ci/run`.

| Target | What it runs |
|---|---|
| `lint` | Verilator -Wall and slang on both builds |
| `test` | the model's own tests, every unit testbench, every top-level case at 64 tones (closed-loop tracking cases through a resonator plant in the converter model and capture cases with photon pulses in the plant among them), the two-chip PPS test with and without the loop, the glitch and pulse-detection targets, 13 cases from a random start on two seeds, and the output-path (both record formats, and BOTH mode), sweep, closed-loop, capture, search and longest-window meter cases, the noise-floor figures of both excitation modes and the crest-factor figure at 1,024 tones, several at a time |
| `elab` | synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets |
| `coverage` | the same testbenches built with Verilator coverage, checked for 90% of RTL lines and branches and every cover point |
| `formal` | SymbiYosys proofs of the FIFOs, hand-offs, sequencer, PPS qualifier, tracking-change protocol, event store and frame choice (`doc/formal.rst`) |
| `mutants` | the one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against its test |

The file lists are `rtl/tbx.f` (1,024 tones) and `rtl/tbx_small.f` (64 tones). The tools that run each step, and their versions, are listed in `tools/README.rst`.

A release also runs `make synth pnr pnr-joined equivalence gate-sim gate-sim-routed mutant-proofs`, outside CI. `make synth` synthesizes both builds, and `make pnr` lays out the 64-tone build unit by unit, every unit of `tbx_top` from one configuration (`syn/config.mk`) and one constraint file (`syn/constraints.sdc`). `make pnr-joined` times the routed units joined under the top level, and `make mutant-proofs` reruns the equivalence proofs of the surviving mutants. `doc/implementation.rst` gives the steps and their measured results.

Python 3 with NumPy runs the reference model (`dv/model/`); SciPy is needed only to regenerate the prototype coefficients with `scripts/gen_prototype.py`.

## Measured results

Every figure below names the make target that measured it, on the release tree. The simulation, coverage, proof and mutant figures come from a run of `.ci/run` on commit `2577bf8`, whose RTL and tests are those of the release. The implementation figures (synthesis, layout, joined timing, equivalence, gate-level runs) come from one run of the whole flow on the square-wave tree, commits `5ffae90` and `497d112` (`doc/implementation.rst`, Square-wave design, whole flow, which also keeps the release 1.2 figures), and the mutant proofs from `scripts/prove_mutant.py`, the script of `make mutant-proofs`, run row by row on the commits that `doc/verification.rst` names. The figures of both noise floors, the crest-factor figure, and the second figures of the coverage, proof and mutant rows, come from a run of `.ci/run` from a clean clone with an empty HOME on commit `00976a7`, which carries square-wave excitation and crest-factor control.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Noise floor, 1,024 tones, N = 1,040, 64 windows | every tone within 1.5 dB of the float64 model | 0 tones outside; difference from the float64 model lowest -0.32 dB (tone 317), median 0.09 dB, highest 0.56 dB (tone 434) | `make noise-floor` |
| Output path, 1,024 tones, N = 1,024, 50% ready, record format 0 | no frame lost, last beat within 3,000 cycles of the window end | 21 frames, none lost; worst 1,867 cycles from the demodulators' window end and 2,377 from the generator's (D = 255) | `make product-case-output_latency_1024` |
| Output path, as above, record format 1 (tracking on) | as above | 20 frames of 771 beats, none lost; worst 2,243 cycles from the demodulators' window end and 2,753 from the generator's (D = 255) | `make product-case-track_output_1024` |
| Output path, 1,024 tones, N = 1,024, 50% ready, BOTH mode with about 60 events a window | as above, for window frames | 20 window frames and 20 event frames, none lost; worst window frame 1,895 cycles from the demodulators' window end and 2,405 from the generator's (D = 255); worst event frame 2,025 cycles from the demodulators' window end | `make product-case-output_latency_both_1024` |
| Pulse detection, T_t at 5 sigma of the measurement noise, 1,727 seeded pulses of 8 to 50 sigma | at least 99% of pulses give an event whose trigger window is the arrival window or the next, at most 0.1% of pulse-free records trigger | 1,727 of 1,727 pulses (100%); 0 of 44,822 pulse-free records (0%); every event and pulse bit bit-exact with the model | `make pulse-target` |
| Glitch monitor, k = 5, 200,000 seeded Gaussian samples | at least 99% of glitches peaking above 8 sigma flagged, at most 0.1% of clean samples flagged | 756 of 756 glitches above 8 sigma flagged (100%); 5 of 174,311 clean samples flagged (0.0029%); every record bit-exact with the model | `make glitch-target` |
| Square-mode noise floor, 1,024 tones free of square-mode pair collisions, N = 1,040, 64 windows, digital loopback with white noise at the ADC model | every tone within 1.5 dB of the float64 model | 0 tones outside; difference from the float64 model lowest -0.34 dB (tone 988), median 0.10 dB, highest 0.80 dB (tone 915) | `make noise-floor-square` |
| Crest factor, 1,024 equal tones at N = 1,040, SQUARE mode | with the plan off and every offset zero, saturations in every window; a 16-seed search lands the model's pick, whose measured window has no DAC or channel-sum saturation and a per-component crest factor of at most 13 dB | plan off: 7 of 7 windows with a channel-sum saturation (no saturated DAC sample, see Known issues), 14.5 dB; the 16 candidates at 11.19 to 13.30 dB, none saturating; the best (seed 1005) lands with peak 21,047, no saturation and 11.19 dB, every meter and search register bit-exact with the model. Full scale sits 15.0 dB above the composite's rms, not 13 dB (see Known issues). In SINE mode: candidates at 11.37 to 13.22 dB, best (seed 1004) 11.37 dB with no saturation | `make crest-factor` |
| Tracking at rest between bins (closed loop through the resonator plant) | no tracking landing for a tone whose resonance rests between bins, over at least 50 windows after settling | no tracking landing in 57 windows, every frame bit-exact | `make case-track_rest_between_bins` |
| Tracking a slow ramp (closed loop) | the tones follow their resonances | worst distance between tone and resonance after settling 1.195 bins (tone 44) and 1.147 bins (tone 9), every frame bit-exact | `make case-track_ramp_follow` |
| Prototype flatness and rejection | 0.1 dB over +/-84 MHz, 60 dB beyond +/-141 MHz | 0.0424 dB through the analysis bank RTL; 79.9 dB rejection from the coefficients | `make unit-anly`, `scripts/gen_prototype.py` |
| RTL coverage | 90% of lines and branches, every cover point | 99.6% of lines, 98.9% of branches, 68 of 68 cover points (12 on ports and frames, 24 on the tracking loop, 11 on capture frames and registers and 21 on capture states, coincidence, E_max, bank drops, output selects and pulse records), every unit testbench and 64-tone case built with random start values (141 runs); on `00976a7` 99.7% of lines, 99.0% of branches, 68 of 68 cover points (169 runs, no cover point yet on the square-wave features) | `make coverage` |
| Proofs | every proof of `doc/formal.rst` passes within its 240 s limit, and within half of it on this machine | 22 of 22 pass, four at a time in the CI run, in 50 s in all; the longest, the reach covers of the two frame kinds, in 33 s, and the event store proof in 24 s; on `00976a7` 22 of 22 in 58 s, the longest the register file's wait bounds in 56 s (no proof yet of the search or the meter) | `make formal` |
| Mutants | every one-line fault caught, proved equivalent, or one of at most two waivers | 250 faults: 217 caught, 31 listed as proved equivalent, 2 waived (M10, M22), 0 survived; of the 31, M105 is not proved on the release register file (see Known issues); on `00976a7` 287 faults (34 on the square-wave lines and 3 on the split baseline update of `tbx_pulse_tone`): 251 caught, 34 listed as proved equivalent, 2 waived, 0 survived | `make mutants`, `make mutant-proofs` |
| Synthesis at the slow corner, both builds | 450 MHz with no negative slack in the timing report | met: 64 tones +52.4 ps (503,103 cells), 1,024 tones +91.3 ps (1,823,217 cells) | `make synth-small`, `make synth-product` |
| Layout of the 15 units of `tbx_top` at 64 tones, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | met by all 15 units, `tbx_crest` among them: every net routed, no DRC violation; worst setup slack 21.3 ps (`tbx_anly`, WC), worst hold slack 0.28 ps (`tbx_demod`, BC); `tbx_adcfe` is laid out with a 10 ps hold margin and `tbx_synth` and `tbx_crest` with 30 ps | `make pnr`, `make pnr-tbx_crest`, `make pnr-summary` |
| Joined timing of the routed units | no negative setup or hold slack | met: worst setup 92.6 ps (WC, `u_demod/bank_state` through `u_pkt` back into the result buffer's header), worst hold 0.29 ps (BC, inside `u_demod`); see Known issues | `make pnr-joined` |
| Equivalence, 64 tones | synthesized and routed netlists equal to the RTL | met: both equivalent (exit 0), with the glitch rule on clocks and resets off | `make equivalence` |
| Gate-level runs, 64 tones | `loopback_basic`, the tracking case `track_mode_cycle` and the capture case `capture_events_single` pass on each netlist, every control output known after reset | met on the synthesized and the routed netlist: every frame matched the model (11; 17 of which 12 in record format 1; 19 event frames with 6 events), 0 DAC words differ, 0 cycles with an unknown control output; no square-mode case runs at gate level | `make gate-sim`, `make gate-sim-routed` |

## Known issues

- Square-wave excitation and crest-factor control are not closed as a release. The whole flow ran on this tree, but no gate-level run takes a square-mode case or a search, and there are no cover points for the excitation modes, plan commits, search phases and end reasons and the meter's limit, and no proofs of the search or of the meter's split power sum.
- The crest meter does not count a saturation of v inside the synthesis bank, which trims the samples and so the peak without being counted, so a candidate whose composite saturates only there can rank as clean on a trimmed peak. The specification states it, and only `SYNTH_CLIPS` shows such a saturation. The crest-factor figure checks the model's synthesis clip events of the best's window itself.
- The crest-factor figure asks for amplitudes and headroom at which a composite of 13 dB crest factor just reaches full scale. The amplitude shift and the headroom move the level in 6 dB steps, so the nearest setting (shift 2, headroom 0) puts full scale 15.0 dB above the composite's rms in SQUARE mode and 15.8 dB in SINE mode, and one step up every candidate saturates (a model run, not simulated). The figure also asks that the meter report saturated samples in every window with the plan off. Those windows show one channel-sum saturation each and no saturated DAC sample, because the synthesis bank's internal saturation trims the coherent peak first, so the figure's script checks saturations (DAC and channel sum) rather than saturated DAC samples.
- In SQUARE mode a tone's harmonics leave the chip at other RF frequencies, where they can fall inside another resonator's line and come back into the tone's I and Q with weight up to 1/9. No rule on the tone words removes that crosstalk. The loop's calibrations, sweep calibrations and capture thresholds belong to one excitation mode, and capture in SQUARE mode is tested only with a SINE calibration (`case-square_switch_capture`).
- Of the mutant rows listed as proved equivalent, M34, M45, M84, M85, M94, M103, M106, M119, M156, M163, M323, M340 and M361 were proved on the square-wave tree with `scripts/prove_mutant.py`. The others were last proved on earlier trees, and the files they read changed since only where the package gained types. M105 stays unproved.
- After an `EXCITATION` write that applies at once and completes in the first cycle of a channel sample, `EXCITATION_STATUS` bit 0 takes the new mode one cycle later than the interface chapter states. No APB read can complete in that cycle, so the bus never sees it.
- The model leaves some crest-page reads near a state change unchecked: `SEARCH_STATUS` bits 0 to 2 within 8 cycles of GO or of the search's end, and `EXCITATION_STATUS` and `PLAN_ACTIVE` within 4 channel samples of a landing. That the best's change shows as pending from the cycle after the last report cycle is checked only by a model test.
- `make pnr-joined` meets on the square-wave tree, but the frame-take loop is unrepaired. It runs from `u_demod/bank_state` out of `tbx_demod` as the waiting frame's header, through `tbx_pkt`, which forms `frame_take` from it without a register (through the sequence compare of the frame choice), and back into the result buffer's header register in `tbx_demod`. It met by 15.8 ps on the layouts of `d06bbb9`, missed by 297.3 ps on those of release 1.2 and meets by 92.6 ps now, with no change to the handshake, because its delay rests on the hold buffers that each layout of `tbx_demod` puts on it. A path that passes through a unit from port to port is budgeted at each unit's ports, so only the joined timing sees it. The fix is a register in the frame-take handshake between `tbx_pkt` and `tbx_demod`. The joined hold miss of release 1.2 inside `u_synth` (2.9 ps at BC) is gone on this tree, and its cause was not looked into.
- The event store is proved unbounded at 8 tones and E_max = 4 with the coincidence marks cut and the veto off, so the veto is checked only in simulation. The choice between a window frame and an event frame is proved unbounded, but the order of the frames taken is proved only to 20 cycles after reset and whole frames on the stream only to 18 cycles, both shorter than a window frame followed by its own event frame (27 cycles) and than three frames owed (22 cycles). Runs to 28 cycles did not finish within the time limit. Beyond those depths the order rests on the choice proof and on the rule that a frame is taken only into an empty frame store, which assertions check in simulation. Both capture harnesses hold the reset released after the first cycle, and `tbx_pulse` and the per-tone capture region have no proof.
- The capture phase and clearing cover points count the phases that `tb_cover` records as `tbx_pulse` writes each tone back, not the stored state itself, and the stay points do not tell a usable record from an unusable one. There is no point for a pulse that runs past a lowered maximum length, or for one that ends below the end level exactly at the maximum length. `c_active_to_idle` is reached only by `capture_holdoff_zero` and `c_window_windows` only by `capture_output_switch`. A retuned event needs 1,024 tones, which `make coverage` does not build, so `capture_across_landing_1024` requires one instead.
- `make mutant-proofs` misses on the release tree for one row. M105 (a read decode of the PPS page that also answers without an access) was proved on commit `65f3ee6`, but on the register file of the release, which decodes its unit selects in the setup cycle, three configs left one and then 37 partitions unproved. By reading, the page's data still reaches `prdata` only through the registered read select gated by the access, so the fault stays invisible at the ports, but no tool shows it on this tree. The other 30 proofs pass, each on a commit whose mutated file and the files it reads are those of the release (`doc/verification.rst`). `make mutant-proofs` itself was not run as one target: every row ran through `scripts/prove_mutant.py`, which the target calls, two at a time, and M84, M85 and M228 were last proved on `1c99d3c` and `cb6b067`, whose files they read differ from the release only by one added package function that they do not call.
- Files with fewer than three seeded faults of a kind on their lines changed since release 1.1, because they have no more drawable lines of that kind (`doc/verification.rst`, Mutants): `tbx_adcfe` (its change only removed lines), `tbx_change`, `tbx_demod`, `tbx_pkg`, `tbx_time` and `tbx_top` (no control line), `tbx_csum` (one line), `tbx_counters` (one datapath row, two of its three datapath lines did not compile), `tbx_qmon`, `tbx_result_buf` and `tbx_settings`. Sixteen rows left the table this release because their lines were rewritten, two (M298, M299) by the move of the event store's drain start and fourteen by the register file's setup-cycle decode (M05, M07, M25, M47, M48, M131, M132, M133, M136, M139, M140, M197, M198, M266).
- The fault that turns off the usable test of the loop's pulse gate (M302) is caught in `case-capture_track_rest` only by the loop's own assertion that no pulse record is used. With that assertion removed the case passes, because the pulse records within the outlier limit move the estimate too little to cause a move. `unit-track` catches it by its pass offsets. The case generator's check turns the whole gate off at once, so it shows that the gate matters but not that each of its two terms does.
- The proof of M304 (a coincidence history of 512 windows instead of 256) rests on three facts that no tool checks: windows are numbered one after another, each drain closes before the next starts, and no trigger window is more than 255 windows back.
- Once the stored peak of a pulse has saturated at 65,535, a later larger deviation still moves the peak position, and a window with no triggers next to a heavy one is marked coincident, so one hit can mark up to three windows. Both follow the specification.
- At 1,024 tones the parameter RAM of `tbx_pulse` (34 bits a word) maps to the 2048x39 macro and fills an eighth of it, and the six event sub-banks fill half of a 256x128 macro each, because the RAM wrapper has no closer shape.
- The pulse-detection figure is taken on measurements fed to `tbx_pulse`, not through the converters and the banks. The top-level capture cases run pulses through the resonator plant but are too short for the figure.
- The case generator brackets the output timing of event frames as it does that of window frames, so an event frame whose drop depends on output timing that the specification leaves open is only checked when it arrives.
- The model's bracket of the output path is looser than the specification in three places. The early timing drops a window frame that has not started when the next window finishes, and the late one 97 cycles after the next frame's drain cycle t_r, where the block drops it exactly at t_r, so a frame that the block starts between those cycles can be called sent or dropped wrongly. A frame left open still holds the output path in the early timing, so later frames of that timing can start after the block's. The late timing also rests on the queue passing one beat per ready cycle and on the next frame starting by the cycle after the last beat's acceptance. In `capture_stall_empty_both`, and after the third stall of `capture_stall_empty_events`, a stall that begins inside the late timing's 96-cycle allowance leaves one frame open, so the `DROPS` and `CAPTURE_DROPS` reads after it are not checked against the model.
- The frame checker never compares a frame that the model marks `open` in `kinds.txt` (only one in `capture_both_monitor`, past its last listed frame). The two-chip bench does not take event frames, and `unit-frames` has none.
- In the clip part of `capture_flagged` the clip comes with the new epoch of a headroom change, which clears capture, so a clip flag never lands inside a pulse. Only over-range flags are seen inside pulses.
- Code repeated where one piece could serve: the PPS, tracking, capture, monitor and crest pages repeat the offset decode and counter read of each other in their own names (the crest page shares the counter bank `tbx_counters`, and the search shares the sweep's window-start arming `tbx_step_arm`). Two forms of a shared decode in the package were tried, and both lost timing on the register file's read path (the paths from `u_regs/address` in the 64-tone synthesis fell from 74.5 ps to 17.0 ps at the default seed), so each page keeps its own. `tbx_pulse` repeats the region access steps, the busy span and the bank sharing of `tbx_track`, and `tbx_event` the bank states of the result buffer in `tbx_demod`. The unit testbenches of `tbx_track`, `tbx_pulse` and `tbx_event` repeat their two-build top modules and their fault and random helpers.
- A top-level case prints its `PASS` line even when a concurrent assertion of the design failed during the run, so only the simulator's exit status shows the failure. The suite, the gate-level runs and the mutant runs judge by that status, but a log read for its `PASS` line alone misleads.
- A random start can leave the synchronized reset low from time zero, and a simulated flop then sees no reset edge before the first clock edge. The top-level testbench forces an edge on that net, which stands in for the level-sensitive reset of silicon. Without it every random-start run failed the reset checks at the first clock edge.
- The 64-tone synthesis meets the clock by 52.4 ps at the default seed, on the register file's read path. The same tree with `tbx_crest` folded into the top module missed by 153.2 ps from `u_time/cs_first`, through two gates of fan-out 140 and 142, into the staging pass's step register, and with `tbx_crest` kept, before the baseline update of `tbx_pulse_tone` was split, by 4.4 ps on that update's ripple chain. On release 1.2 it met by 71.4 ps, on a path inside `tbx_pulse_tone`, since the register file decodes its unit and word selects in the setup cycle. Before that change the capture tree missed by 12.0 ps on the register file's read select, whose margin moved by about 90 ps with a one-register change in another unit. Trial syntheses outside the flow with two other seeds miss by 15.9 ps and 20.0 ps, on paths from `u_time/cs_first` into the register file's change control, so the 64-tone margin still depends on the seed. The 1,024-tone synthesis meets the clock by 91.3 ps, in `tbx_synth`, and its layout estimate by 3 ps. In the layout `tbx_demod` keeps 0.28 ps of hold margin at BC and `tbx_track` 3.30 ps.
- The tracking-change protocol is proved unit by unit: the change control at 16 tones, the sequencer, and the loop at 8 tones with its estimator cut. The lockout bound of T + 4N + 119 cycles is composed from two of these proofs and the timing rules of the sequencer and the demodulators, and is not one proof. That each completed tracking pass lands only once, and that every request of the loop starts a pass or meets a cancel, are checked only in simulation.
- The model leaves some register reads near a state change unchecked (`EPOCH`, `SWEEP_STATUS` and `TRACK_STATUS` bit 0 within 4 channel samples of a change, and the counters within 100 cycles of a possible event), and it does not model the wait of a table access to the active bank during a tracking pass, so the case generator refuses such a case. These waits are covered only by the register file's unit testbench.
- The resonator plant can be calibrated only for symmetric or mildly lopsided notches, and a notch 3 bins wide saturates the error about 0.6 bin from resonance, so the closed-loop cases use notches 6 bins wide. No case runs the loop against a badly calibrated eta.
- After a counter load the block takes the expected PPS time E from the `PPS_PERIOD` of the cycle after the start pulse's decision, and the model and the proof's reference from the period in the load cycle. The two differ only when `PPS_PERIOD` is rewritten in those three cycles, which is legal only while PPS is disabled and E is unused, so no port shows it, and the datapath chapter does not say which period the load takes.
- After a tracking landing and before the loop takes the first window from it, `TRACK_OFFSET` still shows the old offsets although the lanes already run on the new ones. This follows the specification, but software that reads in that gap sees the applied offset late.
- The 1,024-tone build is synthesized and timed but not laid out, so full-size closure rests on the synthesis timing report.
- Layout runs unit by unit. `make pnr-joined` times the routed units joined under the top level with each unit's own parasitics and clock tree, but with no top-level wires and no top-level clock tree, so the skew between units is not balanced and the nets between units have no wire.
- The joined timing has little hold margin. The joined run takes about 20 ps off some full-adder arcs inside `tbx_synth`, whose inputs it treats as switching together, where the unit's own timing does not, and the cause is not known. `tbx_synth` is therefore laid out with a 30 ps hold margin (21,482 more cells) and `tbx_adcfe` with 10 ps. The joined run takes 18 ps in all off an AO21 and an XOR2 cell in front of the crest meter's magnitude registers in the same way, which missed hold at BC by 4.35 ps with a margin of 0, so `tbx_crest` is laid out with 30 ps too (1,602 more cells). The worst joined hold slack of the square-wave tree is 0.29 ps, inside `tbx_demod`, whose hold is repaired to 0 ps. A change in any unit can bring back a hold miss, in the unit or joined.
- The synthesis estimate of the 1,024-tone layout was not read on release 1.1. On release 1.0 it met the clock with 0 ps to spare, although the timing report, which is the target, had 85.6 ps.
- The equivalence checks of the 64-tone netlists pass with the clock and reset glitch rule off. With it on they end undecided on the reset synchronizer's last flop.
- The window flags cover every affected sample only when the reference delay is within 8 channel samples of the loop's actual delay.
- Two chips fed the same PPS, program and ADC samples drive the same DAC words from the load cycle on, but send the same frames only when their DC estimates agree at the load (DC removal disabled, or frozen at the same value), because each estimate carries its chip's history from before the load.
- When DC removal is disabled by a write that applies exactly at the channel sample whose update a load skips, `DC_RE` and `DC_IM` keep the old estimate through channel sample m0 and read zero from m0 + 1. No case covers it.
- A csum clip cannot occur at 64 tones, because the 4 tones of a channel cannot reach 16 bits, so csum clip counts, around a load too, are checked only by the synthesis unit testbench and the model's tests.
- `monitor-switch` places every monitor settings write at its frame from the testbench's view of the record stream into the monitor, an internal signal of `tbx_top`. It does not check `GLITCHES` after such a write, and it runs only from reset on the RTL.
- The random-start runs of `make test` take 13 of the top-level cases on two seeds each, to keep CI within its time.
- The table wait bound is proved at 16 tones only. At 64 and 1,024 tones it rests on the simulation checker.
- Every proof took at most 33 s of its 240 s limit in the CI run of the release tree, four at a time. The result hand-off, the frame builder's streams (both record formats) and order, and the PPS qualifier are now proved unbounded by k-induction with helper properties, where they were bounded checks that took up to 225 s. The frame builder's frame bound stays bounded (78 cycles), and the sequencer's landing task, which is not in the suite, still ends undecided.
- With square-wave excitation and crest-factor control (commit `00976a7`), CI passed from a clean clone with an empty HOME in 742 s (lint 43 s, test 649 s with 214 targets, elab 7 s, coverage 742 s with 169 runs, formal 58 s and mutants 712 s with 287 faults side by side, 5,705 s of CPU). Nothing was cut for it.
- On the release 1.2 tree CI passed from a clean clone with an empty HOME in 887 s on this 8-core machine (lint 56 s, test 729 s with 182 targets, elab 7 s, coverage 887 s with 141 runs, formal 50 s with 22 proofs and mutants 857 s with 250 faults side by side, 6,277 s of CPU), against 1,183 s on the capture tree before this release, while a synthesis of the 64-tone build ran beside it for about three minutes. Nothing was cut for it. The proofs, which missed their limits on a busy machine before, now take at most 33 s, so the run depends far less on having the machine to itself. Every PDR proof runs without PDR's anytime schedule. The mutants start late in the schedule, once the suites release their slots.
- The mutant proofs take about 3.3 hours of proof time in all, the five longest (M52, M84, M85, M227 and M228) 16 to 30 minutes each, so `make mutant-proofs` is not part of CI and needs two proofs at a time on a shared machine (`PROOF_JOBS=2`; the default is 3).
- Of the RTL files changed since release 1.0, `tbx_desc_fifo` has one row on a changed line where the test plan asks for three, because its change adds a single line that an operator reaches. Every row of the second operator list is on a datapath line by the drawer's keyword rule, so `tbx_pkg`, `tbx_top` and `tbx_table` have no control row on a changed line, and `tbx_counters` has no datapath row.
- Several mutant proofs rest on facts that the proof assumes and no tool checks. The miter of M62 drives `frame_ready` and `event_ready` low in reset and in the first cycle after it, as `tbx_demod` and `tbx_event` do. The miters of M84 and M85 start both copies in reset from one power-up state and compare the reference delay's input word rather than its output, and M85 assumes that a landing follows a staging write of every tone, which the staging pass guarantees. The miters are proved at 64 tones only, and the register file proof (M105) at the product configuration only. M201 is proved on the tone estimator alone, and that `tbx_track` stores and returns its estimate unchanged rests on reading the code.
- Gaps in the unit testbenches, each left to the top-level cases: `unit-demod` and `unit-synth` run only at 1,024 tones, so the demodulator's short windows and the synthesis bank's 64-tone vectors are not run at unit level. `unit-tone`, `unit-anly` and `unit-demod` have no reset in mid-traffic. `unit-anly` never loads the counter and measures flatness on 4 of the 16 channels. `unit-regs` drives no PPS pulse and never accesses the monitor page. `unit-pkt` runs the monitor with all settings zero. `unit-ram` checks the stored words but not which macro shape the wrapper picks.
- The joined timing, the routed equivalence check and the routed gate-level runs each write the routed netlist when it is missing. Started as separate make commands at once they write it together and read a broken file, so build it first or start them from one make.
- Cover points that one case alone reaches: OFF written over a held loop setting (`track_off_held`), OFF to HOLD (`track_mode_hold`), a tracking landing at a start from idle (`track_stop_landing`) and at a restart (`track_restart_landing`). The restart point counts only a restart that begins a new epoch with no settings landing, the PPS start point takes the first window start after a counter load as the PPS start, and the returns to OFF are counted when written, not when they land.
- The tracking cases written for the loop's corner events run open loop in digital loopback with full `tready` and set their errors through eta, so their error values are approximate for the tone sets of other seeds. The per-tone region's busy span is checked only through the data a read returns.
- Verilator places no line or branch point in a function of the package, so the arms of the shared sample clamp and clip test (`tbx_pkg`), which the analysis path and the channel sums take, are not counted by `make coverage`.
- The change control of the register file (`tbx_change`) computes the next value of the settings pending flag beside `tbx_settings`, tied to it by an assertion, where an output of `tbx_settings` could serve. Taking the flag from `tbx_settings` was tried and is cycle-identical (proved by a miter of the two settings units), but the 64-tone synthesis then missed the clock by 37.8 ps on the register file's read path, which it maps differently, so the change was not made.
- Code repeated where one piece could serve: the mutant miters of M84 and M85 repeat their common part (about 60 lines). The capture proof harnesses repeat the port lists of their units and about 25 lines of the frame builder's own harness, and the event store harness and its checker each keep their own copy of the reset and start assumptions. The five macro shells repeat their port lists around the shared model, and the formal harnesses and checkers of the tracking-change protocol repeat the port lists of the follower modules they share.

# Tabuaeran-FMUX

Tabuaeran-FMUX is a frequency-multiplexed readout engine for one feedline of superconducting resonators, written in SystemVerilog. It drives up to 1,024 tones through a 16-channel, 2x-oversampled synthesis filter bank at 450 MHz (four converter samples per cycle), takes the returning signal through the matching analysis bank, demodulates every tone by the sign bits of its own generator, and sends one CRC-protected frame of I, Q and flags per window on AXI4-Stream. You control it over APB4.

```
 APB4 --> tbx_regs (registers, tone table, staging) ------------+
          tbx_time (sample counter, window sequencer) ---+       |
                                                         v       v
 tbx_tone --> tbx_csum --> tbx_synth --+--> DAC port
    |                                  | loopback tap
    | reference signs and sideband     v
    | (reference delay)  ADC port --> tbx_adcfe --> tbx_anly
    v                                                  |
 tbx_demod <-------------------------------------------+
    | double-buffered result buffer
    v
 tbx_qmon --> tbx_pkt (frame, CRC-32, one-frame FIFO) --> AXI4-Stream
```

## Features

- 1,024 tones (64 in the reduced build), each with a mod-N mixed-radix phase accumulator, phase offset, amplitude shift and enable, and a pipelined three-iteration CORDIC with 6-bit outputs.
- Channel sums with headroom shift, saturation and clip counting; 16-point transforms and 128-tap polyphase synthesis and analysis banks, flat to 0.05 dB over +/-84 MHz.
- Front end with input select (ADC, digital loopback, or both summed), DC-offset tracking, I/Q correction and over-range capture stretched over the analysis support.
- Sign demodulators with 32-bit saturating accumulators, a reference delay of 28 to 255 channel samples, window flags for over-range, clip and reconfiguration, and a double-buffered result buffer.
- Frames with sequence number, epoch, timestamp and CRC-32; a one-frame FIFO that drops whole frames and counts them.
- Two-bank tone table with staging, landings on one window boundary in both paths, epochs, and rejection of illegal requests with `pslverr` and sticky error bits.
- A register header for software in `sw/tbx_regs.h`.

## Documents

The user guide is in `doc/` (reStructuredText): `index.rst` (overview), `datapath.rst` (numerics and timing, exact enough to reproduce every frame), `interface.rst` (ports and registers), `verification.rst` (test plan) and `design_review.rst`.

## Building and testing

The test command, which CI runs, is:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator -Wall and slang on both builds |
| `test` | the model's own tests, every unit testbench, every top-level case at 64 tones, and the output-path and noise-floor targets at 1,024 tones |
| `elab` | synthesis reads the whole design and refuses latches, combinational loops and undriven or multiply driven nets |
| `coverage` | the same testbenches built with Verilator coverage, checked for 90% of RTL lines and branches and every cover point |
| `formal` | SymbiYosys proofs of the FIFOs, hand-offs and sequencer (`doc/formal.rst`) |
| `mutants` | the one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the tree and run against its test |

The file lists are `rtl/tbx.f` (1,024 tones) and `rtl/tbx_small.f` (64 tones). The tools that run each step, and their versions, are listed in `tools/README.rst`.

A release also runs `make synth pnr equivalence gate-sim`, outside CI. `make synth` synthesizes both builds, and `make pnr` lays out the 64-tone build unit by unit, every unit of `tbx_top` from one configuration (`syn/config.mk`) and one constraint file (`syn/constraints.sdc`). `doc/implementation.rst` gives the steps and their measured results.

Python 3 with NumPy runs the reference model (`dv/model/`); SciPy is needed only to regenerate the prototype coefficients with `scripts/gen_prototype.py`.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Noise floor, 1,024 tones, N = 1,040, 64 windows | every tone within 1.5 dB of the float64 model | 0 tones outside; median excess 0.09 dB, worst 0.56 dB | `make noise-floor` |
| Output path, 1,024 tones, N = 1,024, 50% ready | no frame lost, last beat within 3,000 cycles of the window end | 21 frames, none lost; worst 1,769 cycles from the demodulators' window end and 2,279 from the generator's (D = 255) | `make product-case-output_latency_1024` |
| Glitch monitor | 99% of glitches above 8 sigma flagged, at most 0.1% of clean samples | not measured: the monitor's statistics are not built | none |
| Prototype flatness and rejection | 0.1 dB over +/-84 MHz, 60 dB beyond +/-141 MHz | 0.0424 dB through the analysis bank RTL; 79.9 dB rejection from the coefficients | `make unit-anly`, `scripts/gen_prototype.py` |
| RTL coverage | 90% of lines and branches, every cover point | 100.0% of lines, 99.8% of branches, 12 of 12 cover points | `make coverage` |
| Mutants | every one-line fault caught, proved equivalent, or one of at most two waivers | 27 of 32 caught, 3 proved equivalent, 2 waived | `make mutants` |
| Layout at 64 tones, unit by unit, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | met by all 11 units; worst setup slack 25.1 ps (`tbx_anly`, WC), worst hold slack 0.6 ps (`tbx_anly`, BC) | `make pnr` |
| Full-size synthesis at the slow corner | 450 MHz | 1,670,803 cells; the timing report before any repair shows -129.9 ps (an adder tree in `tbx_anly`), the synthesis layout estimate +21 ps | `make synth` |

## Known issues

- PPS qualification and the aligned start are not built, so the `pps` port is unused. The rules are specified in the datapath chapter.
- The sweep sequencer is not built, and the sweep index in every frame is zero.
- The quality monitor's running statistics are not built. The monitor merges the window and saturation flags, and the glitch, substitution and warm-up bits are zero. The glitch-monitor target is therefore not met.
- Headroom and front-end settings written while windows run take effect at an index the specification does not fix, and the windows they touch are not flagged.
- The window flags cover every affected sample only when the reference delay is within 8 channel samples of the loop's actual delay.
- The 1,024-tone build is synthesized and timed but not laid out. Its timing report before repair misses 450 MHz by up to 130 ps on adder trees in `tbx_anly`, `tbx_synth` and `tbx_demod_acc`, so full-size closure is not shown.
- Layout runs unit by unit, so timing across unit borders rests on the port budgets of the constraint file. The equivalence checks of the 64-tone netlists pass with the clock and reset glitch rule off.

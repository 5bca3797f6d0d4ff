Tabuaeran-FMUX
==============

Tabuaeran-FMUX is the readout engine for one feedline of superconducting resonators. It drives up to 1,024 excitation tones into the feedline through a 16-channel synthesis filter bank, takes the returning signal through the matching analysis bank, and demodulates every tone with the sign bits of its own generator. Once per window of N channel samples it sends one frame with the I and Q sums and a flag byte of every tone, protected by a CRC-32, on AXI4-Stream. A tracking loop can keep each tone on its resonator by moving its frequency word in whole bins, and then every record also carries the offset in force. In photon-pulse capture mode the block triggers on the short shifts of each resonance that photons cause and sends one event per pulse in an event frame per window. You control it over APB4, and a PPS input starts several chips on the same converter sample.

.. toctree::
   :maxdepth: 1

   datapath
   interface
   verification
   formal
   implementation
   design_review

Block diagram
-------------

::

   APB4 --> tbx_regs (registers, tone table, staging, sweep) -----+
   PPS  --> tbx_time (sample counter, PPS, window sequencer) +     |
                                                           v       v
   tbx_tone --> tbx_csum --> tbx_synth --+--> DAC port
      |            | clip              +--> tbx_crest (peak, power, saturations per window)
      |            +-------------------^
      |                                  | loopback tap
      | reference signs and sideband     v
      | (reference delay)  ADC port --> tbx_adcfe --> tbx_anly
      v                                                  |
   tbx_demod <-------------------------------------------+
      | drain, two tones a cycle
      v
   tbx_track (estimates, decisions, tracking passes) --> double-buffered result buffer
      |    ^ pulse bits
      v    |
   tbx_pulse (triggers, pulses) --> tbx_event (event store, coincidence veto) ---+
      |                                                                         | event frames
      v                                                                         v
   tbx_qmon (running mean and variance, k-sigma flags) --> tbx_pkt (frames, CRC-32, one-frame FIFO) --> AXI4-Stream

Everything runs on one 450 MHz clock. The converters run at 1.8 GS/s, so the DAC and ADC ports carry four complex 16-bit samples every cycle. The 16 channels are 112.5 MHz apart and are sampled at 225 MS/s, which is twice their spacing, so a channel sample lasts two cycles and every tone lane serves two tones.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - ``tbx_tone``
     - tone lanes with mod-N phase accumulators, a three-iteration CORDIC or a square wave from the angle's top bits per lane, staged and active parameters, and the reference delay that carries the sign bits and the window markers to the demodulators
   * - ``tbx_csum``
     - per-channel sum of the tones, headroom shift, saturation and clip events
   * - ``tbx_synth``
     - 16-point transform and 2x-oversampled polyphase interpolator, output saturation, loopback tap
   * - ``tbx_crest``
     - crest meter on the synthesis bank's output: each window's peak before the output saturation, power, saturated DAC samples and channel-sum saturations, reported with the window's timestamp
   * - ``tbx_adcfe``
     - input select, DC-offset tracking, I/Q correction, over-range capture
   * - ``tbx_anly``
     - polyphase decimator and 16-point transform with the same prototype, over-range flag aligned to its output
   * - ``tbx_demod``
     - sign demodulators, saturating window accumulators, result buffer, descriptors, window flags, frame drops
   * - ``tbx_track``
     - resonance-tracking loop on the drain: per-tone error, estimate and decision with state in SRAM, offsets and retune bits of every record, requests for tracking passes, and the per-tone tracking region
   * - ``tbx_pulse``
     - photon-pulse capture on the drain in lock step with the loop: per-tone baseline, trigger, pulse and hold-off with state in SRAM, the pulse bit of every record, events, and the per-tone capture region
   * - ``tbx_event``
     - three event banks, trigger counts, coincidence marks and veto, and the event frames offered to the frame builder
   * - ``tbx_qmon``
     - per-tone running mean and variance in SRAM, k-sigma glitch decision, substitution by the mean, glitch counter, and the flag merge of every tone record
   * - ``tbx_pkt``
     - frame assembly of window and event frames in window order, suppression of window frames in EVENTS mode, CRC-32, one-frame FIFO, AXI4-Stream master
   * - ``tbx_regs``
     - APB4 registers, two-bank tone table, clear pass, commit, staging and tracking passes, sweep sequencer, held headroom, front-end and loop settings, the return of the loop to OFF, held capture setting and excitation mode, the phase plan and its dither in every staging pass, the search sequencer beside the sweep, monitor, PPS, tracking, capture and crest register pages
   * - ``tbx_time``
     - sample counter, time base, PPS qualifier and armed start, window sequencer, landings, tracking landings, epoch, descriptors and their tracking and capture tags

The design is parameterized by one configuration struct, ``tbx_pkg::cfg_t``. The product build has 1,024 tones and the reduced build, which the layout flow uses, has 64. The file lists ``rtl/tbx.f`` and ``rtl/tbx_small.f`` select them.

Heritage
--------

The design follows the FPGA readout described in "CONCERTO: Optimization of readout electronics" in four points. Each tone's generator also supplies its demodulation reference (section Overview of MKIDs array instrumentation chain). The phase accumulator's modulus equals the averaging window, which removes the spurs that mismatched periods caused (section Spurs). The CORDIC uses three iterations and 6-bit outputs (section CORDIC, Bit-Width and Iteration Optimization). The demodulators use only the sign bits of the reference, with no multipliers (section DDC). The square-wave excitation follows the same paper's closing proposal to replace the CORDIC by square waves in the excitation chain, and the phase plan, crest meter and search answer the risk of DAC clipping that it names for square waves' higher peak and power (section Conclusion and perspective). The board, bands and rates of that readout are not reused.

Release
-------

This guide describes release 1.2 (2026-12-21), which is release 1.0 with the resonance-tracking loop of release 1.1 and the photon-pulse capture mode, and square-wave excitation and crest-factor control, which were added after it and are not yet closed as a release (the README says what was and was not run on them). The release contains the RTL of both builds and the register header ``sw/tbx_regs.h``, this guide, the reference model, testbenches, proofs and seeded faults in ``dv/``, and the synthesis, layout, equivalence and gate-level flow in ``syn/`` and ``tools/``. The README gives the results measured on it and the known issues that remain.

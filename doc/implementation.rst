Implementation
==============

The block is implemented on the ASAP7 predictive 7 nm kit with its RVT standard cells and its fakeram macros for every array over 4,096 bits. It is timed at 450 MHz (2,222 ps) with the constraints of ``syn/constraints.sdc``. Synthesis covers both builds. Layout, equivalence and the gate-level run use the reduced build of 64 tones, because the product build is too large to lay out as one block here.

The tools behind each step are listed in ``tools/README.rst``.

Running the flow
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it does
     - Results in
   * - ``make synth``
     - Synthesizes the 1,024-tone and the 64-tone builds at the slow corner (SS, RVT). The 64-tone netlist keeps every unit of ``tbx_top`` as a module with the ports of its source.
     - ``build/synth/product``, ``build/synth/small``
   * - ``make pnr``
     - Lays out each unit of the 64-tone netlist on its own, from ``syn/config.mk`` and ``syn/constraints.sdc``, through detailed routing and the final report at the WC and BC corners. ``make pnr-<unit>`` runs one unit and ``make pnr-summary`` prints the table below.
     - ``build/pnr``
   * - ``make equivalence``
     - Proves the synthesized 64-tone netlist (``equivalence-synth``) and the routed one (``equivalence-routed``) equal to the RTL.
     - ``build/equivalence``
   * - ``make gate-sim``
     - Runs one top-level case (``GATE_CASE``, by default ``loopback_basic``) on the synthesized 64-tone netlist with the kit's cell models and no timing, from unknown register values. ``make gate-sim-routed`` runs it on the routed units joined under the synthesized top.
     - ``build/synth/gate``

The routed netlist of the whole block is the top module of the synthesized netlist with the ``6_final.v`` of every unit, written to ``build/pnr/tbx_top_routed.v``. You need the flow in ``$FLOW_HOME`` and about 8 GB of memory for each equivalence run. ``FLOW_THREADS`` (4 by default) sets the threads of every step.

Layout unit by unit
-------------------

The 64-tone netlist had 325,697 cells when it was last laid out (375,451 now), which is far past the 40,000 cells up to which a block is laid out whole. Every unit of ``tbx_top`` is therefore laid out on its own from one configuration and one constraint file. The constraints budget each unit's ports as they do the block's, with 600 ps maximum and 50 ps minimum delays on every data port. ``tbx_tone``, ``tbx_demod``, ``tbx_anly`` and ``tbx_synth`` are still larger than 40,000 cells, and they were routed whole.

Note the following settings of ``syn/config.mk``:

* Cores are sized at 45 % utilization, but for ``tbx_reset_sync``, which gets a fixed 20 um die because a smaller one cannot hold the power straps.
* ``syn/repair_hold.tcl`` repairs hold after clock tree synthesis with no limit on the share of buffers. The 50 ps minimum input delay and the 50 ps clock uncertainty, which also applies to hold, need more hold buffers than the default share allows. Repair buffers, most of them for hold, account for 156,574 of the 184,472 cells added between synthesis and layout.
* ``syn/report_corners.tcl`` writes the worst setup and hold paths of each corner and counts the routed signal nets.

Results
-------

Synthesis, measured by ``make synth`` at the slow corner. The slack of the timing report is taken with ideal clocks and wires estimated by fan-out before any repair. The synthesis log also gives the slack by its own estimate of the layout (wires, clock tree and port buffers).

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Setup slack, report
     - Setup slack, layout estimate
   * - 1,024 tones
     - 1,762,480
     - 427,038
     - 333,349.2
     - −173.6 ps
     - +22 ps
   * - 64 tones
     - 375,451
     - 95,016
     - 62,297.5
     - −19.2 ps
     - +45 ps

The target is no negative slack in the timing report at 450 MHz. Two rounds of pipelining took the worst paths of the earlier report (−406.3 ps from the sample counter to the epoch, −296.3 ps into the front end's gain product, and −130 ps on the adder trees of both banks and the accumulators) to positive slack, together with the monitor's products, the PPS thresholds and the sweep's step reduction. The target is still missed on the paths below, which are the best figures reached.

.. list-table::
   :header-rows: 1

   * - Build
     - Start
     - End
     - Slack
   * - 1,024 tones
     - ``paddr[1]``
     - ``u_regs.u_table.u_stage.step[10]``
     - −173.6 ps
   * - 1,024 tones
     - ``paddr[1]``
     - ``u_regs.u_sweep.offset[8]``
     - −125.5 ps
   * - 64 tones
     - ``u_time/cs_first``
     - ``u_synth/product_re[2][7][21]``
     - −19.2 ps

The first two start at an APB input, which the constraints give a 600 ps input delay, and run through the address decode of the register file, whose nets drive many loads before any buffering, into the registers that a commit or a sweep GO loads. Registering the decoded write one cycle before it takes effect would remove them, at the cost of a cycle in the documented timing of those writes. The third is the channel-sample phase from the time base, which selects the synthesis bank's coefficients, and a local copy of the phase in the bank would remove it. In both builds the synthesis estimate of the layout meets the clock.

The layout, equivalence and gate-level results below were measured on the design before the monitor statistics, PPS alignment, the sweep, the settings landing and this timing work, and they have not been rerun on the current design.

Layout of the 64-tone units, measured by ``make pnr``. Cells are the standard cells after layout, with tap and tie cells but without fill cells. Slacks are in picoseconds after detailed routing, with parasitics extracted from the routed wires.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Nets routed
     - Router DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - ``tbx_reset_sync``
     - 128
     - 0
     - 11 of 11
     - 0
     - 1,425.4
     - 83.8
     - 1,504.9
     - 11.4
   * - ``tbx_qmon``
     - 3,242
     - 0
     - 3,326 of 3,326
     - 0
     - 1,356.0
     - 44.8
     - 1,466.7
     - 4.8
   * - ``tbx_time``
     - 2,437
     - 0
     - 2,289 of 2,289
     - 0
     - 735.2
     - 41.1
     - 1,172.5
     - 6.5
   * - ``tbx_csum``
     - 18,106
     - 0
     - 19,055 of 19,055
     - 0
     - 737.5
     - 62.2
     - 1,188.7
     - 5.2
   * - ``tbx_adcfe``
     - 16,824
     - 0
     - 17,879 of 17,879
     - 0
     - 220.1
     - 69.6
     - 1,214.8
     - 4.4
   * - ``tbx_regs``
     - 33,773
     - 0
     - 33,057 of 33,057
     - 0
     - 53.7
     - 68.2
     - 541.2
     - 4.0
   * - ``tbx_pkt``
     - 34,183
     - 0
     - 33,045 of 33,045
     - 0
     - 709.6
     - 72.3
     - 851.1
     - 7.5
   * - ``tbx_tone``
     - 71,722
     - 2
     - 72,004 of 72,004
     - 0
     - 826.3
     - 63.2
     - 1,242.5
     - 5.4
   * - ``tbx_demod``
     - 94,405
     - 6
     - 96,953 of 96,953
     - 0
     - 100.7
     - 67.3
     - 909.5
     - 3.0
   * - ``tbx_anly``
     - 111,705
     - 0
     - 127,945 of 127,945
     - 0
     - 25.1
     - 40.3
     - 836.8
     - 0.6
   * - ``tbx_synth``
     - 123,644
     - 0
     - 139,777 of 139,777
     - 0
     - 41.8
     - 58.6
     - 840.1
     - 4.4

Every unit meets setup and hold at both corners. The worst setup paths of ``tbx_anly``, ``tbx_synth``, ``tbx_demod`` and ``tbx_regs`` start or end at a port, so they are set by the 600 ps port budget rather than by the logic inside the unit.

Equivalence, measured by ``make equivalence``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
   * - Synthesized, 64 tones
     - Equivalent (exit 0)
   * - Routed, 64 tones
     - Equivalent (exit 0)

Both proofs compare registers freely rather than one to one, take the RTL to power up in whatever state serves, and compare the eight RAM macros at their pins. Each took about 14 minutes on two threads.

Gate-level run, measured by ``make gate-sim`` and ``make gate-sim-routed``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Case
     - Result
     - Cycles with an unknown control output
   * - Synthesized, 64 tones
     - ``loopback_basic``
     - Pass, 11 frames matched the model
     - 0 of 26,015
   * - Routed, 64 tones
     - ``loopback_basic``
     - Pass, 11 frames matched the model
     - 0 of 26,015

The control outputs checked are ``pready``, ``pslverr`` and ``axis_tvalid`` on every cycle after the internal reset is released, ``prdata`` while ``pready`` is asserted, and ``axis_tlast`` and ``axis_tkeep`` while ``axis_tvalid`` is asserted (``dv/gate/tb_known_outputs.sv``).

Caveats
-------

* Paths between units are timed only through the port budgets of each unit. No timing run covers the joined 64-tone layout.
* The constraints declare ``rst_n`` a false path. In a unit, ``rst_n`` is the output of the reset synchronizer, so the recovery and removal of the asynchronous clears are not timed in the unit layouts.
* The reference of the RTL holds x in a memory read and in a constant (``build/equivalence/synth/in/ref.findings``). The equivalence check takes such an x as a value that can be anything, as synthesis does.
* The equivalence check runs with its control rule off, because it pairs no register of the reference with the last flop of the reset synchronizer, which drives every asynchronous clear. Glitches on the clears are therefore not checked.

Not run
-------

* Layout of the 64-tone block as one design, and any layout of the 1,024-tone build.
* Equivalence and gate-level runs of the 1,024-tone build.
* The GDS merge and DRC of the layout outside the router. The flow stops at the final report.

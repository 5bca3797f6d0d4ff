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
     - Synthesizes the 1,024-tone and the 64-tone builds at the slow corner (SS, RVT). The 64-tone netlist keeps every unit of ``tbx_top`` as a module with the ports of its source. ``make synth-small`` runs the 64-tone build alone.
     - ``build/synth/product``, ``build/synth/small``
   * - ``make pnr``
     - Lays out each unit of the 64-tone netlist on its own, from ``syn/config.mk`` and ``syn/constraints.sdc``, through detailed routing and the final report at the WC and BC corners. ``make pnr-<unit>`` runs one unit and ``make pnr-summary`` prints the table below.
     - ``build/pnr``
   * - ``make pnr-joined``
     - Times the routed units joined under the synthesized top at both corners (see Joined timing).
     - ``build/pnr/joined``
   * - ``make equivalence``
     - Proves the synthesized 64-tone netlist (``equivalence-synth``) and the routed one (``equivalence-routed``) equal to the RTL.
     - ``build/equivalence``
   * - ``make gate-sim``
     - Runs one top-level case (``GATE_CASE``, by default ``loopback_basic``) on the synthesized 64-tone netlist with the kit's cell models and no timing, from unknown register values. ``make gate-sim-routed`` runs it on the routed units joined under the synthesized top.
     - ``build/synth/gate``

The routed netlist of the whole block is the top module of the synthesized netlist with the ``6_final.v`` of every unit, written to ``build/pnr/tbx_top_routed.v``. ``FLOW_THREADS`` (4 by default) sets the threads of every step. You need the flow in ``$FLOW_HOME``.

``make pnr-summary`` and ``make pnr-joined`` fail with a message and a non-zero exit when a report or one of its sections is missing, when a line that they look for cannot be read, and when a target is missed (an unrouted net, a router DRC violation or negative slack). ``make pnr-summary`` also fails when the list of units ``PNR_UNITS`` differs from the modules that ``tbx_top`` instantiates in the 64-tone netlist.

Run time and memory
~~~~~~~~~~~~~~~~~~~

The figures below were taken on a machine of 8 cores shared with other jobs, with ``FLOW_THREADS=4`` unless noted. Plan a full rerun at about an hour and a half.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - ``make synth-small``
     - 1.2 min
     - 2.5 GB
   * - ``make synth-product``, 2 threads
     - 6.5 min
     - 4.8 GB
   * - ``make pnr``, two units at a time
     - 18 to 25 min
     - 1.6 GB for each unit
   * - ``make pnr-tbx_anly``, the longest unit
     - 5.6 to 8.7 min
     - 1.5 GB
   * - ``make pnr-joined``
     - 1 min
     - 2.8 GB
   * - ``make equivalence-synth``, 2 threads
     - 20 min
     - 9.7 GB
   * - ``make equivalence-routed``, 4 threads
     - 6 min
     - 11 GB
   * - ``make gate-sim``, 2 threads
     - 0.8 to 2.4 min
     - 1.0 GB

Layout unit by unit
-------------------

The 64-tone netlist has 375,579 cells, which is far past the 40,000 cells up to which a block is laid out whole. Every unit of ``tbx_top`` is therefore laid out on its own from one configuration and one constraint file. The constraints budget each unit's ports as they do the block's, with 600 ps maximum and 50 ps minimum delays on every data port. ``tbx_qmon``, ``tbx_regs``, ``tbx_tone``, ``tbx_demod``, ``tbx_anly`` and ``tbx_synth`` are larger than 40,000 cells, and they were routed whole.

Note the following settings of ``syn/config.mk`` and ``syn/constraints.sdc``:

* Cores are sized at 45 % utilization, but for ``tbx_reset_sync``, which gets a fixed 20 um die because a smaller one cannot hold the power straps.
* ``syn/repair_hold.tcl`` repairs hold after clock tree synthesis with no limit on the share of buffers. The 50 ps minimum input delay and the 50 ps clock uncertainty, which also applies to hold, need more hold buffers than the default share allows. Repair buffers, most of them for hold, account for 163,682 of the 569,524 cells of the routed units.
* In every unit but ``tbx_reset_sync``, ``rst_n`` is the synchronizer's output, launched by the clock. It is therefore constrained like a data input, so that each unit times and repairs the recovery and removal of its clears. Only in ``tbx_top`` and ``tbx_reset_sync`` is ``rst_n`` the chip reset and a false path.
* ``syn/report_corners.tcl`` writes the worst setup and hold paths of each corner and counts the routed signal nets.

Joined timing
-------------

``make pnr-joined`` runs ``syn/joined_timing.tcl``. It reads the Liberty files of both corners and the macro libraries, links ``tbx_top`` from the synthesized top module and the ``6_final.v`` of every unit with the hierarchy kept, annotates each unit instance with its own ``6_final.spef``, reads ``syn/constraints.sdc`` and propagates the clock through each unit's own tree. It writes three sets of reports for each corner:

.. list-table::
   :header-rows: 1

   * - Reports
     - Paths
   * - ``border_setup_<corner>.rpt``, ``border_hold_<corner>.rpt``
     - every path through a port of a unit other than its clock, which includes the paths from and to the ports of ``tbx_top``
   * - ``units_setup_<corner>.rpt``, ``units_hold_<corner>.rpt``
     - paths from a register of one unit to a register of another
   * - ``all_setup_<corner>.rpt``, ``all_hold_<corner>.rpt``
     - every path, inside the units too

Paths between units are thus timed with the real clock arrival in both units and the extracted wires on both sides, rather than against the port budgets. The joined view has two limits. No top-level layout exists, so a net between two units has no wire between their pins, and the timer does not join the receiving unit's wire to the driver (1,060 drivers of such nets are annotated only in part). The clock reaches every unit's tree from the ``clk`` port at once, with no top-level tree and no wire to the unit's clock pin.

The first joined run found that the removal of the clears had been timed nowhere. With ``rst_n`` a false path in every unit, the reset release from ``u_reset_sync``, whose own clock tree is 17 ps long, reached the clears of ``tbx_tone`` and ``tbx_anly``, whose trees are up to 240 ps long, too soon after their clock edge. The removal checks failed by up to 85.9 ps at WC and 83.5 ps at BC. The synchronized reset is now constrained in the units as described above.

Equivalence settings
--------------------

``make equivalence`` compares each netlist with a reference of the RTL that synthesis writes flat. The check runs with the settings below, whose names in the job file are given in ``tools/flow.mk``.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Register matching
     - Free, with each power-up of the netlist acting as one of the RTL
     - Synthesis turns 1,645 register bits that hold constants into constants, so the registers cannot be paired one to one.
   * - Unknown values of the reference
     - May take any value
     - The reference holds x in a memory read and in a constant (``in/ref.findings``), which synthesis may resolve to any value.
   * - Clock
     - ``clk``
     - The only clock.
   * - Clock and reset glitch rule
     - Off
     - The rule asks for a partner in the reference of every register that drives a clock or a clear. The check pairs no register of the reference with the last flop of the reset synchronizer, which drives every clear, and ends without an answer. Glitches on the clears are therefore not checked.
   * - Hints
     - The stages written by synthesis
     - They guide the search. Nothing in them is taken as proved.
   * - Time limit
     - 3,600 s
     - A check that runs out of time fails.

The glitch rule was tried twice more on the current synthesized netlist, once with the synchronizer's registers required to stay in the netlist and once with clears allowed only from one input or a synchronizer. Both checks ended without an answer for the same flop, after 27 and 12 minutes, so the rule stays off.

Results
-------

Every figure below was measured on commit ``700693d`` of the design with the flow of this chapter, unless a row says otherwise.

Synthesis, measured by ``make synth`` at the slow corner. The slack of the timing report is taken with ideal clocks and wires estimated by fan-out before any repair. The synthesis log also gives the slack by its own estimate of the layout (wires, clock tree and port buffers).

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Setup slack, report
     - Setup slack, layout estimate
     - Measured on
   * - 1,024 tones
     - 1,762,480
     - 427,038
     - 333,349.2
     - −173.6 ps
     - +22 ps
     - ``700693d``, ``make synth-product``
   * - 64 tones
     - 375,579
     - 95,024
     - 62,316.6
     - +22.1 ps
     - +126 ps
     - ``700693d``, ``make synth-small``

The target is no negative slack in the timing report at 450 MHz. The 64-tone build meets it, with the worst path from ``paddr[11]`` to ``u_regs/u_settings.fe_slot[0][16]``. The 1,024-tone build misses it by 173.6 ps from ``paddr[1]`` to ``u_regs.u_table.u_stage.step[10]`` and by 125.5 ps from ``paddr[1]`` to ``u_regs.u_sweep.offset[8]``. These paths start at an APB input, which the constraints give a 600 ps input delay, and run through the address decode of the register file, whose nets drive many loads before any buffering, into the registers that a commit or a sweep GO loads.

Layout of the 64-tone units, measured by ``make pnr``. Cells are the standard cells after layout, with tap and tie cells but without fill cells. Slacks are in picoseconds after detailed routing, with parasitics extracted from the routed wires, and include the recovery and removal checks of the clears.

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
     - 41,342
     - 10
     - 41,564 of 41,564
     - 0
     - 437.5
     - 51.6
     - 1,059.2
     - 3.2
   * - ``tbx_time``
     - 7,737
     - 0
     - 7,662 of 7,662
     - 0
     - 328.0
     - 57.7
     - 985.6
     - 6.7
   * - ``tbx_csum``
     - 17,958
     - 0
     - 18,910 of 18,910
     - 0
     - 748.2
     - 67.2
     - 1,192.9
     - 3.5
   * - ``tbx_adcfe``
     - 19,641
     - 0
     - 21,062 of 21,062
     - 0
     - 409.1
     - 57.8
     - 1,311.5
     - 4.0
   * - ``tbx_regs``
     - 40,655
     - 0
     - 39,915 of 39,915
     - 0
     - 35.5
     - 71.9
     - 524.2
     - 3.5
   * - ``tbx_pkt``
     - 34,407
     - 0
     - 33,269 of 33,269
     - 0
     - 707.7
     - 68.6
     - 850.1
     - 4.4
   * - ``tbx_tone``
     - 70,673
     - 2
     - 71,311 of 71,311
     - 0
     - 846.4
     - 64.9
     - 1,226.2
     - 5.3
   * - ``tbx_demod``
     - 89,544
     - 6
     - 92,099 of 92,099
     - 0
     - 70.5
     - 60.4
     - 898.1
     - 3.7
   * - ``tbx_anly``
     - 118,465
     - 0
     - 135,292 of 135,292
     - 0
     - 15.8
     - 47.0
     - 848.3
     - 1.6
   * - ``tbx_synth``
     - 128,974
     - 0
     - 144,800 of 144,800
     - 0
     - 62.5
     - 61.2
     - 856.1
     - 3.5

Every unit meets setup and hold at both corners. The worst setup paths of ``tbx_regs`` (``apb_req`` to ``apb_rsp``, through the unit) and ``tbx_synth`` (from ``tick``) start at a port, so they are set by the 600 ps port budgets rather than by the logic inside the unit.

Joined timing, measured by ``make pnr-joined`` on the layouts above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - Across a unit border
     - 35.8
     - 87.2
     - 525.1
     - 30.0
   * - Between two units' registers
     - 229.2
     - 259.0
     - 1,242.4
     - 83.7
   * - All paths
     - 35.8
     - 46.7
     - 525.1
     - −4.7

Every path across a unit border meets setup and hold at both corners. The worst of them run from the APB inputs through ``tbx_regs`` to ``prdata`` (setup) and from ``pps`` into ``u_time`` (hold at BC). Between units, the worst setup path runs from the channel-sample phase ``u_time/cs_first`` into the products of ``u_synth``, and the worst hold path is the removal of a clear in ``u_time`` after the reset release.

The target is missed inside ``u_synth`` at BC, by 4.7 ps from ``u_fft16.odd_sum2_re[0][19]`` to ``u_fft16.out_re[173]``, a path that the unit's own timing meets by 12.3 ps. Note that the joined run takes a full adder on this path to see two of its inputs switch together, which lowers its delay from the carry input by 16.3 ps, and the unit's own run does not. With that reduction turned off, the joined run gives the unit's 12.3 ps. The cause of the difference has not been found, so ``make pnr-joined`` fails on this tree.

Equivalence, measured by ``make equivalence``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Synthesized, 64 tones
     - Equivalent (exit 0), 18 macros compared at their pins
     - 20 min, 2 threads
   * - Routed, 64 tones
     - Equivalent (exit 0), 18 macros compared at their pins
     - 6 min, 4 threads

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

* The joined timing has no top-level wires and no top-level clock tree. The skew between the units' trees (up to 223 ps at WC) is timed as it is, with nothing to balance it.
* The reference of the RTL holds x in a memory read and in a constant. The equivalence check takes such an x as a value that can be anything, as synthesis does.
* Glitches on the clears are not checked by the equivalence runs, because the control rule is off.

Not run
-------

* Layout of the 64-tone block as one design, and any layout of the 1,024-tone build.
* Equivalence and gate-level runs of the 1,024-tone build.
* The GDS merge and DRC of the layout outside the router. The flow stops at the final report.

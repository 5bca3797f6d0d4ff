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

The figures below were taken on commit ``a0be833`` on a machine of 8 cores shared with other jobs, with ``FLOW_THREADS=4``. The two builds were synthesized at the same time, and ``make equivalence-synth`` ran beside the layout of the units. Plan a full rerun at about an hour.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - ``make synth-small``
     - 1.2 min
     - 2.3 GB
   * - ``make synth-product``
     - 11.5 min
     - 5.7 GB
   * - ``make pnr``, two units at a time
     - 16.4 min
     - 1.6 GB for each unit
   * - ``make pnr-tbx_anly``, the longest unit
     - 6.5 min
     - 1.5 GB
   * - ``make pnr-joined``
     - 0.6 min
     - 2.9 GB
   * - ``make equivalence-synth``
     - 8.5 min
     - 10.6 GB
   * - ``make equivalence-routed``
     - 7.5 min
     - 10.8 GB
   * - ``make gate-sim``, ``make gate-sim-routed``
     - 1.0 and 0.5 min
     - 1.0 GB

Layout unit by unit
-------------------

The 64-tone netlist has 373,838 cells (``make synth-small`` on ``a0be833``), which is far past the 40,000 cells up to which a block is laid out whole. Every unit of ``tbx_top`` is therefore laid out on its own from one configuration and one constraint file. The constraints budget each unit's ports as they do the block's, with 600 ps maximum and 50 ps minimum delays on every data port. ``tbx_qmon``, ``tbx_tone``, ``tbx_demod``, ``tbx_anly`` and ``tbx_synth`` are larger than 40,000 cells after layout (``make pnr`` on ``a0be833``), and they were routed whole.

Note the following settings of ``syn/config.mk`` and ``syn/constraints.sdc``:

* Cores are sized at 45 % utilization, but for ``tbx_reset_sync``, which gets a fixed 20 um die because a smaller one cannot hold the power straps.
* ``syn/repair_hold.tcl`` repairs hold after clock tree synthesis with no limit on the share of buffers. The 50 ps minimum input delay and the 50 ps clock uncertainty, which also applies to hold, need more hold buffers than the default share allows. Buffers inserted by repair account for 172,377 of the 568,567 cells of the routed units, and 151,414 of them are hold buffers (counted by instance name in the ``6_final.v`` of each unit on ``a0be833``).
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

Paths between units are thus timed with the real clock arrival in both units and the extracted wires on both sides, rather than against the port budgets. The joined view has two limits. No top-level layout exists, so a net between two units has no wire between their pins, and the timer does not join the receiving unit's wire to the driver (1,062 drivers of such nets are annotated only in part in ``make pnr-joined`` on ``a0be833``). The clock reaches every unit's tree from the ``clk`` port at once, with no top-level tree and no wire to the unit's clock pin.

The synchronized reset is constrained in the units because the removal of the clears is otherwise timed nowhere. In ``make pnr-joined`` on commit ``700693d``, with ``rst_n`` a false path in every unit, the reset release from ``u_reset_sync``, whose own clock tree is 17 ps long, reached the clears of ``tbx_tone`` and ``tbx_anly``, whose trees are up to 240 ps long, too soon after their clock edge. The removal checks failed by up to 85.9 ps at WC and 83.5 ps at BC.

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
     - Synthesis turns 1,645 register bits that hold constants into constants (``make synth-small`` on ``a0be833``), so the registers cannot be paired one to one.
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

The glitch rule was tried twice more on the synthesized netlist of commit ``700693d``, once with the synchronizer's registers required to stay in the netlist and once with clears allowed only from one input or a synchronizer. Both checks ended without an answer for the same flop, after 27 and 12 minutes, so the rule stays off.

Results
-------

Every figure below was measured on commit ``a0be833``, which holds the current design and the flow of this chapter.

Synthesis, measured by ``make synth-product`` and ``make synth-small`` at the slow corner. The slack of the timing report is taken with ideal clocks and wires estimated by fan-out before any repair. The synthesis log also gives the slack by its own estimate of the layout (wires, clock tree and port buffers).

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Setup slack, report
     - Setup slack, layout estimate
     - Measured by
   * - 1,024 tones
     - 1,753,612
     - 427,124
     - 333,215.8
     - +81.2 ps
     - +28 ps
     - ``make synth-product`` on ``a0be833``
   * - 64 tones
     - 373,838
     - 95,079
     - 61,891.8
     - +11.3 ps
     - +41 ps
     - ``make synth-small`` on ``a0be833``

The target is no negative slack in the timing report at 450 MHz, and both builds meet it. The worst path of the 1,024-tone build runs from ``u_adcfe.first_q[1]`` into the products of the synthesis bank (``u_synth.g_lane[1].u_tree_re.product[8][21]``). The worst path of the 64-tone build runs from ``u_regs/pready_q`` to ``prdata[26]``, an output that the constraints give a 600 ps output delay.

Layout of the 64-tone units, measured by ``make pnr`` and ``make pnr-summary`` on ``a0be833``. Cells are the standard cells after layout, with tap and tie cells but without fill cells. Slacks are in picoseconds after detailed routing, with parasitics extracted from the routed wires, and include the recovery and removal checks of the clears.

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
     - 40,884
     - 10
     - 41,347 of 41,347
     - 0
     - 417.4
     - 63.0
     - 1,067.8
     - 4.1
   * - ``tbx_time``
     - 7,785
     - 0
     - 7,712 of 7,712
     - 0
     - 330.5
     - 60.2
     - 992.4
     - 6.8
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
     - 19,597
     - 0
     - 21,018 of 21,018
     - 0
     - 409.1
     - 64.1
     - 1,319.4
     - 4.2
   * - ``tbx_regs``
     - 39,824
     - 0
     - 39,109 of 39,109
     - 0
     - 80.4
     - 69.5
     - 549.8
     - 5.8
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
     - 71,835
     - 2
     - 71,475 of 71,475
     - 0
     - 791.2
     - 69.1
     - 1,227.6
     - 4.5
   * - ``tbx_demod``
     - 95,369
     - 6
     - 98,133 of 98,133
     - 0
     - 124.4
     - 60.0
     - 897.6
     - 4.0
   * - ``tbx_anly``
     - 117,709
     - 0
     - 134,860 of 134,860
     - 0
     - 10.3
     - 48.7
     - 844.4
     - 1.2
   * - ``tbx_synth``
     - 123,071
     - 0
     - 136,907 of 136,907
     - 0
     - 407.2
     - 57.5
     - 721.0
     - 1.9

Every unit is fully routed with no router DRC violation, and every unit meets setup and hold at both corners. The worst setup paths of ``tbx_anly`` (10.3 ps, from ``in[23]``), ``tbx_regs`` (``time_rsp`` to ``apb_rsp``) and ``tbx_demod`` (from ``refs``) start at a port, so they are set by the 600 ps port budgets rather than by the logic inside the unit. The joined timing below gives the real paths through those ports far more slack.

Joined timing, measured by ``make pnr-joined`` on ``a0be833``, on the layouts above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - Across a unit border
     - 312.0
     - 80.1
     - 959.0
     - 27.1
   * - Between two units' registers
     - 312.0
     - 279.2
     - 1,286.5
     - 93.4
   * - All paths
     - 268.0
     - 43.8
     - 959.0
     - −6.3

Every path across a unit border meets setup and hold at both corners. The worst setup path across a border runs from ``u_adcfe/first_q[10]`` into ``u_anly/late_second_im_q[3][21]`` at WC, and from ``u_regs/address[1]`` to ``prdata[11]`` at BC. The worst hold path across a border runs from ``adc_data[39]`` into ``u_adcfe/adc_q[39]`` at both corners. Between units, the worst hold path at BC is the removal of a clear in ``u_adcfe`` after the reset release from ``u_reset_sync``.

The target is missed inside ``u_synth`` at BC, by 6.3 ps (−6.27 ps) from ``u_fft16.b_re[2][3][18]`` to ``u_fft16.even_diff2_re[3][19]``, so ``make pnr-joined`` fails on this tree. It is the only path with negative slack in the joined run. The path passes one full adder (``_171191_``, input A to SN), whose carry input is driven from the same register through a second adder. The joined run takes these two inputs to switch together and lowers the adder's delay by 21.7 ps, so the path gains −2.9 ps from the register output to the adder output.

The path was also timed by hand on the same tree, with the libraries, netlists and parasitics of ``make pnr`` and ``make pnr-joined`` (excerpts in ``tools/logs/pnr.txt``). Timed in ``tbx_synth`` alone, the same arc takes 18.8 ps and the path meets hold by 15.6 ps. Both runs see the same nets, parasitics and arrivals at the adder, where the carry input switches 21.4 ps after input A. When the joined run times every input of a gate on its own, the path gives the unit's +15.6 ps and the worst hold slack of all paths at BC is +1.2 ps (inside ``u_anly``). The cause of the difference between the two runs has not been found, and no setting was changed for it. The joined run on ``700693d`` showed the same effect on another adder of ``u_fft16`` (−4.7 ps).

Equivalence, measured by ``make equivalence-synth`` and then ``make equivalence-routed`` on ``a0be833``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Synthesized, 64 tones
     - Equivalent (exit 0), 18 macros compared at their pins
     - 8.5 min
   * - Routed, 64 tones
     - Equivalent (exit 0), 18 macros compared at their pins
     - 7.5 min

Gate-level run, measured by ``make gate-sim`` and ``make gate-sim-routed`` on ``a0be833``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Case
     - Result
     - DAC words that differ from the model
     - Cycles with an unknown control output
   * - Synthesized, 64 tones
     - ``loopback_basic``
     - Pass, 11 frames matched the model
     - 0 of 26,000
     - 0 of 26,015
   * - Routed, 64 tones
     - ``loopback_basic``
     - Pass, 11 frames matched the model
     - 0 of 26,000
     - 0 of 26,015

The testbench compares ``dac_data`` with the model on every cycle. It also probes an internal record stream that a netlist does not have, so the gate-level runs compile it with ``TB_NO_RECORD_PROBE`` defined, and the monitor records are not logged. The control outputs checked are ``pready``, ``pslverr`` and ``axis_tvalid`` on every cycle after the internal reset is released, ``prdata`` while ``pready`` is asserted, and ``axis_tlast`` and ``axis_tkeep`` while ``axis_tvalid`` is asserted (``dv/gate/tb_known_outputs.sv``).

Caveats
-------

* The joined timing has no top-level wires and no top-level clock tree. The skew between the units' trees (up to 207 ps at WC in ``make pnr-joined`` on ``a0be833``) is timed as it is, with nothing to balance it.
* The reference of the RTL holds x in a memory read and in a constant. The equivalence check takes such an x as a value that can be anything, as synthesis does.
* Glitches on the clears are not checked by the equivalence runs, because the control rule is off.

Not run
-------

* Layout of the 64-tone block as one design, and any layout of the 1,024-tone build.
* Equivalence and gate-level runs of the 1,024-tone build.
* Gate-level runs of any case but ``loopback_basic``, and any gate-level run with timing.
* The glitch rule of the equivalence check on this tree. It was last tried on ``700693d``.
* The GDS merge and DRC of the layout outside the router. The flow stops at the final report.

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
     - Lays out each unit of the 64-tone netlist on its own, from ``syn/config.mk`` and ``syn/constraints.sdc``, through detailed routing and the final report at the WC and BC corners. Two units run at a time (``PNR_JOBS``), the largest first. ``make pnr-<unit>`` runs one unit and ``make pnr-summary`` prints the table below.
     - ``build/pnr``
   * - ``make pnr-joined``
     - Times the routed units joined under the synthesized top at both corners (see Joined timing).
     - ``build/pnr/joined``
   * - ``make equivalence``
     - Proves the synthesized 64-tone netlist (``equivalence-synth``) and the routed one (``equivalence-routed``) equal to the RTL.
     - ``build/equivalence``
   * - ``make gate-sim``
     - Runs the top-level cases of ``GATE_CASES`` on the synthesized 64-tone netlist with the kit's cell models and no timing, from unknown register values. The default list is ``loopback_basic``, with the loop off, ``track_mode_cycle``, which runs the loop closed through two resonator plants from OFF through RUN and HOLD back to OFF, and ``capture_events_single``, which sends photon pulses from six resonator plants as events in EVENTS mode. ``make gate-sim-routed`` runs the same cases on the routed units joined under the synthesized top.
     - ``build/synth/gate``

The routed netlist of the whole block is the top module of the synthesized netlist with the ``6_final.v`` of every unit, written to ``build/pnr/tbx_top_routed.v``. ``FLOW_THREADS`` (4 by default) sets the threads of every step. You need the flow in ``$FLOW_HOME``.

You can run the whole flow unattended with ``make synth-small pnr pnr-summary pnr-joined equivalence gate-sim gate-sim-routed``. Every step fails with a message and a non-zero exit when it misses its target, so make stops at the first miss (add ``-k`` to run on through the steps that do not depend on it). The steps fail as follows:

* ``make synth`` fails when the timing report of a build has a negative worst slack or none. ``make synth-small`` keeps the units of ``PNR_UNITS`` as modules and also fails when one of them is not a module of the 64-tone netlist, and ``make pnr-<unit>`` makes the same check of its unit before it starts.
* ``make pnr`` fails when the layout of a unit ends with an error or stops before its final netlist, parasitics and reports are written, and then runs ``make pnr-summary``.
* ``make pnr-summary`` and ``make pnr-joined`` fail when a report or one of its sections is missing, when a line that they look for cannot be read, and when a target is missed (an unrouted net, a router DRC violation or negative slack). ``make pnr-summary`` also fails when the list of units ``PNR_UNITS`` differs from the modules that ``tbx_top`` instantiates in the 64-tone netlist. Both also fail when ``tbx_top`` holds a cell of its own rather than a routed unit, because no layout would hold it.
* ``make equivalence`` fails on any verdict but equivalent, including a check that runs out of time.
* ``make gate-sim`` runs every case of ``GATE_CASES`` and fails if any case ends without its pass line or with a cycle in which a control output is unknown.

Run time and memory
~~~~~~~~~~~~~~~~~~~

The figures below were taken on commit ``ef42e9a``, whose RTL, constraints and flow are those of release 1.0, on a machine of 8 cores shared with other jobs (simulations and proofs), with ``FLOW_THREADS=4``. The steps ran one after another, except the layout, which ran two units at a time. The whole rerun took 47 minutes. Peak memory was not recorded for the joined timing, equivalence and gate-level steps in this run, and the figures given for them are those of the previous rerun on ``6c99c09``.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - ``make synth``, both builds
     - 9.7 min
     - 5.7 GB (1,024 tones), 2.6 GB (64 tones)
   * - ``make pnr``, two units at a time
     - 15.8 min
     - 1.6 GB for each unit
   * - ``make pnr-tbx_synth``, the longest unit
     - 7.3 min
     - 1.6 GB
   * - ``make pnr-joined``
     - 0.4 min
     - 2.9 GB
   * - ``make equivalence-synth``
     - 9.6 min
     - 10.5 GB
   * - ``make equivalence-routed``
     - 8.5 min
     - 10.5 GB
   * - ``make gate-sim``, ``make gate-sim-routed``
     - 0.6 and 0.6 min
     - 0.9 and 1.0 GB

Layout unit by unit
-------------------

The 64-tone netlist has 373,703 cells (``make synth-small`` on ``ef42e9a``), which is far past the 40,000 cells up to which a block is laid out whole. Every unit of ``tbx_top`` is therefore laid out on its own from one configuration and one constraint file. The constraints budget each unit's ports as they do the block's, with 600 ps maximum and 50 ps minimum delays on every data port. ``tbx_qmon``, ``tbx_tone``, ``tbx_demod``, ``tbx_anly`` and ``tbx_synth`` are larger than 40,000 cells after layout (``make pnr`` on ``6c99c09``), and they were routed whole.

Note the following settings of ``syn/config.mk`` and ``syn/constraints.sdc``:

* Cores are sized at 45 % utilization, but for ``tbx_reset_sync``, which gets a fixed 20 um die because a smaller one cannot hold the power straps.
* ``syn/repair_hold.tcl`` repairs hold after clock tree synthesis with no limit on the share of buffers. The 50 ps minimum input delay and the 50 ps clock uncertainty, which also applies to hold, need more hold buffers than the default share allows. Buffers inserted by repair account for 193,867 of the 589,261 cells of the routed units, and 172,551 of them are hold buffers (counted by instance name in the ``6_final.v`` of each unit on ``6c99c09``).
* Hold in ``tbx_adcfe`` is repaired to a margin of 10 ps. With a margin of 0 its routed layout of the tracked design missed hold at BC by 1.4 ps, from ``cfg_q[6][6]`` to ``phase_q[2][1][6]``, on a path that met hold after global routing.
* Hold in ``tbx_synth`` and ``tbx_crest`` is repaired to a margin of 30 ps (``HOLD_SLACK_MARGIN``) instead of 0. The joined timing finds paths in ``u_fft16`` and in front of the crest meter's magnitude registers that meet hold in the unit but lose up to 21.7 ps at BC when the unit is joined (see Results and Square-wave design, whole flow). The flow's own repairs after clock tree synthesis and global routing take the same margin. It only adds hold buffers and changes no check.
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

Paths between units are thus timed with the real clock arrival in both units and the extracted wires on both sides, rather than against the port budgets. The joined view has two limits. No top-level layout exists, so a net between two units has no wire between their pins, and the timer does not join the receiving unit's wire to the driver (1,062 drivers of such nets are annotated only in part in ``make pnr-joined`` on ``ef42e9a``). The clock reaches every unit's tree from the ``clk`` port at once, with no top-level tree and no wire to the unit's clock pin.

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
     - Synthesis turns 1,645 register bits that hold constants into constants (``make synth-small`` on ``ef42e9a``), so the registers cannot be paired one to one.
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

Every figure below was measured on commit ``ef42e9a``, whose RTL, constraints and flow are those of release 1.0, unless it names another commit. The figures of the hand timing of single paths were taken on ``6c99c09``, which differs from ``ef42e9a`` only in one flop of ``tbx_time``, and were not repeated.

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
     - 1,753,080
     - 427,124
     - 333,020.4
     - +85.6 ps
     - 0 ps
     - ``make synth-product`` on ``ef42e9a``
   * - 64 tones
     - 373,703
     - 95,079
     - 61,872.1
     - +35.7 ps
     - +41 ps
     - ``make synth-small`` on ``ef42e9a``

The target is no negative slack in the timing report at 450 MHz, and both builds meet it. The worst path of the 1,024-tone build runs inside the queue monitor, from ``u_qmon.g_part[1].var_q[6][2]`` to ``u_qmon.g_part[1].update_low_7[25]``. The worst path of the 64-tone build runs from ``u_regs/psel_q`` to ``prdata[4]``, an output that the constraints give a 600 ps output delay. Note that the layout estimate of the 1,024-tone build meets the clock with nothing to spare, on a path from ``u_adcfe.first_q[10]`` into the products of ``u_anly``. That build is not laid out, and the estimate is not a target.

Layout of the 64-tone units, measured by ``make pnr`` and ``make pnr-summary`` on ``ef42e9a``. Cells are the standard cells after layout, with tap and tie cells but without fill cells. Slacks are in picoseconds after detailed routing, with parasitics extracted from the routed wires, and include the recovery and removal checks of the clears.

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
     - 40,934
     - 10
     - 41,334 of 41,334
     - 0
     - 422.2
     - 65.9
     - 1,125.9
     - 4.2
   * - ``tbx_time``
     - 7,685
     - 0
     - 7,607 of 7,607
     - 0
     - 421.2
     - 55.4
     - 1,028.5
     - 6.4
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
     - 19,750
     - 0
     - 21,172 of 21,172
     - 0
     - 423.0
     - 60.5
     - 1,337.7
     - 3.9
   * - ``tbx_regs``
     - 39,408
     - 0
     - 38,755 of 38,755
     - 0
     - 96.7
     - 71.5
     - 548.1
     - 5.4
   * - ``tbx_pkt``
     - 34,407
     - 0
     - 33,269 of 33,269
     - 0
     - 707.7
     - 68.5
     - 850.1
     - 4.4
   * - ``tbx_tone``
     - 71,387
     - 2
     - 71,664 of 71,664
     - 0
     - 822.7
     - 64.9
     - 1,238.2
     - 5.0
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
     - 144,553
     - 0
     - 158,389 of 158,389
     - 0
     - 489.0
     - 95.5
     - 768.4
     - 24.0

Every unit is fully routed with no router DRC violation, and every unit meets setup and hold at both corners. The worst setup paths of ``tbx_anly`` (10.3 ps, from ``in[23]``), ``tbx_regs`` (96.7 ps, ``time_rsp`` to ``apb_rsp``) and ``tbx_demod`` (124.4 ps, from ``refs``) start at a port, so they are set by the 600 ps port budgets rather than by the logic inside the unit. The joined timing below gives the real paths through those ports far more slack.

Joined timing, measured by ``make pnr-joined`` on ``ef42e9a``, on the layouts above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - Across a unit border
     - 252.8
     - 94.3
     - 927.4
     - 31.0
   * - Between two units' registers
     - 303.5
     - 260.2
     - 1,281.7
     - 88.3
   * - All paths
     - 252.8
     - 48.6
     - 927.4
     - 1.2

Every path meets setup and hold at both corners, so ``make pnr-joined`` passes. The worst setup path across a border runs from ``u_regs/address[4]`` to ``prdata[14]`` at WC, and from ``u_regs/address[2]`` to ``prdata[13]`` at BC. The worst hold path across a border runs from the ``pps`` input into ``u_time/u_pps.pps_q`` at both corners. Between units, the worst hold path at both corners is the removal of a clear in ``u_time`` after the reset release from ``u_reset_sync``. The worst hold path of all at BC (+1.2 ps) lies inside ``u_anly``, from ``u_fft.a_re[0][1][9]`` to ``u_fft.g_twiddle[0].g_point[1].g_rotate.delay_re[0][9]``.

On commit ``a0be833``, with hold repaired to 0 ps in every unit, ``make pnr-joined`` failed by −6.27 ps at BC from ``u_synth/u_fft16.b_re[2][3][18]`` to ``u_synth/u_fft16.even_diff2_re[3][19]``, and it was the only path with negative slack. The path passes one full adder (``_171191_``, input A to SN), whose carry input is driven from the same register through a second adder. The joined run takes these two inputs to switch together and lowers the adder's delay by 21.7 ps. Timed in ``tbx_synth`` alone, with the same nets, parasitics and arrivals at the adder, the path met hold by 15.6 ps. The cause of the difference between the two runs has not been found. The joined run on ``700693d`` showed the same effect on another adder of ``u_fft16`` (−4.7 ps). The hand timing of that path is kept in ``tools/logs/pnr.txt`` and was not repeated on ``6c99c09``.

The joined run keeps its treatment of such inputs. Instead, hold in ``tbx_synth`` is now repaired to a 30 ps margin, which covers the 21.7 ps loss and leaves room for the change after routing. In ``make pnr-joined`` on ``6c99c09`` the same path meets hold at BC by 9.4 ps, with a hold buffer added before the register, and the worst hold slack at a register's data input inside ``u_synth`` is 4.6 ps at BC and 65.5 ps at WC (``u_fft16.g_twiddle[3].g_point[2].g_multiply.high_ir[21]``), against 24.0 ps at BC when the unit is timed alone. The margin costs 21,482 cells in ``tbx_synth`` (123,071 on ``a0be833``, 144,553 now), and its setup slack did not drop. The figures of that path and of ``u_synth`` were timed by hand with ``report_checks`` after ``syn/joined_timing.tcl``, on the design and parasitics of ``make pnr-joined`` on ``6c99c09`` (excerpts in ``tools/logs/pnr.txt``).

Equivalence, measured by ``make equivalence-synth`` and then ``make equivalence-routed`` on ``ef42e9a``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Synthesized, 64 tones
     - Equivalent (exit 0), 18 macros compared at their pins
     - 6.8 min
   * - Routed, 64 tones
     - Equivalent (exit 0), 18 macros compared at their pins
     - 5.9 min

Gate-level run, measured by ``make gate-sim`` and ``make gate-sim-routed`` on ``ef42e9a``:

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

Tracked design
~~~~~~~~~~~~~~

The resonance-tracking loop changed ``tbx_demod``, ``tbx_qmon``, ``tbx_pkt``, ``tbx_regs``, ``tbx_time`` and ``tbx_tone`` and added ``tbx_track``, which synthesis keeps whole and the layout takes as a unit of its own. The whole flow was rerun for release 1.1 on commit ``3964f09``, whose RTL, constraints, layout settings and flow are those of the release: both builds synthesized, every unit laid out, the joined timing, both equivalence checks and both gate-level runs. The only change to the layout settings since release 1.0 is the 10 ps hold margin of ``tbx_adcfe``. The figures of the sections above are those of release 1.0.

Synthesis, measured by ``make synth-small`` and ``make synth-product``:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Setup slack, report
   * - 64 tones
     - 415,076
     - 106,490
     - 68,103.4
     - +2.9 ps
   * - 1,024 tones
     - 1,771,006
     - 433,727
     - 341,938.4
     - +14.5 ps

At 64 tones the worst path of the timing report runs from ``u_regs/address[4]`` to ``prdata[24]``, an output with a 600 ps output delay. At 1,024 tones it runs through the increment of a tracking counter, from ``u_regs.u_track_regs.u_counters.counter[1][1]`` to ``counter[1][30]``. Before the error products of ``tbx_track_tone`` were split into 8 x 8 byte products over three adder stages, both builds missed the clock on them, by 195.2 ps at 64 tones and 127.2 ps at 1,024 tones.

Layout of the 64-tone units, measured by ``make pnr`` and ``make pnr-summary``. Slacks are in picoseconds.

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
     - 42,316
     - 10
     - 42,400 of 42,400
     - 0
     - 427.1
     - 64.4
     - 1,162.1
     - 3.5
   * - ``tbx_time``
     - 7,924
     - 0
     - 7,843 of 7,843
     - 0
     - 484.6
     - 59.4
     - 890.3
     - 6.1
   * - ``tbx_csum``
     - 18,037
     - 0
     - 18,948 of 18,948
     - 0
     - 753.8
     - 69.3
     - 1,194.2
     - 4.4
   * - ``tbx_adcfe``
     - 19,592
     - 0
     - 20,959 of 20,959
     - 0
     - 405.6
     - 69.9
     - 1,282.5
     - 8.0
   * - ``tbx_regs``
     - 42,444
     - 0
     - 41,728 of 41,728
     - 0
     - 62.1
     - 70.8
     - 542.0
     - 5.1
   * - ``tbx_pkt``
     - 42,724
     - 0
     - 41,420 of 41,420
     - 0
     - 874.2
     - 71.5
     - 924.9
     - 5.9
   * - ``tbx_tone``
     - 71,696
     - 2
     - 71,706 of 71,706
     - 0
     - 798.2
     - 62.6
     - 1,229.8
     - 3.0
   * - ``tbx_demod``
     - 96,430
     - 8
     - 99,217 of 99,217
     - 0
     - 173.8
     - 61.5
     - 709.7
     - 0.7
   * - ``tbx_track``
     - 49,983
     - 0
     - 49,258 of 49,258
     - 0
     - 498.3
     - 63.5
     - 756.4
     - 4.1
   * - ``tbx_anly``
     - 117,855
     - 0
     - 134,376 of 134,376
     - 0
     - 41.2
     - 65.9
     - 855.1
     - 3.7
   * - ``tbx_synth``
     - 145,619
     - 0
     - 159,453 of 159,453
     - 0
     - 291.6
     - 94.4
     - 674.9
     - 18.7

Every unit is fully routed with no router DRC violation and meets setup and hold at both corners. Before its hold margin was raised, ``tbx_adcfe`` missed hold at BC by 1.4 ps (19,828 cells, every other figure met, ``make pnr-tbx_adcfe`` on ``d54351a``). The thinnest hold slack is now 0.7 ps at BC in ``tbx_demod``, between two registers of the accumulator dump (``u_acc.dump[50][11]`` to ``u_acc.dump[48][11]``).

Joined timing, measured by ``make pnr-joined`` on the layouts above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - Across a unit border
     - 78.1
     - 80.5
     - 859.9
     - 26.1
   * - Between two units' registers
     - 313.8
     - 257.0
     - 1,293.0
     - 80.9
   * - All paths
     - 78.1
     - 61.6
     - 859.9
     - 0.7

Every path meets setup and hold at both corners. The worst setup path runs from ``u_time/cs_first`` through the register file's read select to ``prdata[21]`` at both corners, and it lost 174.7 ps against release 1.0. The worst hold path of all is the 0.7 ps path inside ``u_demod`` above, with the same slack as in the unit. The worst hold path across a border runs from ``adc_data[120]`` into ``u_adcfe/adc_q[120]``. 1,451 drivers have no parasitics and 484 have them in part, which are the nets between units.

Equivalence, measured by ``make equivalence-synth`` and ``make equivalence-routed``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Synthesized, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 30.1 min, beside the layout
   * - Routed, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 7.1 min

On the machine's own, with layouts and simulations beside it, a check of the synthesized netlist with ``FLOW_THREADS=2`` once ended undecided when its 3,600 s limit ran out (exit 2, 73,631 compare points open, on ``5b948e2``). Each check needs up to 12.4 GB, so run no two of them at once on a machine of 24 GB.

Gate-level runs, measured by ``make gate-sim`` and ``make gate-sim-routed``:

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
   * - Synthesized, 64 tones
     - ``track_mode_cycle``
     - Pass, 17 frames matched the model, 12 of them in record format 1
     - 0 of 38,000
     - 0 of 38,015
   * - Routed, 64 tones
     - ``loopback_basic``
     - Pass, 11 frames matched the model
     - 0 of 26,000
     - 0 of 26,015
   * - Routed, 64 tones
     - ``track_mode_cycle``
     - Pass, 17 frames matched the model, 12 of them in record format 1
     - 0 of 38,000
     - 0 of 38,015

In ``track_mode_cycle`` the loop is switched from OFF to RUN while windows run, moves two tones through three tracking landings, is held and released, and returns to OFF. The ADC words of the resonator plants matched the model on every cycle (38,000 of 38,000) in both runs.

Run time of this run, with ``FLOW_THREADS=4`` unless the table says otherwise. Synthesis of the 64-tone build ran first, then the 1,024-tone synthesis, the equivalence check and the gate-level runs of the synthesized netlist beside the layout, and then the joined timing, the check and the gate-level runs of the routed netlist side by side. The machine was shared with a test suite and the mutant proofs during the layout, at a load average of 15 to 45 on its 8 cores.

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
   * - ``make synth-small``
     - 2.5 min (2.6 GB peak)
   * - ``make synth-product``
     - 31.1 min, beside the layout (6.2 GB peak)
   * - ``make pnr``, two units at a time
     - 34.8 min
   * - ``make pnr-joined``
     - 0.5 min
   * - ``make equivalence-synth``
     - 30.1 min, beside the layout
   * - ``make equivalence-routed``
     - 7.1 min
   * - ``make gate-sim``, ``FLOW_THREADS=2``
     - 14.1 min beside the layout (4.3 and 8.9 min for the two cases)
   * - ``make gate-sim-routed``, ``FLOW_THREADS=2``
     - 1.1 min (31 s and 27 s for the two cases)

The joined timing, the routed check and the routed gate-level runs read one routed netlist, which each target writes when it is missing. Started as three separate make commands at once, they wrote it together and each read a broken file, so build it first (``make build/pnr/tbx_top_routed.v`` with its full path) or start them from one make. The figures above are from the rerun after the netlist was written once.

The worst setup path of the routed ``tbx_track`` runs from the port ``ctl`` to the port ``status`` and is set by the two 600 ps port budgets. The worst hold path at BC, 4.1 ps, lies between two registers of the outlier screen.

Capture design
~~~~~~~~~~~~~~

Photon-pulse capture changed ``tbx_demod``, ``tbx_time``, ``tbx_track``, ``tbx_qmon``, ``tbx_pkt``, ``tbx_regs`` and ``tbx_top`` and added ``tbx_pulse`` and ``tbx_event``, which synthesis keeps whole and the layout takes as units of their own, so 14 units are laid out. At 64 tones every array of the two new units is 4,096 bits or smaller and is held in registers, so neither unit has a macro. The layout settings are those of release 1.1. The final RTL followed these runs and is treated in the next section. Synthesis ran on a copy of the tree whose RTL is that of commit ``d06bbb9``, and the layout summary, the joined timing, the equivalence checks and the gate-level runs on a copy of commit ``04e0858``, which holds the same RTL and the flow changes of this section: the two new units among the kept units of synthesis and in ``PNR_UNITS``, the capture case in ``GATE_CASES``, and the top module's own gate in the layout summary and the joined timing.

Synthesis, measured by ``make synth-small`` and ``make synth-product`` on ``d06bbb9``:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Setup slack, report
     - Setup slack, layout estimate
   * - 64 tones
     - 489,912
     - 129,480
     - 79,734.9
     - −12.0 ps (missed)
     - +52 ps
   * - 1,024 tones
     - 1,798,918
     - 441,554
     - 366,999.5
     - +85.7 ps
     - +42 ps

The 1,024-tone build meets the clock. Its worst path runs inside the quality monitor, from ``u_qmon.g_part[0].var_q[6][2]`` to ``update_low_7[25]``, as on release 1.0. The 64-tone build misses the clock by 12.0 ps on the read select of the register file, from ``u_regs/address[4]`` to ``prdata[24]``, an output with a 600 ps output delay. That is the only endpoint with negative slack, and the next are the byte products of ``tbx_track_tone`` (+8.3 ps, ``u_track/g_lane[0].u_tone.zs_im_3[7]`` to ``low_low_4[0][15]``) and ``prdata[23]`` (+11.5 ps). Note that ``make synth-small`` therefore fails on this tree, and the unattended flow of Running the flow stops there. The steps below were run one by one on the netlist that it wrote.

On commit ``6da56b7``, one register earlier, ``make synth-small`` met the clock by 8.3 ps, on the ``tbx_track_tone`` path above, and the read paths of ``u_regs`` had more than 74 ps. Registering the aborted count in ``tbx_pulse`` (below) changed the netlists of ``tbx_pulse``, ``tbx_demod`` and ``tbx_regs`` only, and synthesis then mapped the read select of ``tbx_regs`` anew. Its worst path now passes a net of 47 loads driven by one OR2x2 gate. A second form of the same register (as wide as the active count), synthesized on a copy of the tree and not committed, gave the same −12.0 ps. The register file's read path thus moves by about 90 ps with changes outside it, and its margin in the timing report cannot be relied on. The layout repairs it: in the joined timing below the worst path to ``prdata`` has 172.7 ps at WC and 892.1 ps at BC.

Layout of the 64-tone units, measured by ``make pnr-<unit>`` for every unit and ``make pnr-summary``. Slacks are in picoseconds.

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
     - 42,280
     - 10
     - 42,791 of 42,791
     - 0
     - 405.2
     - 63.4
     - 1,125.9
     - 3.2
   * - ``tbx_time``
     - 7,894
     - 0
     - 7,827 of 7,827
     - 0
     - 426.0
     - 60.1
     - 888.7
     - 6.6
   * - ``tbx_csum``
     - 18,037
     - 0
     - 18,948 of 18,948
     - 0
     - 753.8
     - 69.3
     - 1,194.2
     - 4.4
   * - ``tbx_adcfe``
     - 19,904
     - 0
     - 21,315 of 21,315
     - 0
     - 409.5
     - 62.5
     - 1,311.3
     - 6.4
   * - ``tbx_regs``
     - 46,272
     - 0
     - 45,464 of 45,464
     - 0
     - 72.1
     - 66.6
     - 539.2
     - 3.3
   * - ``tbx_pkt``
     - 44,947
     - 0
     - 44,150 of 44,150
     - 0
     - 472.7
     - 70.9
     - 736.7
     - 6.7
   * - ``tbx_tone``
     - 71,921
     - 2
     - 71,929 of 71,929
     - 0
     - 825.3
     - 67.4
     - 1,236.9
     - 5.9
   * - ``tbx_demod``
     - 106,027
     - 8
     - 108,601 of 108,601
     - 0
     - 116.6
     - 65.5
     - 635.1
     - 3.6
   * - ``tbx_track``
     - 56,446
     - 0
     - 55,719 of 55,719
     - 0
     - 548.9
     - 66.2
     - 778.8
     - 2.8
   * - ``tbx_pulse``
     - 60,761
     - 0
     - 59,109 of 59,109
     - 0
     - 74.5
     - 68.8
     - 865.1
     - 5.5
   * - ``tbx_event``
     - 49,026
     - 0
     - 47,792 of 47,792
     - 0
     - 606.4
     - 70.1
     - 1,138.9
     - 2.9
   * - ``tbx_anly``
     - 117,231
     - 0
     - 134,050 of 134,050
     - 0
     - 9.4
     - 61.6
     - 838.7
     - 2.6
   * - ``tbx_synth``
     - 146,030
     - 0
     - 159,864 of 159,864
     - 0
     - 344.1
     - 90.4
     - 656.1
     - 17.0

Every unit is fully routed with no router DRC violation and meets setup and hold at both corners. The netlists are deterministic: a second synthesis of the same RTL with another thread count gave byte-identical unit modules, and the 64-tone netlist of ``6da56b7`` is byte-identical to that of ``1c99d3c``. Nine units keep their layouts from the netlist of ``1c99d3c``. ``tbx_csum`` and ``tbx_adcfe`` were laid out again from the netlist of ``6da56b7``, with the same reports as before, and ``tbx_demod``, ``tbx_pulse`` and ``tbx_regs`` from that of ``d06bbb9``, whose other unit modules are byte-identical to those laid out. The thinnest setup slacks (``tbx_anly`` 9.4 ps from ``in``, ``tbx_regs`` 72.1 ps from ``capture_status`` to ``apb_rsp`` and ``tbx_pulse`` 74.5 ps from ``pulse_in``) start at a port and are set by the 600 ps port budgets. The thinnest hold slack is 2.6 ps at BC in ``tbx_anly``, and ``tbx_track`` and ``tbx_event`` keep 2.8 ps and 2.9 ps.

The 64-tone top module now holds one gate of its own, the AND of the drain's valid and first bits into ``tbx_event``. No unit contains it, so ``make pnr-summary`` lists it and ``make pnr-joined`` times it, like the nets between units, without wires.

Joined timing, measured by ``make pnr-joined`` on ``04e0858``, on the layouts above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - Across a unit border
     - 15.8
     - 84.0
     - 892.1
     - 25.3
   * - Between two units' registers
     - 15.8
     - 267.0
     - 1,166.5
     - 88.4
   * - All paths
     - 15.8
     - 61.6
     - 892.1
     - 2.0

Every path meets setup and hold at both corners. The worst setup path at WC leaves ``u_demod`` from ``bank_state[1][0]``, passes the frame builder's handshake logic in ``u_pkt`` and returns to ``u_demod/u_result_buf.read_tone[1]``. It crosses two unit borders, and hold buffers that ``tbx_demod`` adds on it for the 50 ps minimum port delay take 797.8 ps of it. At BC the worst setup path runs from ``u_pulse/region_state_q[0]`` to ``prdata[10]``. The worst hold path of all lies inside ``u_anly`` (2.0 ps at BC), and the worst hold path across a border runs from ``adc_data[44]`` into ``u_adcfe/adc_q[44]``. 1,458 drivers have no parasitics and 531 have them in part, which are the nets between units.

The first joined run, on the RTL of ``6da56b7``, missed setup at WC by 299.9 ps on ten bits of the ``CAPTURE_ABORTED`` counter (total −2,158.4 ps). The path ran from ``u_demod/soon_left[0]`` through the drain's valid bit into ``tbx_pulse``, through its clearing test and the aborted count, which were combinational, and on into the counter's adder in ``u_regs``. Synthesis met the clock on it, because it times the block with ideal clocks and without the hold buffers of the layout, which padded the path with 333 ps at the drain input of ``tbx_pulse``, 339 ps on its clearing net and 317 ps before the counter. ``tbx_pulse`` now registers the aborted count, so ``CAPTURE_ABORTED`` counts a clearing window's aborted pulses in cycle c_d + 1, and the counter's worst path, now from ``u_pulse/aborted_q[0]``, has 604.5 ps at WC. No endpoint outside that counter had less than 115 ps in the first run. The paths to ``prdata`` and to the counter were timed with ``report_checks`` on the design that ``syn/joined_timing.tcl`` reads, as excerpted in ``tools/logs/pnr.txt``.

Equivalence, measured by ``make equivalence-synth`` and then ``make equivalence-routed`` on ``04e0858``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Synthesized, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 7.4 min
   * - Routed, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 8.3 min

Gate-level runs, measured by ``make gate-sim`` and ``make gate-sim-routed`` on ``04e0858``:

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
   * - Synthesized, 64 tones
     - ``track_mode_cycle``
     - Pass, 17 frames matched the model, 12 of them in record format 1
     - 0 of 38,000
     - 0 of 38,015
   * - Synthesized, 64 tones
     - ``capture_events_single``
     - Pass, 19 event frames with 6 events matched the model
     - 0 of 42,000
     - 0 of 42,017
   * - Routed, 64 tones
     - ``loopback_basic``
     - Pass, 11 frames matched the model
     - 0 of 26,000
     - 0 of 26,015
   * - Routed, 64 tones
     - ``track_mode_cycle``
     - Pass, 17 frames matched the model, 12 of them in record format 1
     - 0 of 38,000
     - 0 of 38,015
   * - Routed, 64 tones
     - ``capture_events_single``
     - Pass, 19 event frames with 6 events matched the model
     - 0 of 42,000
     - 0 of 42,017

In ``capture_events_single`` capture runs in EVENTS mode in ADC mode with noise. Single photon pulses on six tones pass through their resonator plants, and each is sent as one event, while every window frame is suppressed. The ADC words of the plants matched the model on every cycle (42,000 of 42,000) in both runs.

Run time of this run, with ``FLOW_THREADS=3`` unless the table says otherwise, on a machine shared with test suites, proofs and mutant runs at a load average of 11 to 27 on its 8 cores. The units were laid out two at a time, each by its own ``make pnr-<unit>``, not by one ``make pnr``. Each layout time is the sum of its stage logs (``scripts/pnr_summary.py --times``).

.. list-table::
   :header-rows: 1

   * - Step
     - Wall time
     - Peak memory
   * - ``make synth-small``, ``FLOW_THREADS=2``, beside the 1,024-tone synthesis
     - 5.3 min
     - 2.4 GB
   * - ``make synth-product``
     - 14.7 min
     - 6.0 GB
   * - ``make pnr-<unit>``, the longest units
     - 8.7 min (``tbx_anly``), 7.6 min (``tbx_synth``)
     - 1.4 and 1.6 GB
   * - ``make pnr-tbx_pulse``, ``make pnr-tbx_event``
     - 1.9 and 3.5 min
     - 0.8 and 0.7 GB
   * - ``make pnr-joined``
     - 0.6 min
     - 3.8 GB
   * - ``make equivalence-synth``
     - 7.4 min
     - 9.0 GB
   * - ``make equivalence-routed``
     - 8.3 min
     - 8.8 GB
   * - ``make gate-sim``, ``make gate-sim-routed``, ``FLOW_THREADS=2``, side by side
     - 3.1 and 3.0 min (65 s, 52 s and 58 s, then 48 s, 61 s and 63 s for the three cases)
     - 1.1 and 1.3 GB

The layout runs took about 50 minutes of wall time in all, in five rounds of two at a time. Six of the 20 unit runs repeated a unit: ``tbx_csum``, ``tbx_adcfe`` and ``tbx_regs`` once the RTL was final, and ``tbx_demod``, ``tbx_pulse`` and ``tbx_regs`` after the register in ``tbx_pulse``. The equivalence checks ran one at a time, with nothing but the gate-level runs of this flow beside them.

Capture design, final RTL
~~~~~~~~~~~~~~~~~~~~~~~~~

Two RTL changes followed the runs above. Commit ``7d47fbe`` takes the drain start of ``tbx_event`` from ``tbx_pulse``, so the top module holds no gate of its own, and ``91e5e24`` decodes the register file's unit selects and the main page's word select in the setup cycle. The flow was rerun on a copy of commit ``91e5e24``, whose RTL is the final RTL of the capture design: both syntheses, the layout of every unit whose netlist changed, the joined timing, both equivalence checks and both gate-level runs.

Synthesis, measured by ``make synth-small`` and ``make synth-product`` on ``91e5e24``:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Setup slack, report
     - Setup slack, layout estimate
   * - 64 tones
     - 490,308
     - 129,523
     - 79,762.5
     - +71.4 ps
     - +49 ps
   * - 1,024 tones
     - 1,794,589
     - 441,579
     - 366,599.0
     - +86.7 ps
     - +4 ps

Both builds meet the clock. At 64 tones the worst path runs inside ``tbx_pulse_tone``, from ``u_pulse/g_lane[1].u_tone.baseline_q[10][0]`` to ``moved_11[31]``, and the worst read path of the register file, from ``u_regs/address[2]`` to ``prdata[14]``, has 83.4 ps. At 1,024 tones the worst path runs inside the quality monitor, from ``u_qmon.g_part[1].var_q[6][2]`` to ``update_low_7[25]``.

The new RTL changed the netlists of 11 units against those laid out above, compared module by module with the netlist of each unit's layout. Only ``tbx_reset_sync``, ``tbx_csum`` and ``tbx_event`` kept theirs (``tbx_event`` had been laid out again from the netlist of ``7d47fbe``, whose module is the same), so the other 11 were laid out again by ``make pnr-<unit>``. Layout, measured by ``make pnr-<unit>`` and ``make pnr-summary`` on ``91e5e24``, with slacks in picoseconds:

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
     - 42,250
     - 10
     - 42,469 of 42,469
     - 0
     - 414.1
     - 62.8
     - 1,090.8
     - 3.8
   * - ``tbx_time``
     - 8,020
     - 0
     - 7,932 of 7,932
     - 0
     - 363.8
     - 50.2
     - 881.9
     - 6.4
   * - ``tbx_csum``
     - 18,037
     - 0
     - 18,948 of 18,948
     - 0
     - 753.8
     - 69.3
     - 1,194.2
     - 4.4
   * - ``tbx_adcfe``
     - 19,782
     - 0
     - 21,204 of 21,204
     - 0
     - 414.3
     - 60.4
     - 1,287.7
     - 5.3
   * - ``tbx_regs``
     - 46,996
     - 0
     - 46,179 of 46,179
     - 0
     - 95.4
     - 68.5
     - 561.7
     - 4.9
   * - ``tbx_pkt``
     - 45,149
     - 0
     - 44,216 of 44,216
     - 0
     - 471.2
     - 71.6
     - 733.7
     - 7.0
   * - ``tbx_tone``
     - 72,166
     - 2
     - 71,953 of 71,953
     - 0
     - 824.0
     - 64.6
     - 1,234.6
     - 5.4
   * - ``tbx_demod``
     - 101,589
     - 8
     - 104,122 of 104,122
     - 0
     - 137.4
     - 62.3
     - 604.9
     - 1.9
   * - ``tbx_track``
     - 58,259
     - 0
     - 57,310 of 57,310
     - 0
     - 482.0
     - 68.5
     - 749.4
     - 3.4
   * - ``tbx_pulse``
     - 60,511
     - 0
     - 58,854 of 58,854
     - 0
     - 51.6
     - 68.4
     - 698.4
     - 5.5
   * - ``tbx_event``
     - 48,561
     - 0
     - 47,135 of 47,135
     - 0
     - 701.4
     - 70.6
     - 1,176.4
     - 5.3
   * - ``tbx_anly``
     - 117,855
     - 0
     - 134,376 of 134,376
     - 0
     - 41.2
     - 65.9
     - 855.1
     - 3.7
   * - ``tbx_synth``
     - 144,953
     - 0
     - 158,789 of 158,789
     - 0
     - 298.4
     - 76.5
     - 682.2
     - 19.2

Every unit is fully routed with no router DRC violation and meets setup and hold at both corners. The thinnest hold slack is 1.9 ps at BC in ``tbx_demod``. The 11 layouts took 0.4 to 2.2 minutes each by their stage logs, two at a time, on a machine at a load average of about 6.

Joined timing, measured by ``make pnr-joined`` on ``91e5e24``, on the layouts above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - Across a unit border
     - −297.3 (missed)
     - 87.2
     - 970.0
     - 26.6
   * - Between two units' registers
     - −297.3 (missed)
     - 268.4
     - 978.4
     - 91.5
   * - All paths
     - −297.3 (missed)
     - 35.6
     - 970.0
     - −2.9 (missed)

``make pnr-joined`` fails on the final RTL, at two places. At WC setup misses by 297.3 ps on the loop that was the worst path of the runs above (15.8 ps there): from ``u_demod/bank_state[1][1]`` out of ``tbx_demod`` as ``frame_hdr[142]``, through ``tbx_pkt``, which forms ``frame_take`` from it without a register, and back into ``u_demod/u_result_buf.hdr[39]``. ``tbx_pkt`` takes 478.6 ps of it and hold buffers inside ``tbx_demod`` 1,079.5 ps, against 797.8 ps on the layout above. At BC hold misses by 2.9 ps inside ``u_synth``, from ``u_fft16.a_im[1][1][16]`` to ``u_fft16.g_twiddle[1].g_point[1].g_multiply.high_ii[19]``, although the unit's own layout meets hold at BC by 19.2 ps with its 30 ps margin. The cause of that loss was not looked into. Neither miss was repaired: the setup miss needs a change of that handshake in the RTL, and the hold miss a larger hold margin of ``tbx_synth`` or a change of the joined timing. The gate in the top module is gone, and the layout summary and the joined timing again stop on any such cell. Both were rerun after that change on the same layouts and gave the figures above.

Equivalence, measured by ``make equivalence-synth`` and then ``make equivalence-routed`` on ``91e5e24``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Synthesized, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 7.1 min (9.0 GB)
   * - Routed, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 6.6 min (8.9 GB)

Gate-level runs, measured by ``make gate-sim`` (2.7 min) and ``make gate-sim-routed`` (1.8 min) on ``91e5e24`` with ``FLOW_THREADS=2``: every case passes on both netlists with the same results as on the layouts above. ``loopback_basic`` matched 11 frames, ``track_mode_cycle`` 17 frames (12 in record format 1) and ``capture_events_single`` 19 event frames with 6 events, with 0 DAC words that differ from the model and 0 cycles with an unknown control output in each run.

The joined timing, the routed equivalence check and the routed gate-level runs read the routed netlist of these layouts, which holds routed units that meet their own targets but that joined miss the setup and hold targets above.

Square-wave excitation and crest-factor control, units alone
-------------------------------------------------------------

Before the whole flow of the next section was run, each new or changed unit was synthesized alone at the slow corner, seed 0, in both builds, with ``tools/synth_unit.tcl`` (see ``tools/README.rst``). Every path meets 450 MHz. The figures are estimates of synthesis alone, with the 600 ps input budget on every unit port, and no layout, joined timing, equivalence or gate-level run was made with them.

.. list-table:: Synthesis of the changed units alone, slow corner
   :header-rows: 1

   * - Unit
     - Worst slack, 64 tones
     - Worst slack, 1,024 tones
     - Worst path
   * - ``tbx_crest``
     - +400.3 ps (8,755 cells)
     - +400.3 ps
     - inside the meter
   * - ``tbx_synth`` with its tap
     - +129.1 ps (94,178 cells)
     - +129.1 ps
     - inside the bank; +90.5 ps before the tap
   * - ``tbx_search``
     - +112.5 ps
     - +112.5 ps
     - the kept best
   * - ``tbx_regs`` (with the settings, plan, search and crest page)
     - +42.8 ps
     - +41.6 ps
     - the meter's report port into the search's ranking; the read path keeps +319.9 ps and +355.7 ps
   * - ``tbx_tone_lane``
     - +328.3 ps
     - +320.7 ps
     - the remainder compare
   * - ``tbx_tone``
     - +513.6 ps
     - +393.7 ps
     - a lane's remainder
   * - ``tbx_table`` with the staging pass, in a wrapper outside the tree
     - +213.5 ps
     - +201.3 ps
     - the staged offset's add, from a wrapper input; the dither paths keep at least 700 ps

The register file's first form with the search missed by 167.8 ps at 64 tones, on the meter's report through a saturation sum into the search's best. The ranking became one carry-save step and one carry chain with no adder in front, the best's staging pass moved to the cycle after the last report (the datapath chapter gives that cycle), and the front end's idle reload was limited to front-end writes, which together brought the unit to +42.8 ps. That margin was measured at one seed only.

Square-wave design, whole flow
------------------------------

The whole flow was run on the square-wave tree with ``tbx_crest`` laid out as a unit of its own, so 15 units are laid out. The synthesis script takes the units it keeps from ``PNR_UNITS``, and synthesis and each layout run check that every layout unit is a module of the 64-tone netlist. The check refuses the 64-tone netlist of ``20e732b``, whose synthesis kept 14 units and folded ``tbx_crest`` into the top module (``make synth-small`` on a copy of ``20e732b`` with the check added).

Synthesis, measured by ``make synth-small`` and ``make synth-product`` on ``5ffae90``:

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um²)
     - Setup slack, report
     - Setup slack, layout estimate
   * - 64 tones
     - 503,103
     - 132,509
     - 81,765.6
     - +52.4 ps
     - +61 ps
   * - 1,024 tones
     - 1,823,217
     - 449,295
     - 370,719.7
     - +91.3 ps
     - +3 ps

Both builds meet the clock. At 64 tones the worst path is the register file's read path, from ``u_regs/address[2]`` to ``prdata[13]``, and at 1,024 tones a path from ``u_adcfe.first_q[1]`` into the synthesis bank's adder tree (``u_synth.g_lane[2].u_tree_re.product[7][21]``). Two earlier syntheses of the 64-tone build missed:

* With ``tbx_crest`` kept and the capture unit as it was (commit ``c3f7b21``), the report missed by 4.4 ps at one endpoint, ``moved_11[31]`` inside ``tbx_pulse_tone``, where synthesis mapped the baseline update (2 b + step + 1) / 2 as one ripple chain of full adders. The next endpoint had +52.4 ps. Commit ``5ffae90`` adds the low half of that update and its carry in stage 10 and the high half in stage 11, as the area already was, with the same result in every bit (``make unit-pulse``, ``make pulse-target`` and three capture cases pass on it).
* With the former list of 14 units on ``20e732b``, where ``tbx_crest`` is folded into the top, the report missed by 153.2 ps from ``u_time/cs_first`` through two gates of fan-out 140 and 142 into the staging pass's step register in ``u_regs``. Such a net is buffered in layout, and the joined timing below meets on the same paths, but it is the path that moved the 64-tone margin by tens of picoseconds with the seed before (see Caveats).

Layout, measured by ``make pnr`` on ``5ffae90`` and ``make pnr-summary`` on ``497d112``, with slacks in picoseconds. ``tbx_crest`` was laid out again by ``make pnr-tbx_crest`` on ``497d112`` with the 30 ps hold margin. The other 14 units keep the layouts of the whole run, whose settings differ from ``497d112`` only in that margin.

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
     - 42,250
     - 10
     - 42,469 of 42,469
     - 0
     - 414.1
     - 62.8
     - 1,090.8
     - 3.8
   * - ``tbx_time``
     - 8,054
     - 0
     - 7,980 of 7,980
     - 0
     - 438.1
     - 60.8
     - 886.7
     - 6.6
   * - ``tbx_csum``
     - 17,903
     - 0
     - 18,855 of 18,855
     - 0
     - 739.7
     - 38.1
     - 1,188.1
     - 4.1
   * - ``tbx_adcfe``
     - 19,530
     - 0
     - 20,952 of 20,952
     - 0
     - 398.6
     - 73.4
     - 1,316.2
     - 8.6
   * - ``tbx_regs``
     - 53,468
     - 0
     - 52,762 of 52,762
     - 0
     - 155.1
     - 70.7
     - 569.0
     - 5.1
   * - ``tbx_pkt``
     - 45,802
     - 0
     - 45,006 of 45,006
     - 0
     - 455.6
     - 72.0
     - 728.6
     - 7.2
   * - ``tbx_tone``
     - 72,786
     - 2
     - 73,187 of 73,187
     - 0
     - 821.1
     - 68.9
     - 1,230.3
     - 4.8
   * - ``tbx_demod``
     - 100,463
     - 8
     - 103,196 of 103,196
     - 0
     - 59.2
     - 47.3
     - 599.0
     - 0.3
   * - ``tbx_track``
     - 57,241
     - 0
     - 56,383 of 56,383
     - 0
     - 477.8
     - 64.4
     - 747.5
     - 3.3
   * - ``tbx_pulse``
     - 60,861
     - 0
     - 59,223 of 59,223
     - 0
     - 228.9
     - 68.9
     - 694.1
     - 5.6
   * - ``tbx_event``
     - 49,267
     - 0
     - 47,841 of 47,841
     - 0
     - 604.5
     - 69.5
     - 1,141.4
     - 4.8
   * - ``tbx_anly``
     - 119,318
     - 0
     - 136,464 of 136,464
     - 0
     - 21.3
     - 64.5
     - 844.7
     - 4.2
   * - ``tbx_synth``
     - 146,699
     - 0
     - 160,155 of 160,155
     - 0
     - 447.7
     - 94.3
     - 727.8
     - 23.1
   * - ``tbx_crest``
     - 14,820
     - 0
     - 15,989 of 15,989
     - 0
     - 597.1
     - 112.8
     - 1,246.4
     - 26.3

Every unit is fully routed with no router DRC violation and meets setup and hold at both corners. The thinnest setup slack is 21.3 ps in ``tbx_anly`` and the thinnest hold slack 0.3 ps at BC in ``tbx_demod``. ``make pnr`` laid out the 15 units in 346 s, two at a time with four threads each, and ``tbx_crest`` took 22 s again with the margin. With a margin of 0 it had 13,218 cells and met hold at BC by 4.8 ps.

Joined timing, measured by ``make pnr-joined`` on ``497d112``, on the layouts above. Slacks are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Paths
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
   * - Across a unit border
     - 92.6
     - 69.3
     - 908.2
     - 19.7
   * - Between two units' registers
     - 92.6
     - 269.9
     - 1,152.8
     - 83.4
   * - All paths
     - 92.6
     - 47.5
     - 908.2
     - 0.3

The joined timing meets. The worst setup path is again the frame-take loop from ``u_demod/bank_state[1][0]`` through ``tbx_pkt`` back into the result buffer's header (``u_demod/u_result_buf.hdr[148]``), which missed by 297.3 ps on the layouts of the capture design and meets here by 92.6 ps, with no change to that handshake. Its margin therefore rests on the hold buffers that each layout of ``tbx_demod`` happens to put on it. The worst hold path of all is inside ``u_demod`` (0.3 ps at BC, as in the unit alone). The first joined run, with ``tbx_crest`` laid out at a hold margin of 0, missed hold at BC by 4.35 ps from ``u_crest/tap_q[137]`` to ``part_magnitude[6][18]`` and by 3.0 ps on a second such path. The joined run gave the AO21 and XOR2 cells of that path 5.4 ps and 10.8 ps, where the unit timed alone with its own parasitics gives them 15.6 ps and 18.6 ps and meets by 13.8 ps, the same loss as on the adders of ``u_fft16``. The 30 ps margin of ``tbx_synth`` was given to ``tbx_crest`` too, which cost 1,602 cells.

Equivalence, measured by ``make equivalence-synth`` on ``5ffae90`` and ``make equivalence-routed`` on ``497d112``:

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
     - Wall time
   * - Synthesized, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 3.2 min
   * - Routed, 64 tones
     - Equivalent (exit 0), 20 macros compared at their pins
     - 3.6 min

Gate-level runs, measured by ``make gate-sim`` on ``5ffae90`` and ``make gate-sim-routed`` on ``497d112`` with ``FLOW_THREADS=2``: every case passes on both netlists. ``loopback_basic`` matched 11 frames, ``track_mode_cycle`` 17 frames (12 in record format 1) and ``capture_events_single`` 19 event frames with 6 events, with 0 DAC words that differ from the model and 0 cycles with an unknown control output in each run. No square-mode case runs at gate level.

Later commits change no RTL that synthesis reads. The one RTL change after ``497d112`` is in the simulation checker of ``tbx_pps``, inside its ``ifndef SYNTHESIS`` block. The flow ran on a machine of 8 cores shared with simulations of other work. The equivalence checks and the gate-level runs ran beside each other and beside the layout of ``tbx_crest``.

Caveats
-------

* The joined timing has no top-level wires and no top-level clock tree. The skew between the units' trees (up to 207 ps at WC in ``make pnr-joined`` on ``6c99c09``) is timed as it is, with nothing to balance it.
* Hold in the joined timing is thin. On the tracked design the worst path of all has 0.7 ps at BC inside ``u_demod``, whose hold is repaired to 0 ps (1.2 ps inside ``u_anly`` on release 1.0). A change in any unit can bring back a joined hold miss of the kind seen on ``a0be833``.
* The reference of the RTL holds x in a memory read and in a constant. The equivalence check takes such an x as a value that can be anything, as synthesis does.
* Glitches on the clears are not checked by the equivalence runs, because the control rule is off.
* ``make pnr-joined`` failed on the final RTL of the capture design, by 297.3 ps of setup at WC on the handshake loop from ``tbx_demod`` through ``tbx_pkt`` and back, and by 2.9 ps of hold at BC inside ``tbx_synth`` (Capture design, final RTL). On the square-wave tree the same loop meets by 92.6 ps and the joined hold by 0.3 ps with no change to the handshake, so a new layout of ``tbx_demod`` or ``tbx_pkt`` can miss again.
* The 64-tone synthesis of ``d06bbb9`` missed the clock in its timing report by 12.0 ps on the register file's read select (Capture design), and ``91e5e24`` meets it by 71.4 ps. Its read paths moved by about 90 ps with a one-register change in another unit, so the report's margin on them says little about the next change. Trial syntheses with two other seeds, outside the flow (a copy of the synthesis script with the seed set), missed the clock on ``d06bbb9`` by 221.4 ps (seed 1, ``u_time/cs_first`` to the sweep's offset in ``u_regs``) and 87.2 ps (seed 2, ``u_regs/address[4]`` to ``prdata[15]``), and on ``91e5e24`` by 15.9 ps (seed 1, ``u_time/cs_first`` to ``u_regs/u_change.pending``) and 20.0 ps (seed 2, ``u_time/cs_first`` to ``u_regs/u_change.n_pending[1]``). On ``91e5e24`` no read path is among the worst at any of the three seeds, so the remaining seed spread lies in the change control. On the square-wave tree the same path from ``u_time/cs_first`` missed by 153.2 ps at the default seed with ``tbx_crest`` folded into the top, and met with it kept (Square-wave design, whole flow).
* On the layouts of ``d06bbb9`` the worst joined setup path had 15.8 ps at WC, and on those of ``91e5e24`` it misses. It leaves and re-enters ``u_demod`` through ``u_pkt``, and hold buffers of ``u_demod`` take 797.8 ps of it. A path that passes through a unit from port to port is budgeted at each unit's ports, not as a whole, so only the joined timing sees it.
* On ``d06bbb9`` the gate in the top module of the 64-tone netlist had no layout, and the joined timing timed it without wires. ``7d47fbe`` removed it.

Not run
-------

* On the tracked design: the hand timing of the ``u_synth`` paths of the joined run.
* Layout of the 64-tone block as one design, and any layout of the 1,024-tone build.
* Equivalence and gate-level runs of the 1,024-tone build.
* Gate-level runs of any case but ``loopback_basic``, ``track_mode_cycle`` and ``capture_events_single``, and any gate-level run with timing.
* Synthesis with any seed but the default in the flow on the square-wave tree.
* A gate-level run of a square-mode case or of a search.
* The glitch rule of the equivalence check on this tree. It was last tried on ``700693d``.
* The GDS merge and DRC of the layout outside the router. The flow stops at the final report.
* The joined timing with every input of a gate timed on its own, and the timing of the adder's arcs in ``tbx_synth`` alone. Both were last done by hand on ``a0be833``.

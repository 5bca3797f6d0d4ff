Ports and registers
===================

Everything you see at the pins of ``tbx_top`` is described here. The numbers that the datapath computes, and the timing of windows and changes, are in the datapath chapter.

Ports
-----

Every port is synchronous to ``clk``. Multi-lane words carry lane i in bits [32i + 31 : 32i], with the real part in the low 16 bits and the imaginary part in the high 16 bits.

.. list-table:: Ports of tbx_top
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 450 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released through a two-flop synchronizer
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, must be all ones on a write
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error
   * - ``dac_data``
     - out
     - 128
     - four complex 16-bit DAC samples
   * - ``adc_data``
     - in
     - 128
     - four complex 16-bit ADC samples
   * - ``adc_ovr``
     - in
     - 4
     - over-range bit of each ADC sample, bit i for lane i
   * - ``axis_tdata``
     - out
     - 128
     - AXI4-Stream data
   * - ``axis_tkeep``
     - out
     - 16
     - AXI4-Stream byte enables, always all ones
   * - ``axis_tlast``
     - out
     - 1
     - last beat of a frame
   * - ``axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``pps``
     - in
     - 1
     - pulse per second, synchronous to ``clk`` and sampled by one flop with no synchronizer; it must change between 50 ps and 600 ps after a rising edge of ``clk``, the input delays that every data input has, so that every chip fed the pulse sees it rise in the same cycle

Reset
-----

While ``rst_n`` is low, and for the two cycles of the synchronizer after it rises, the block is in reset. ``pready`` is then low, so an APB transfer waits and no port accepts a transfer while the logic behind it is in reset. ``axis_tvalid`` is low, ``dac_data`` is zero and ``adc_data`` is ignored. An APB transfer that has not completed when ``rst_n`` falls is lost, so repeat it after reset, and a frame in progress on AXI4-Stream is cut off. The block has one clock and one reset, so there is no partial reset.

Reset clears every register, counter, pointer and state machine. The datapath registers are not reset, and the first window after reset therefore starts no earlier than generator index 64, as the datapath chapter states. After reset a clear pass writes every entry of both tone-table banks to zero, which is a disabled tone. Register accesses complete from the first cycle after reset, and table accesses wait as described under Tone table.

APB behaviour
-------------

Registers answer in the first access cycle, with no wait state. Table accesses wait as described below. The register file decodes every access from copies of the bus signals taken in the cycle before. A transfer must therefore follow APB4, with ``psel``, ``paddr``, ``pwrite``, ``pwdata`` and ``pstrb`` held from the setup phase until ``pready`` and the access phase directly after the setup phase. ``pslverr`` is given with ``pready`` when a request is rejected. A rejected write changes nothing but its error bit. Reads of unmapped addresses return zero with ``pslverr``. Every register is 32 bits and must be accessed at a word address. Bits that a register does not define are ignored on a write and read as zero. The value checks below look at the whole written word.

When a request meets more than one rule, the first row of the table below that applies gives the error bit. A write of ``ERROR`` clears the bits written as one and sets none. ``CONTROL`` written with neither bit, and STOP while the engine is idle or stopping, are accepted and do nothing. The same holds for ``SWEEP_CONTROL`` written with neither bit, and for its STOP while no sweep runs.

.. list-table:: Rejected requests
   :header-rows: 1

   * - Request
     - Error bit
   * - unmapped address, address not a multiple of 4, write to a read-only register, or ``pstrb`` not all ones on a write
     - ``ADDRESS``
   * - ``CONTROL`` or ``SWEEP_CONTROL`` with both bits together, ``COMMIT`` with none of its three bits, or ``SWEEP_K`` or ``SWEEP_COUNT`` written with a value below 1 or above 65,535
     - ``VALUE_REJECTED``
   * - ``N_NEXT`` written with a value below 1,024, above 65,535, or odd
     - ``N_ILLEGAL``
   * - ``COMMIT`` while a sweep or a search runs, or ``SWEEP_CONTROL.GO`` while a sweep or a search runs, while a change is pending, or while the engine is not running
     - ``SWEEP_REJECTED``
   * - ``COMMIT`` while a change is pending
     - ``COMMIT_REJECTED``
   * - ``CONTROL.START`` while stopping, while the previous start's marker is in flight, or while a PPS start is armed
     - ``START_REJECTED``
   * - table write to the active bank, or to the shadow bank while a swap is pending
     - ``TABLE_REJECTED``
   * - ``DELAY`` written outside 28 to 255, or while the engine is not idle
     - ``DELAY_REJECTED``
   * - ``FE_CONTROL`` written with input select 3
     - ``VALUE_REJECTED``
   * - ``MON_SETTINGS`` written with k = 0 or W = 0
     - ``VALUE_REJECTED``
   * - ``PPS_CONTROL`` with ARM and DISARM together
     - ``VALUE_REJECTED``
   * - ``PPS_CONTROL.ARM`` while ``CONTROL.START`` would be rejected, or while a start is armed
     - ``START_REJECTED``
   * - ``PPS_LOAD_LO`` written with any of bits [3:0] set, ``PPS_LOAD_LO`` or ``PPS_LOAD_HI`` written while a start is armed, or ``PPS_WIDTH``, ``PPS_PERIOD`` or ``PPS_TOLERANCE`` written while PPS is enabled
     - ``VALUE_REJECTED``

Register map
------------

.. list-table:: Registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x54424D58
     - block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [15:0] tone count, [23:16] channels (16), [31:24] taps per branch (8)
   * - 0x008
     - ``CONTROL``
     - WO
     - 0
     - [0] START, [1] STOP; reads as zero
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x00000024
     - [1:0] state (0 idle, 1 running, 2 stopping), [2] start allowed, [3] change pending, [4] staging busy, [5] clear busy, [6] active bank, [7] pending swap, [8] pending new N, [9] settings pending, [10] sweep running
   * - 0x010
     - ``ERROR``
     - RW1C
     - 0
     - [0] ``N_ILLEGAL``, [1] ``COMMIT_REJECTED``, [2] ``START_REJECTED``, [3] ``TABLE_REJECTED``, [4] ``DELAY_REJECTED``, [5] ``VALUE_REJECTED``, [6] ``ADDRESS``, [7] ``SWEEP_REJECTED``
   * - 0x014
     - ``N_NEXT``
     - RW
     - 65,520
     - [15:0] window length for the next commit
   * - 0x018
     - ``N_ACTIVE``
     - RO
     - 65,520
     - [15:0] window length of windows now starting
   * - 0x01C
     - ``N_PENDING``
     - RO
     - 65,520
     - [15:0] window length of the pending change
   * - 0x020
     - ``COMMIT``
     - WO
     - 0
     - [0] SWAP, [1] NEW_N, [2] PLAN; reads as zero
   * - 0x024
     - ``EPOCH``
     - RO
     - 0
     - epoch of windows now starting
   * - 0x028
     - ``DELAY``
     - RW
     - 44
     - [7:0] total reference delay D in channel samples
   * - 0x02C
     - ``HEADROOM``
     - RW
     - 4
     - [2:0] channel-sum shift h
   * - 0x030
     - ``FE_CONTROL``
     - RW
     - 0
     - [1:0] input select (0 ADC, 1 loopback, 2 sum), [4] DC enable, [5] DC freeze, [11:8] DC shift k, [12] I/Q correction enable
   * - 0x034
     - ``IQ_GAIN``
     - RW
     - 16,384
     - [15:0] signed gain G
   * - 0x038
     - ``IQ_PHASE``
     - RW
     - 0
     - [15:0] signed phase term P
   * - 0x03C
     - ``DC_RE``
     - RO
     - 0
     - DC estimate e of the real part; a read that completes in channel sample m returns e(m - 3)
   * - 0x040
     - ``DC_IM``
     - RO
     - 0
     - DC estimate e of the imaginary part; a read that completes in channel sample m returns e(m - 3)
   * - 0x044
     - ``COUNT_LO``
     - RO
     - 0
     - sample counter C [31:0]; a read also captures C [63:32] for ``COUNT_HI``
   * - 0x048
     - ``COUNT_HI``
     - RO
     - 0
     - C [63:32] as captured by the last read of ``COUNT_LO``
   * - 0x080
     - ``CSUM_CLIPS``
     - RW
     - 0
     - csum clip events
   * - 0x084
     - ``SYNTH_CLIPS``
     - RW
     - 0
     - synth clip events
   * - 0x088
     - ``OVERRANGES``
     - RW
     - 0
     - cycles with an over-range sample
   * - 0x08C
     - ``DROPS``
     - RW
     - 0
     - frames dropped whole
   * - 0x090
     - ``ABORTS``
     - RW
     - 0
     - windows discarded by a restart or a counter load
   * - 0x094
     - ``FRAMES``
     - RW
     - 0
     - frames whose last beat was sent
   * - 0x098
     - ``SATURATIONS``
     - RW
     - 0
     - completed windows in which any tone's accumulator saturated
   * - 0x0C0
     - ``SWEEP_STEP``
     - RW
     - 0
     - [15:0] signed step Δ added to every frequency word per step
   * - 0x0C4
     - ``SWEEP_K``
     - RW
     - 1
     - [15:0] window starts per step K, 1 to 65,535
   * - 0x0C8
     - ``SWEEP_COUNT``
     - RW
     - 1
     - [15:0] number of steps J, 1 to 65,535
   * - 0x0CC
     - ``SWEEP_END``
     - RW
     - 0
     - [0] end action (0 hold, 1 return)
   * - 0x0D0
     - ``SWEEP_CONTROL``
     - WO
     - 0
     - [0] GO, [1] STOP; reads as zero
   * - 0x0D4
     - ``SWEEP_STATUS``
     - RO
     - 0
     - [15:0] sweep index of windows now starting, [16] sweep running, [17] late step since the last GO
   * - 0x4000
     - ``CAPTURE_TONE``
     - RW
     - 0
     - per-tone capture region, see Capture registers
   * - 0x8000
     - ``TABLE``
     - RW
     - 0
     - tone table, see below
   * - 0xC000
     - ``TRACK_TONE``
     - RW
     - 0
     - per-tone tracking region, see Tracking registers

Counters are 32 bits, saturate at 0xFFFFFFFF and are cleared by any write. An event in the cycle of the clearing write is counted, so the counter then reads 1.

Tone table
----------

Entry k of bank b sits at 0x8000 + 0x2000 b + 8k, for k below the tone count. Other table addresses are unmapped.

.. list-table:: Table entry
   :header-rows: 1

   * - Word
     - Fields
   * - 0
     - [15:0] frequency word w, [31:16] phase offset o
   * - 1
     - [2:0] amplitude shift a, [4] enable

The entry is one RAM word, so you write it as a pair. A write of word 0 is held in a register and completes at once. A write of word 1 writes the whole entry with the word 0 last written, and waits for the RAM. A read of either word reads the RAM and waits for it. A word 1 write completes in the first cycle in which its bank is free, and a read completes two cycles after it. Word 1 reads as zero outside its two fields. The rules for table writes below apply to both words, so a rejected word 0 write leaves the held word unchanged. A rejected table write completes at once.

You write the shadow bank, which is the bank that ``STATUS`` does not name as active, and you can read both. The staging pass has priority on the bank it reads. The pass holds that bank in the T cycles in which it reads it, from its read of tone 0 (cycle t_s for a commit), and a table access to that bank waits until they end (the datapath chapter defines t_s). The clear pass after reset holds every table access except a word 0 write for T cycles, so the first other table access can complete in cycle T. A table access never waits more than 2T - 1 cycles. That longest wait happens right after reset, when a commit during the clear pass starts its staging pass as soon as the clear pass ends.

Quality monitor registers
-------------------------

The quality monitor has its own page at 0x100 to 0x17F. Its settings are described in the datapath chapter under Quality monitor statistics. Other offsets of the page are unmapped.

.. list-table:: Quality monitor registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x100
     - ``MON_CONTROL``
     - RW
     - 0
     - [0] ENABLE, [1] SUBSTITUTE
   * - 0x104
     - ``MON_SETTINGS``
     - RW
     - 0x08400445
     - [3:0] k (1 to 15), [7:4] mean shift s_m, [11:8] variance shift s_v, [23:16] warm-up length W (1 to 255), [31:24] restart count R (0 never restarts)
   * - 0x108
     - ``GLITCHES``
     - RW
     - 0
     - glitch events of the monitor

``GLITCHES`` follows the same rules as the counters in the register map. A rejected ``MON_SETTINGS`` write leaves every field as it was.

PPS registers
-------------

The PPS qualifier and the armed start have their own page at 0x180 to 0x1FF. The datapath chapter gives their rules under PPS alignment. Other offsets of the page are unmapped.

.. list-table:: PPS registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x180
     - ``PPS_CONTROL``
     - WO
     - 0
     - [0] ARM, [1] DISARM; reads as zero
   * - 0x184
     - ``PPS_CONFIG``
     - RW
     - 0x00000300
     - [0] ENABLE, [15:8] miss limit L (0 never re-acquires)
   * - 0x188
     - ``PPS_WIDTH``
     - RW
     - 16
     - [15:0] minimum high width W in cycles (0 counts as 1)
   * - 0x18C
     - ``PPS_PERIOD``
     - RW
     - 1,800,000,000
     - [31:0] period Tp in counter units
   * - 0x190
     - ``PPS_TOLERANCE``
     - RW
     - 1,800
     - [15:0] tolerance Tt in counter units
   * - 0x194
     - ``PPS_LOAD_LO``
     - RW
     - 0
     - load time T0 [31:0]; bits [3:0] must be zero
   * - 0x198
     - ``PPS_LOAD_HI``
     - RW
     - 0
     - load time T0 [63:32]
   * - 0x19C
     - ``PPS_STATUS``
     - RO
     - 0
     - [0] locked, [1] armed (until the counter load of the start)
   * - 0x1A0
     - ``PPS_CAPTURE_LO``
     - RO
     - 0
     - time P [31:0] of the last qualified pulse; a read also captures P [63:32] for ``PPS_CAPTURE_HI``
   * - 0x1A4
     - ``PPS_CAPTURE_HI``
     - RO
     - 0
     - P [63:32] as captured by the last read of ``PPS_CAPTURE_LO``
   * - 0x1A8
     - ``PPS_PULSES``
     - RW
     - 0
     - qualified pulses
   * - 0x1AC
     - ``PPS_RUNTS``
     - RW
     - 0
     - runt pulses
   * - 0x1B0
     - ``PPS_OUTSIDE``
     - RW
     - 0
     - pulses of valid width outside the window while locked
   * - 0x1B4
     - ``PPS_MISSES``
     - RW
     - 0
     - missing pulses
   * - 0x1B8
     - ``PPS_REACQUIRES``
     - RW
     - 0
     - returns to acquiring after L consecutive misses

The five PPS counters follow the same rules as the counters in the register map. Windows discarded by a counter load are counted in ``ABORTS``. ``PPS_CONTROL`` written with neither bit, and DISARM while no start is armed, are accepted and do nothing. ``PPS_CONFIG`` can be written at any time. A miss limit written while PPS is enabled applies from the next miss, and ENABLE takes effect in the cycle after the write, so a pulse counts only if it begins after the cycle of the write. Write T before you arm, because the load uses the value held when the pulse qualifies.

For two chips to start together, give both the same PPS settings, window length, delay and T, enable PPS, wait until ``PPS_STATUS`` shows locked, and arm both within the same second.

Tracking registers
------------------

The tracking loop has its own page at 0x200 to 0x27F. Its rules are in the datapath chapter under Resonance tracking. Other offsets of the page are unmapped.

.. list-table:: Tracking registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x200
     - ``TRACK_MODE``
     - RW
     - 0
     - [1:0] mode (0 OFF, 1 RUN, 2 HOLD); reads the mode written last
   * - 0x204
     - ``TRACK_STATUS``
     - RO
     - 0
     - [0] loop on for windows now starting, [1] tracking change in flight, [2] return to OFF pending, [3] tracking pass running
   * - 0x208
     - ``TRACK_SCALE``
     - RW
     - 0
     - [4:0] scale shift S
   * - 0x20C
     - ``TRACK_GAIN``
     - RW
     - 2
     - [3:0] gain shift G
   * - 0x210
     - ``TRACK_BOUND``
     - RW
     - 8
     - [9:0] bound B in bins
   * - 0x214
     - ``TRACK_OUTLIER``
     - RW
     - 0x00080400
     - [15:0] outlier limit L in 1/256 bin, [23:16] run count R (0 never re-acquires)
   * - 0x218
     - ``TRACK_STEP``
     - RW
     - 0x00002001
     - [7:0] maximum step M in bins (1 to 255), [15:8] hysteresis H in 1/256 bin
   * - 0x220
     - ``TRACK_LANDINGS``
     - RW
     - 0
     - tracking landings
   * - 0x224
     - ``TRACK_OUTLIERS``
     - RW
     - 0
     - outlier records
   * - 0x228
     - ``TRACK_REACQUIRES``
     - RW
     - 0
     - records taken after a run of outliers
   * - 0x22C
     - ``TRACK_BOUND_HITS``
     - RW
     - 0
     - records whose estimate was limited by the bound

``TRACK_STATUS`` bit 0 takes its new value in the first cycle of the channel sample of the start at which the loop comes on or goes off, as ``EPOCH`` does, so it stays clear while the engine is idle after a write of RUN or HOLD. Bit 1 is set from the cycle after the loop asks for a tracking pass and clears in the cycle after the loop takes the window that lands it, or after a cancel. A cancel in the cycle of the request leaves it clear. For this rule the loop takes a drained window in cycle c_d, the first cycle of its drain, and a discarded window in the cycle in which it is handed over. Bit 3 is set while the staging pass of a tracking change runs.

The four counters follow the rules of the counters in the register map, except that the outlier, re-acquisition and bound-hit counters can count two records in one cycle, because the loop takes two tones a cycle. A clearing write in a cycle with two events reads 2. ``TRACK_LANDINGS`` counts in the first cycle of the channel sample of each tracking landing.

Per-tone region
~~~~~~~~~~~~~~~

The per-tone region holds four words for each tone t at 0xC000 + 16t, for t below the tone count. Other addresses from 0xC000 on are unmapped.

.. list-table:: Per-tone words
   :header-rows: 1

   * - Word
     - Access
     - Reset
     - Fields
   * - 0 (``TRACK_ETA``)
     - RW
     - 0
     - [15:0] real part of eta_t, [31:16] imaginary part
   * - 1 (``TRACK_ENABLE``)
     - RW
     - 0
     - [0] loop enable of tone t
   * - 2 (``TRACK_OFFSET``)
     - RO
     - 0
     - [15:0] p_t, [31:16] a_t, each sign-extended to 16 bits
   * - 3 (``TRACK_ESTIMATE``)
     - RO
     - 0
     - f_t sign-extended to 32 bits

Every access to the region waits as the datapath chapter states under Write rules, at most 3T/2 + 32 cycles. A write of word 2 or 3 is rejected with ``ADDRESS``. After a cancel, a_t reads as p_t. The values read change when the loop takes a window, as the datapath chapter describes.

Tracking requests that are rejected
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Request
     - Error bit
   * - ``TRACK_MODE`` written with mode 3, or ``TRACK_STEP`` written with a maximum step of 0
     - ``VALUE_REJECTED``
   * - ``TRACK_MODE`` written with RUN or HOLD while a sweep runs or while an excitation write is held, ``TRACK_MODE`` written with any mode while a search runs, or ``SWEEP_CONTROL.GO`` while ``TRACK_MODE`` is not OFF or the loop is on
     - ``SWEEP_REJECTED``
   * - ``TRACK_MODE`` written with OFF while the loop is on and a change is pending, or with RUN or HOLD while the return to OFF is pending
     - ``COMMIT_REJECTED``

These rows come after the ``SWEEP_REJECTED`` row of the table of rejected requests and before the ``COMMIT_REJECTED`` row, in the order given. A rejected write changes nothing but its error bit.

``STATUS`` shows the return to OFF as a change pending (bit 3) with neither pending swap nor pending new N, and shows staging busy (bit 4) during its pass and during a tracking pass. A tracking change is not a pending change in ``STATUS``, so a commit is accepted while one is in flight and cancels it.

Tracking requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - commit while a tracking pass runs or its landing is pending
     - the tracking change is cancelled; it lands at no start at or after the commit's decision index, and the commit's landing clears the loop
   * - commit while the loop is working on a drain
     - the window is not decided if the commit completes before its drain starts; otherwise no pass is asked for at t_r
   * - settings landing and a tracking landing at one start
     - both land; the epoch increments once and the window is flagged for the settings only
   * - tracking landing due at a stop boundary
     - it stays pending and lands at the next start from idle
   * - restart, PPS start or counter load while a tracking change is in flight
     - the change lands at the first presented start once its pass completes; discarded windows with the new count end the lockout
   * - ``TRACK_MODE`` RUN or HOLD written while idle, no settings pending
     - the loop is on from the next start
   * - loop settings or per-tone writes during a drain
     - they apply from the next drain
   * - return to OFF while a tracking change is in flight
     - the tracking change is cancelled as by a commit, and the return to OFF lands with a new epoch and clears the loop

Capture registers
-----------------

Photon-pulse capture has its own page at 0x280 to 0x2FF. Its rules are in the datapath chapter under Photon-pulse capture. Other offsets of the page are unmapped.

.. list-table:: Capture registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x280
     - ``CAPTURE_MODE``
     - RW
     - 0
     - [0] mode (0 OFF, 1 ON), [5:4] output select (0 WINDOWS, 1 BOTH, 2 EVENTS); reads the value written last
   * - 0x284
     - ``CAPTURE_STATUS``
     - RO
     - 0
     - [0] capture on for windows now starting, [5:4] output select of windows now starting
   * - 0x288
     - ``CAPTURE_CONTROL``
     - RW
     - 0x00001401
     - [0] negative polarity (s = -1 when set), [1] veto enable, [11:8] baseline gain shift G_b (0 to 12), [15:12] end shift R
   * - 0x28C
     - ``CAPTURE_TIMING``
     - RW
     - 0x00104004
     - [7:0] hold-off H, [15:8] maximum length L (2 to 255), [23:16] warm-up W (0 counts as 1)
   * - 0x290
     - ``CAPTURE_COINCIDENCE``
     - RW
     - 0x00000010
     - [11:0] coincidence limit C
   * - 0x2A0
     - ``CAPTURE_TRIGGERS``
     - RW
     - 0
     - pulses triggered
   * - 0x2A4
     - ``CAPTURE_EVENTS``
     - RW
     - 0
     - events sent in event frames
   * - 0x2A8
     - ``CAPTURE_LOST``
     - RW
     - 0
     - events lost beyond E_max
   * - 0x2AC
     - ``CAPTURE_VETOED``
     - RW
     - 0
     - events vetoed
   * - 0x2B0
     - ``CAPTURE_ABORTED``
     - RW
     - 0
     - pulses aborted by a clearing window
   * - 0x2B4
     - ``CAPTURE_TRUNCATED``
     - RW
     - 0
     - pulses ended at the maximum length
   * - 0x2B8
     - ``CAPTURE_COINCIDENT``
     - RW
     - 0
     - windows marked coincident
   * - 0x2BC
     - ``CAPTURE_DROPS``
     - RW
     - 0
     - event frames dropped whole

``FRAMES`` counts frames of both kinds. ``CAPTURE_STATUS`` takes its new value in the first cycle of the channel sample of the start at which the capture setting lands, as ``EPOCH`` does, so a write while the engine is idle shows there only from the next start. ``STATUS`` bit 9 (settings pending) shows a held capture setting like any other setting. ``CAPTURE_CONTROL``, ``CAPTURE_TIMING`` and ``CAPTURE_COINCIDENCE`` apply as the datapath chapter states under Settings, from the first drain that starts after the write.

The eight counters follow the rules of the counters in the register map, except that ``CAPTURE_TRIGGERS``, ``CAPTURE_TRUNCATED`` and ``CAPTURE_LOST`` can count two in one cycle, because capture takes two tones a cycle, and ``CAPTURE_ABORTED`` counts every aborted pulse of a clearing window in one cycle. A clearing write in a cycle with events reads the number of those events.

Per-tone capture region
~~~~~~~~~~~~~~~~~~~~~~~

The per-tone capture region holds four words for each tone t at 0x4000 + 16t, for t below the tone count. Other addresses from 0x4000 to 0x7FFF are unmapped.

.. list-table:: Per-tone capture words
   :header-rows: 1

   * - Word
     - Access
     - Reset
     - Fields
   * - 0 (``CAPTURE_THRESHOLD``)
     - RW
     - 0
     - [15:0] threshold T_t in 1/256 bin
   * - 1 (``CAPTURE_ENABLE``)
     - RW
     - 0
     - [0] capture enable of tone t
   * - 2 (``CAPTURE_BASELINE``)
     - RO
     - 0
     - baseline b_t, 32-bit signed, in 2^-20 bin
   * - 3 (``CAPTURE_STATE``)
     - RO
     - 0
     - [1:0] phase (0 WARMUP, 1 IDLE, 2 ACTIVE, 3 HOLDOFF), [15:8] count c_t

Every access to the region waits as the datapath chapter states under Capture timing, at most T/2 + 32 cycles. A write of word 2 or 3 is rejected with ``ADDRESS``. Word 2 and word 3 read as zero while the tone is in WARMUP with c_t = 0, and word 2 reads b_t otherwise.

Capture requests that are rejected
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Request
     - Error bit
   * - ``CAPTURE_MODE`` written with output select 3, or with mode OFF and an output select other than WINDOWS
     - ``VALUE_REJECTED``
   * - ``CAPTURE_CONTROL`` written with G_b above 12
     - ``VALUE_REJECTED``
   * - ``CAPTURE_TIMING`` written with a maximum length below 2
     - ``VALUE_REJECTED``

These rows come after the ``PPS`` rows of the table of rejected requests, in the order given. A rejected write changes nothing but its error bit. Capture and the sweep and tracking loop do not exclude each other.

Capture requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``CAPTURE_MODE`` written while idle, no settings pending
     - the setting is in force from the next start
   * - ``CAPTURE_MODE`` written while running, or while settings are pending
     - held, and it lands with the other settings at the first start at or after the write's decision index, with a new epoch
   * - capture settings or per-tone writes during a drain
     - they apply from the next drain
   * - tracking landing during a pulse
     - the pulse goes on; the moved tone's records around the landing carry bit 7, are unusable for capture and set the event's retuned bit
   * - window start that begins an epoch while pulses are active
     - the first drained window of the new epoch clears capture, and the active pulses are counted as aborted
   * - event frame waiting when a drain with capture on finds no free bank
     - the oldest event frame that has not started is dropped whole and counted in ``CAPTURE_DROPS``
   * - reset in mid-capture
     - every capture register, counter and tone state returns to its reset value, and no event frame is sent

Crest registers
---------------

The excitation mode, the phase plan, the crest meter and the search have their own page at 0x300 to 0x37F. Their rules are in the datapath chapter under Square-wave excitation and crest-factor control. Other offsets of the page are unmapped.

.. list-table:: Crest registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x300
     - ``EXCITATION``
     - RW
     - 0
     - [0] mode (0 SINE, 1 SQUARE); reads the mode written last
   * - 0x304
     - ``EXCITATION_STATUS``
     - RO
     - 0
     - [0] mode in force, [1] excitation write held
   * - 0x308
     - ``PLAN_NEXT``
     - RW
     - 0
     - [0] enable of the next plan
   * - 0x30C
     - ``PLAN_NEXT_SEED``
     - RW
     - 1
     - [31:0] seed of the next plan, not zero
   * - 0x310
     - ``PLAN_ACTIVE``
     - RO
     - 0
     - [0] enable of the plan in force
   * - 0x314
     - ``PLAN_ACTIVE_SEED``
     - RO
     - 1
     - [31:0] seed of the plan in force
   * - 0x320
     - ``CREST_TIME``
     - RO
     - 0
     - timestamp [31:0] of the last reported window
   * - 0x324
     - ``CREST_PEAK``
     - RO
     - 0
     - [19:0] peak P of the last reported window
   * - 0x328
     - ``CREST_POWER_LO``
     - RO
     - 0
     - power E [31:0] of the last reported window
   * - 0x32C
     - ``CREST_POWER_HI``
     - RO
     - 0
     - [17:0] power E [49:32] of the last reported window
   * - 0x330
     - ``CREST_DAC_SATS``
     - RO
     - 0
     - [19:0] saturated DAC samples D_s of the last reported window
   * - 0x334
     - ``CREST_CSUM_SATS``
     - RO
     - 0
     - [19:0] channel-sum saturations C_s of the last reported window
   * - 0x338
     - ``CREST_WINDOWS``
     - RW
     - 0
     - reported windows
   * - 0x33C
     - ``CREST_MAX_PEAK``
     - RW
     - 0
     - [19:0] sticky maximum peak; any write sets it to zero
   * - 0x340
     - ``CREST_LIMIT``
     - RW
     - 32,767
     - [19:0] peak limit
   * - 0x344
     - ``CREST_OVERS``
     - RW
     - 0
     - reported windows whose peak exceeds the limit
   * - 0x348
     - ``CREST_STATUS``
     - RW1C
     - 0
     - [0] OVER, set by a report whose peak exceeds the limit
   * - 0x360
     - ``SEARCH_COUNT``
     - RW
     - 1
     - [4:0] candidate count M (1 to 16)
   * - 0x364
     - ``SEARCH_BASE``
     - RW
     - 1
     - [31:0] base seed b
   * - 0x368
     - ``SEARCH_CONTROL``
     - WO
     - 0
     - [0] GO, [1] STOP; reads as zero
   * - 0x36C
     - ``SEARCH_STATUS``
     - RO
     - 0
     - [0] running, [1] done, [2] ended early, [12:8] candidates measured, [19:16] best candidate c
   * - 0x370
     - ``SEARCH_BEST_SEED``
     - RO
     - 0
     - [31:0] seed of the best candidate so far
   * - 0x374
     - ``SEARCH_BEST_PEAK``
     - RO
     - 0
     - [19:0] peak P of the best candidate so far
   * - 0x378
     - ``SEARCH_BEST_SATS``
     - RO
     - 0
     - [20:0] saturations D_s + C_s of the best candidate so far

``EXCITATION_STATUS`` bit 0 takes its new value in the first cycle of the channel sample of the start at which the mode lands, as ``EPOCH`` does, or in the cycle after a write that applies at once. Bit 1 is set from the cycle after a held write of ``EXCITATION`` until the same cycle of the landing. ``PLAN_ACTIVE`` and ``PLAN_ACTIVE_SEED`` change at a landing in that same cycle. ``STATUS`` bit 9 (settings pending) shows a held excitation write like any other setting.

The meter's result registers all change together, at the end of the report cycle (the second cycle of channel sample s + N + 23 of the reported window). To read one window's results as a set, read ``CREST_WINDOWS`` before and after them and repeat when it has changed. ``CREST_WINDOWS`` and ``CREST_OVERS`` follow the rules of the counters in the register map. A write of ``CREST_STATUS`` clears the bits written as one, and a report in the cycle of the write sets OVER again. The sticky peak and the two counters show a report from the same cycle as the result registers, and a write of any of them in the report cycle takes effect together with the report, so a clearing write of a counter then reads 1.

``SEARCH_STATUS`` bit 0 is set from the cycle after an accepted GO and clears as the datapath chapter states under Search, in the same cycle as bit 1 or bit 2 sets. GO clears bits 1 and 2, the count of measured candidates, the best candidate field and the three best registers. The count of measured candidates and the best registers take each ranked report from the cycle after the report.

Crest requests that are rejected
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Request
     - Error bit
   * - ``PLAN_NEXT_SEED`` written with zero, ``SEARCH_COUNT`` written with a value below 1 or above 16, ``SEARCH_CONTROL`` with both bits together, or ``SEARCH_CONTROL.GO`` with a base seed b of zero or above 2^32 - M
     - ``VALUE_REJECTED``
   * - ``SEARCH_CONTROL.GO`` while a search runs, while a change is pending, while a sweep runs, while ``TRACK_MODE`` is not OFF or the loop is on, or while the engine is not running
     - ``SWEEP_REJECTED``
   * - ``EXCITATION`` written while ``TRACK_MODE`` is not OFF or the loop is on, or while a search runs
     - ``SWEEP_REJECTED``

These rows come after the capture rows of the table of rejected requests, in the order given. A rejected write changes nothing but its error bit. ``SEARCH_CONTROL`` written with neither bit, and STOP while no search runs, are accepted and do nothing.

Crest requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``EXCITATION`` written while idle, no settings pending
     - the mode applies from the next generator index, so the next start has it
   * - ``EXCITATION`` written while running, or while settings are pending
     - held, and it lands with the other settings at the first start at or after the write's decision index, with a new epoch
   * - ``TRACK_MODE`` RUN or HOLD written while an excitation write is held
     - rejected with ``SWEEP_REJECTED``; write it again after the landing
   * - commit with PLAN while a tracking change is in flight
     - the tracking change is cancelled as by any commit, and the plan's landing clears the loop
   * - ``PLAN_NEXT`` or ``PLAN_NEXT_SEED`` written while a change is pending
     - accepted, and used by the next commit with PLAN
   * - sweep step or tracking pass while a plan is in force
     - the pass stages every tone with its dither, so a tone keeps its dither through the sweep and the loop's moves
   * - GO while a search runs, including between the last candidate's landing and the best's landing
     - rejected with ``SWEEP_REJECTED``; the running search goes on
   * - STOP, engine stop, restart or counter load before a candidate's pass starts
     - the search ends; nothing more is staged
   * - STOP, engine stop, restart or counter load while a candidate's or the best's pass runs or its change is pending
     - the change lands as a committed change, and the search ends at that landing; reports after the stop are not ranked
   * - write of ``CREST_MAX_PEAK`` in a report cycle
     - the sticky peak takes the report's peak
   * - read of a result register in a report cycle
     - the read returns the previous window's value, and a read in the next cycle the reported window's
   * - reset in mid-search
     - the search, the plan, the mode and every crest register return to their reset values

Changes
-------

``N_NEXT`` is checked when written. A legal value is from 1,024 to 65,535 and a multiple of the joint period, which is 2. A write of ``COMMIT`` selects what lands: SWAP makes the shadow bank active, and NEW_N copies ``N_NEXT`` into ``N_PENDING``. The commit starts the staging pass at once. It reads every entry of the bank that will be active, reduces each word modulo the pending N and loads the lanes. A commit with SWAP alone sets ``N_PENDING`` to ``N_ACTIVE``. A change is pending from the commit until it lands, and ``STATUS`` shows it. ``STATUS`` shows staging busy from the commit until the staging pass completes. A later write of ``N_NEXT`` does not affect a pending change. The datapath chapter gives the cycle at which staging completes and the window start at which the change lands. ``EPOCH``, ``N_ACTIVE``, the active bank and the pending bits of ``STATUS`` all take their new values in the first cycle of the channel sample of the landing start. ``EPOCH`` and ``N_ACTIVE`` change the same way at a start from idle or a restart.

A sweep step is a change with its own staging pass, as the datapath chapter describes under Sweep. From the cycle after GO to the landing that ends the sweep, ``STATUS`` shows the next step as a pending change, with neither pending swap nor pending new N, and shows staging busy during each pass. ``N_PENDING`` equals ``N_ACTIVE`` during a sweep. The sweep running bits of both status registers are set in the cycle after GO. They clear in the cycle after a stop, or in the first cycle of the channel sample of the landing that ends the sweep. The sweep index field of ``SWEEP_STATUS`` and the late flag take their new values at a landing in that same cycle, like ``EPOCH``. GO clears the late flag.

``HEADROOM``, ``FE_CONTROL``, ``IQ_GAIN`` and ``IQ_PHASE`` return the value last written. ``STATUS`` shows settings pending from a write that is held, as the datapath chapter describes under Settings changes, until the first cycle of the channel sample of the start at which the settings land.

A read of ``COUNT_LO`` returns C of the cycle in which it completes. ``STATUS`` shows a start as allowed exactly when ``CONTROL.START`` would be accepted in that cycle.

Requests that meet
------------------

.. list-table:: Outcome of requests on one resource
   :header-rows: 1

   * - Requests
     - Outcome
   * - commit in the same cycle as a window start
     - the change is pending; it lands at a later start once its staging completes
   * - commit during the clear pass
     - accepted; staging starts when the clear pass ends
   * - table access to the bank that staging reads
     - waits while the pass reads it
   * - table write to the bank of a pending swap
     - rejected
   * - start while stopping
     - rejected
   * - start and a landing due at the same index
     - the change lands at that start and the epoch increments once
   * - restart at the running window's boundary
     - the running window completes and the new window starts there
   * - stop and a landing due at the same boundary
     - the window ends there and the change stays pending until the next start
   * - delay write while running or stopping
     - rejected
   * - counter clear and event in one cycle
     - the counter reads 1
   * - monitor settings written while frames flow
     - the frame in progress keeps its settings, and the write applies from the first frame whose first record enters the monitor after the write completes
   * - first frame of an epoch dropped
     - the monitor restarts every tone at the next frame it sees, since its epoch differs
   * - start and stop decided at the same index, the start first
     - the new window runs and ends at its first boundary
   * - stop before the first start after reset has reached index 64
     - the first window runs and ends at its first boundary
   * - pulse decided in the cycle of a DISARM or a STOP
     - the armed start is cancelled and the counter is not loaded; the pulse qualifies as usual
   * - ARM in the cycle in which a pulse is decided
     - that pulse does not take the start; the next qualified pulse does
   * - ``CONTROL.START`` while a PPS start is armed
     - rejected with ``START_REJECTED``
   * - STOP while a PPS start is armed
     - the armed start is cancelled; a running engine stops as usual
   * - commit, or settings write, while a PPS start is armed
     - accepted; the change, and a settings write while the engine runs, lands at the first presented start at or after its decision index, which is the PPS start at the latest once staging completes by channel sample s0 - 4. A settings write while the engine is idle applies at once, as it does without an armed start.
   * - counter load during a staging pass
     - the pass goes on; the change lands at the PPS start if the pass completes by channel sample s0 - 4, and at the first boundary after it otherwise
   * - landing due at a start that the load keeps from being presented
     - the change stays pending and lands at the PPS start
   * - STOP between the pulse that takes the start and the PPS start
     - the PPS start still happens and its window ends at its first boundary
   * - counter load while windows run, or while completed frames wait or drain
     - windows not yet finished at the demodulators are discarded and counted in ``ABORTS``; completed windows leave as usual
   * - pulse between the load and the PPS start
     - qualified by the usual rules against E = P0 + Tp (see Armed start in the datapath chapter); the start is not affected
   * - ENABLE cleared while a start is armed
     - the start stays armed and is taken by the first pulse that qualifies after PPS is enabled again
   * - ``DELAY`` written while a PPS start is armed and the engine is idle
     - accepted; the PPS start uses the new delay
   * - reset while a start is armed
     - the arm, the qualifier and every PPS register return to their reset values
   * - commit during a sweep
     - rejected with ``SWEEP_REJECTED``, and the sweep goes on
   * - GO while a commit's change is pending
     - rejected with ``SWEEP_REJECTED``
   * - sweep STOP or engine stop while a step's staging pass runs, or before the step is armed
     - the pass is abandoned, the step never lands, the change is no longer pending and the sweep ends, with tones and sweep index left at the last landed step
   * - sweep STOP or engine stop once the step is armed, or in the cycle that arms it
     - the sweep ends, and the step stays pending and lands at the first start at or after its decision index (after an engine stop, the next start from idle)
   * - restart or PPS start during a sweep
     - accepted as usual, its window start counts toward K, and an armed step lands at it
   * - shadow-bank table write during a sweep
     - accepted without waiting, because a sweep never reads the shadow bank
   * - table read of the active bank during a sweep
     - waits while a step's staging pass reads that bank
   * - ``N_NEXT`` write during a sweep
     - accepted, and used by the next commit
   * - sweep register write during a sweep
     - accepted, and used by the next GO
   * - step not armed by its decision at the K-th start
     - the step lands at the first later start at or after its decision index and the late flag is set
   * - settings write while a change or a sweep step is pending
     - the settings land at the first start at or after the write's decision index, independent of the change, and at a start where both land the epoch increments once
   * - settings write while settings are pending
     - the write joins them if it completes before the channel sample of their landing start, and is held for a later start otherwise
   * - settings write in the channel sample of a window start s (either cycle)
     - held for a later start, so settings that land at s do not include it
   * - settings write while stopping, or while idle with settings pending
     - held, and the settings land at the next start from idle

AXI4-Stream output
------------------

``axis_tvalid`` never waits for ``axis_tready``, and while ``axis_tvalid`` is high without ``axis_tready`` the beat holds still. Frames follow each other whole, in sequence-number order. While capture is on, the event frame of a window follows its window frame, as the datapath chapter states under Output order.

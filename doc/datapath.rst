Datapath and timing
===================

This chapter defines every number that the block computes, exactly enough that you can reproduce each frame bit for bit. Ports and registers are in the interface chapter. Arithmetic is two's complement. ``a >>> k`` is an arithmetic shift right, which rounds toward minus infinity. ``rnd(a, k)`` is ``(a + 2^(k-1)) >>> k`` for k > 0 and ``a`` for k = 0. ``satB(a)`` clamps ``a`` to the B-bit signed range [-2^(B-1), 2^(B-1) - 1].

Time base
---------

One clock, ``clk``, runs at 450 MHz. The converters run at 1.8 GS/s, so four complex samples pass each port every cycle. The 64-bit sample counter C is zero in the first cycle after reset is released inside the block and advances by 4 every cycle. Lane i (0 to 3) of a converter word in a cycle with counter C carries converter sample C + i.

A channel sample lasts 2 cycles (8 converter samples, 225 MS/s). The cycle with C mod 8 = 0 is the first cycle of channel sample m = C / 8, and the other cycle is its second. The parity of a channel sample is m mod 2. Every index below (generator index, demodulator index) is a channel-sample index on this one scale.

The internal reset is released by a two-flop synchronizer. When ``rst_n`` is sampled high at two consecutive rising edges of ``clk``, the internal reset is released after the second of them, and the cycle that follows has C = 0.

Tones, lanes and channels
-------------------------

The block has T tones (T = 1,024 in the product, 64 in the reduced build) and 16 channels. Each channel has T / 16 tone slots. Tone t sits in channel c = t div (T / 16). Lane l (0 to T/2 - 1) serves tones 2l and 2l + 1, which are always in the same channel. Channel c is centred at c x 112.5 MHz. Channels 8 to 15 are the negative half, so channel 15 is centred at -112.5 MHz.

Each tone has a frequency word w, a phase offset o (16 bits), an amplitude shift a (0 to 7) and an enable bit, taken from the active bank of the tone table when a change lands. Until the first landing after reset every tone has all fields zero. The word is used modulo the window length N, so its offset from the channel centre is (w mod N) / N x 225 MHz, taken modulo 225 MHz.

Phase accumulator
-----------------

The staging pass reduces the table word to w' = w mod N and splits it into

* wq = floor(w' x 2^16 / N), 16 bits
* wr = (w' x 2^16) mod N, 16 bits.

In channel sample k of a window (k = 0 at the window start) the tone's accumulator holds (q_k, r_k), with q_0 = r_0 = 0 and

* s = r_k + wr; carry = (s >= N); r_(k+1) = s - N if carry, else s
* q_(k+1) = (q_k + wq + carry) mod 2^16.

This keeps q_k = floor(2^16 x ((k x w') mod N) / N) exactly. The angle given to the CORDIC is theta = (q_k + o) mod 2^16 in units of 2^-16 turn.

CORDIC
------

The CORDIC rotates a fixed vector in three iterations and rounds the result to 6 bits.

1. u = (theta + 8192) mod 2^16. The quadrant is d = u div 16384 and the residual angle is z_0 = (u mod 16384) - 8192.
2. x_0 = 76, y_0 = 0. Registers x and y are 9 bits signed, z is 15 bits signed.
3. For i = 0, 1, 2 with angles A = (8192, 4836, 2555): if z_i >= 0 then x_(i+1) = x_i - (y_i >>> i), y_(i+1) = y_i + (x_i >>> i), z_(i+1) = z_i - A_i; otherwise x_(i+1) = x_i + (y_i >>> i), y_(i+1) = y_i - (x_i >>> i), z_(i+1) = z_i + A_i.
4. x' = rnd(x_3, 2), y' = rnd(y_3, 2).
5. By quadrant: d = 0 gives (I, Q) = (x', y'), d = 1 gives (-y', x'), d = 2 gives (-x', -y'), d = 3 gives (y', -x').

I and Q lie in [-31, 31] for every angle, so they fit 6 bits. The reference signs of the tone are sc = 1 when I < 0 and ss = 1 when Q < 0, taken before the amplitude shift and the enable.

The lane value of the tone is (I x 2^(7-a), Q x 2^(7-a)), a 13-bit complex number, when the tone is enabled and the generator runs, and zero otherwise.

Channel sum
-----------

For each channel c and generator index g, the sum S_c[g] adds the lane values of the T / 16 tones of channel c (20-bit result, no bit is lost). With headroom shift h (0 to 7), the channel sample is

* X_c[g] = sat16(S_c[g] >>> h), separately for the real and imaginary part.

X_c[g] is clipped when either part saturates. One csum clip event is counted for every generator index at which any channel is clipped. The event of index g is decided in the second cycle of channel sample g + 9 and counted in the cycle after it. An event whose decision cycle lies in channel samples 0 to 63 after reset, or from cycle t_L of a counter load until the first cycle of channel sample m0 + 64 (see Counter load), is not counted. When a load shortens channel sample g + 9 to one cycle, index g has no decision cycle and its event is not counted.

The shift h in force for each generator index follows the rules in Settings changes below.

Synthesis bank
--------------

The prototype g[0..127] is a table of 16-bit signed coefficients in the generated coefficient package. Its sum is close to 2^17. The same table serves both banks. The table below gives g[0] to g[63], and g[127 - i] = g[i].

.. list-table:: Prototype coefficients g[i], i = 0 to 63
   :header-rows: 1

   * - i
     - i + 0
     - i + 1
     - i + 2
     - i + 3
     - i + 4
     - i + 5
     - i + 6
     - i + 7
   * - 0
     - -1
     - 4
     - 8
     - 15
     - 25
     - 37
     - 49
     - 59
   * - 8
     - 66
     - 67
     - 59
     - 40
     - 11
     - -27
     - -70
     - -114
   * - 16
     - -150
     - -172
     - -173
     - -147
     - -93
     - -13
     - 86
     - 192
   * - 24
     - 290
     - 362
     - 393
     - 369
     - 285
     - 141
     - -51
     - -268
   * - 32
     - -482
     - -659
     - -766
     - -773
     - -662
     - -432
     - -98
     - 307
   * - 40
     - 731
     - 1,112
     - 1,387
     - 1,494
     - 1,389
     - 1,052
     - 495
     - -238
   * - 48
     - -1,067
     - -1,886
     - -2,571
     - -2,994
     - -3,035
     - -2,606
     - -1,655
     - -183
   * - 56
     - 1,756
     - 4,051
     - 6,550
     - 9,065
     - 11,395
     - 13,346
     - 14,751
     - 15,486

For each generator index M the bank first rotates the channels: X'_c = X_c[M] when c x M is even and -X_c[M] when it is odd. It then takes the 16-point transform F below of X', and

* v_M[p] = sat16(rnd(F[p], 2)) for p = 0 to 15.

The output sample n = 8M + r (r = 0 to 7) is

* y[n] = sat16(rnd(sum over i = 0..15 of g[r + 8i] x v_(M-i)[(r + 8i) mod 16], 14)).

v of an index before the first running channel sample is zero, because idle lanes give zero. A synth clip event belongs to generator index M when any part of any v_M[p] saturates or any part of y[8M] to y[8M+7] saturates. One synth clip event is counted for every index with such an event. The event of index M is decided in the second cycle of channel sample M + 17 and counted in the cycle after it, under the same rules as a csum clip event.

Transform
---------

Both banks use the same 16-point transform with the positive kernel, F[p] = sum over c of Z[c] x e^(+j 2 pi c p / 16), computed in two radix-4 stages with one rounded twiddle. Write c = 4a + b and p = s + 4t with a, b, s, t in 0 to 3.

1. A[b][s] = sum over a of j^(a s) x Z[4a + b], exact.
2. B[b][s] = A[b][s] x T[b s], rounded: the real part is rnd(Ar Tr - Ai Ti, 14) and the imaginary part rnd(Ar Ti + Ai Tr, 14).
3. F[s + 4t] = sum over b of j^(b t) x B[b][s], exact.

T[k] = (round(16384 cos(2 pi k / 16)), round(16384 sin(2 pi k / 16))) for k = 0 to 9, which gives (16384, 0), (15137, 6270), (11585, 11585), (6270, 15137), (0, 16384), (-6270, 15137), (-11585, 11585), (-15137, 6270), (-16384, 0) and (-15137, -6270).

Converter ports and loopback
----------------------------

The DAC word in the cycle with counter C carries y[C + i - 8 x 17] in lane i, which is 17 channel samples after the generator index of its first sample. Before the first running channel sample, and while the internal reset is asserted, the DAC port drives zero.

The loopback tap presents the DAC word one channel sample (2 cycles) later to the front end. The front end's input sample with counter C + i is therefore

* from the loopback: y[C + i - 8 x 18], except in cycles t_L and t_L + 1 of a counter load, which carry the DAC words of cycles t_L - 2 and t_L - 1
* from the ADC port: the ADC word of the cycle with counter C, lane i.

Front end
---------

The front end works on each converter sample n in order: input select, DC-offset removal, I/Q correction, over-range capture.

Input select: ``ADC`` takes the ADC sample, ``LOOPBACK`` the loopback sample, and ``SUM`` takes sat16 of their sum, part by part. The sample is over range when its ADC over-range bit is set (in ``ADC`` and ``SUM``), or when the sum saturates in ``SUM``.

DC offset: for each part (real and imaginary) the estimate e is a 32-bit signed number with 16 fraction bits. It changes once per channel sample m:

* e(m+1) = e(m) + ((sum8(m) x 2^13 - e(m)) >>> k)

where sum8(m) is the sum of the 8 selected samples of channel sample m and k is the DC shift (0 to 15). The 8 samples of channel sample m are corrected with e(m): x1 = sat16(x - rnd(e(m), 16)). When DC removal is disabled, e is held at zero and x1 = x. When it is frozen, e keeps its value and is still applied. e is zero after reset.

I/Q correction: when enabled, x2 = (re(x1), sat16(rnd(im(x1) x G + re(x1) x P, 14))) with gain G and phase P (16-bit signed, G = 16384 is unity). When disabled, x2 = x1.

Over-range count: one event is counted for each cycle in which any of the four samples is over range.

Front-end channel sample m is the group of input samples n = 8m to 8m + 7. Its select, DC and I/Q settings (including the DC shift k used for e(m + 1)) are the ones in force for m by the rules in Settings changes below.

Analysis bank
-------------

The analysis output for index M is computed from the corrected samples x2[8M - 127] to x2[8M]:

* u_M[p] = rnd(sum over i = 0..7 of x2[8M - p - 16i] x g[p + 16i], 15), for p = 0 to 15, kept in 18 bits
* F = the transform above applied to u_M
* Y_c[M] = sat16(rnd(F[c], 2)) if c x M is even, and sat16(-rnd(F[c], 2)) if it is odd.

The output M carries the over-range flag when any of x2[8M - 127] to x2[8M] is over range.

The output for index M, with its flag, reaches the demodulators as demodulator index j = M + 10.

Reference delay
---------------

The reference signs of generator index g, and the sideband recorded with them, reach the demodulators at demodulator index j = g + D. D is the delay register, 28 to 255. 28 is the fixed pipeline latency of the loop (6 in the generator, 3 in the channel sum, 8 in the synthesis bank, 1 in the loopback tap and 10 in the front end and analysis bank). In digital loopback the two banks add a group delay of 16 channel samples, so D = 44 aligns the reference with the signal, and 44 is the reset value. Through the ADC port the loopback tap's channel sample is not in the loop, so D = 43 plus the converters' delay in channel samples aligns it.

The sideband recorded with generator index g holds four bits:

* finish: a window ends just before index g,
* start: a window starts at index g,
* abort: the window in progress is discarded before index g,
* clip: a csum clip event of generator index g - 4, or a synth clip event of generator index g - 12.

Demodulation
------------

For demodulator index j, tone t in channel c uses Y = Y_c[j - 10] and its reference signs at generator index j - D, written as factors sC = -1 if sc else +1 and sS = -1 if ss else +1. While a window is open the tone's accumulators do

* I = sat32(I + sC x re(Y) + sS x im(Y))
* Q = sat32(Q + sC x im(Y) - sS x re(Y)).

The sum of the three terms is formed exactly and saturated once. A tone's saturation flag is set for the window when either sum saturates at any index of the window.

A window is opened at the index that carries start, with the accumulators starting from zero at that index, and closed at the next index that carries finish or abort. An index that carries finish or abort contributes to the new window only, if it also carries start. Indices outside open windows are not accumulated. At finish the window is dumped, and at abort it is discarded and counted.

Window sequencing
-----------------

Windows are sequenced on the generator index. The sequencer is idle after reset, and the lanes give zero while it is idle. A window that starts at generator index s covers s to s + N - 1, where N is the window length active at s, and the next window starts at s + N while the engine runs. The window's demodulator indices are s + D to s + N - 1 + D.

Commands and changes are decided COMMAND_LEAD = 4 channel samples ahead. For an APB access that completes in a cycle of channel sample m, its decision index is m + 4.

* Start while idle: the first window starts at the decision index, with start alone in the sideband. The engine is running from the cycle after an accepted START. The datapath is not reset, so the first start after reset is deferred to generator index 64 if its decision index is lower. By then every pipeline between the lanes and the demodulators holds the zeros of the idle lanes.
* Start while running (restart): a new window starts at the decision index. If that index is the boundary of the running window, the sideband carries finish and start and the running window completes. Otherwise it carries abort and start and the running window is discarded.
* Stop while running: the running window ends at its next boundary at or after the decision index, which carries finish alone. The engine is stopping until the demodulators have seen that finish, and is idle from demodulator index b + D + 3 on, where b is the boundary.
* Stop while idle or stopping: ignored.
* Start while stopping, or while the previous start's marker is in flight, is rejected. The marker is in flight while m <= s + D + 2, where s is the index of the last start from idle, restart or PPS start (a boundary does not count).

A change (bank swap, new N, or both, or a sweep step) lands at the first window start at or after the decision index of the cycle in which its staging pass completes. At that start the lanes switch to the staged parameters, the new N applies to the window that begins there, the active bank flips for a swap, and the epoch increments. Cycles are counted from the first cycle after reset, which is cycle 0. The clear pass writes entry k of both banks in cycle k. The staging pass of a commit completed in cycle t0 reads tone k in cycle t_s + k, where t_s = max(t0 + 1, T), and completes in cycle t_s + T + 40, the cycle whose decision index decides the landing.

The epoch is zero after reset and increments at every start from idle, every restart, every landing of a change and every landing of settings, once for each start that has any of these.

Sweep
-----

A sweep moves every tone by the same signed step Δ every K windows, for J steps. You program Δ (``SWEEP_STEP``), K (``SWEEP_K``, 1 to 65,535), J (``SWEEP_COUNT``, 1 to 65,535) and the end action (``SWEEP_END``, hold or return), and write GO. GO copies these four settings, so later writes of them apply to the next sweep only. GO is accepted only while the engine is running, no change is pending and no sweep runs. An engine stop ends a sweep, so no sweep runs while the engine is stopping or idle.

Step j (j = 1 to J) is a change whose staging pass reads the active bank, with N = ``N_ACTIVE``, and stages each tone with the word

* w' = (w + j x Δ) mod N

in place of w mod N, before the split into wq and wr. The table itself is not changed. Offset, amplitude and enable are staged as they are. With the return action, a last step stages w' = w mod N and carries sweep index 0. A step changes neither N nor the active bank. Its landing increments the epoch like any change, and the windows starting there and later carry its sweep index (j, or 0 for the return step) until the next landing. The sweep index is zero after reset and after the landing of a commit or of the return to OFF (Resonance tracking below).

The staging pass of step 1 starts at GO and follows the commit rule above (t0 is the cycle in which GO completes). The pass of each later step, and of the return step, starts when the previous step lands. For a landing at index s_L the pass reads tone k in cycle 2 s_L + k and completes in cycle 2 s_L + T + 40, because it starts in the last cycle of channel sample s_L - 1.

Window starts are counted from each landing of the sweep. Every start at an index above s_L counts (boundaries, restarts and PPS starts alike). A step other than step 1 is armed in the first cycle in which its staging pass has completed and K - 1 starts have been counted. The count reaches K - 1 in the first cycle of channel sample s', where s' is the index of the (K - 1)-th start, or s_L itself for K = 1. Step 1 is armed when its staging pass completes. A step that is armed in channel sample m lands at the first window start at or after m + 4, with the rules for a change above (it does not land at a stop boundary). A step whose pass has completed by then therefore lands exactly at the K-th start after the previous landing.

When a step lands at a start later than the K-th after the previous landing, the late flag in ``SWEEP_STATUS`` is set and stays set until the next GO. The count for the following step starts from the actual landing, so a late step delays the rest of the sweep. With 1,024 tones a pass completes 532 channel samples after the landing, well inside the shortest window, so a step with K = 1 lands at the next boundary unless a restart places an earlier start in between.

The sweep ends at the landing of step J with the hold action, or at the landing of the return step. It also ends at once when you write STOP to ``SWEEP_CONTROL`` or when an engine stop is accepted. Such a stop cancels a step that is not yet armed. Its staging pass, if still running, is abandoned, the change is no longer pending, and the tones and the sweep index stay at the last landed step. A step that is already armed, including one that is armed in the cycle of the stop, stays pending as an ordinary change and lands at the first start at or after m + 4 (after an engine stop, the next start from idle). To return the tones to the table words after a stop, commit NEW_N with ``N_NEXT`` equal to ``N_ACTIVE``.

Settings changes
----------------

The settings are the headroom shift h, and the front end's input select, DC enable, DC freeze, DC shift k, I/Q enable, gain G and phase P. A write of ``HEADROOM``, ``FE_CONTROL``, ``IQ_GAIN`` or ``IQ_PHASE`` takes effect in one of two ways.

While the engine is idle and no settings are pending, a write that completes in channel sample m applies from generator index m + 1 in the channel sum and from front-end channel sample m + 1.

While the engine is running or stopping, or while settings are pending, the write is held as pending settings and a read returns the written value. Pending settings land at the first window start s at or after the decision index of the write that made them pending. Like a change, they do not land at a stop boundary, so settings pending at a stop land at the next start from idle. Every settings write that completes before channel sample s (in a cycle with C < 8s) joins them and lands at s too. A write that completes in channel sample s or later makes settings pending again for a later start. At the landing start the epoch increments, once together with any change that lands there, so the last window of the old epoch and the first window of the new one both carry the reconfiguration flag.

Landed settings apply from generator index s in the channel sum and from front-end channel sample s + D - 10 (input samples 8(s + D - 10) on). The last window of the old epoch ends at demodulator index s + D - 1, whose analysis output uses input samples up to 8(s + D - 11), so no earlier window sees the new settings. The DC estimate keeps its value across a landing, and its update for channel sample m uses the settings in force for m.

Window descriptors
------------------

Each window start records a descriptor: the epoch and N of the window, its timestamp (the counter C in the first cycle of channel sample s), the sweep index (see Sweep above), first-of-epoch (set when the epoch incremented at this start), and the tracking tags of Resonance tracking below. The descriptor travels to the demodulators and is matched with the window's finish or abort. A completed window receives the next sequence number, which starts at zero after reset. Aborted windows receive none.

Window flags
------------

Each completed window with demodulator indices a to e - 1 (e is the index of its finish) carries three flags.

* Over-range: any analysis output with demodulator index a to e - 1 carries the over-range flag.
* Clip: any sideband clip bit at demodulator index a - 40 to e - 1 + 36.
* Reconfiguration: the window is first-of-epoch, or it is the last of its epoch. It is the last when its finish carries no start (a stop), when the start at its finish is first-of-epoch (a landing or a restart on the boundary), or when an abort reaches the demodulators at an index from e + 1 to e + 36.

The flags are final at demodulator index e + 36. The window's drain starts then, as Resonance tracking below describes, so its frame is released only after that.

These reaches cover every sample that a clip or a change can touch through both banks when D is within 8 channel samples of the loop's actual delay, which is 44 in digital loopback. A saturated synthesis sample of index M reaches demodulator indices M + 28 to M + 59 in loopback and is recorded at M + 12 + D, which is why the reach after the window is 36.

Frames
------

Every completed window yields one frame on AXI4-Stream, unless it is dropped. Each beat carries 16 bytes, byte 0 in ``tdata[7:0]``, every beat is full and ``tlast`` marks the final beat. Fields are little-endian.

.. list-table:: Frame layout
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 3
     - sequence number
   * - 4 to 7
     - epoch
   * - 8 to 15
     - timestamp
   * - 16 to 17
     - N
   * - 18 to 19
     - tone count T
   * - 20
     - window flags (bits 0 to 2 of the flag byte)
   * - 21
     - record format (0, or 1 while the tracking loop is on); 2 marks an event frame (see Photon-pulse capture)
   * - 22 to 23
     - sweep index
   * - 24 to 31
     - zero
   * - 32 + 9t to 40 + 9t
     - tone t: I (4 bytes), Q (4 bytes), flag byte
   * - 32 + 9T to 43 + 9T
     - zero
   * - 44 + 9T to 47 + 9T
     - CRC-32 of bytes 0 to 43 + 9T

A frame has 2 + 9T/16 + 1 beats (579 at 1,024 tones, 39 at 64). The CRC is the IEEE 802.3 CRC-32: reflected polynomial 0xEDB88320, initial value and final XOR 0xFFFFFFFF (the same as zlib's crc32).

.. list-table:: Flag byte
   :header-rows: 1

   * - Bit
     - Meaning
   * - 0
     - over-range (window)
   * - 1
     - clip (window)
   * - 2
     - reconfiguration (window)
   * - 3
     - accumulator saturated (tone)
   * - 4
     - glitch (tone)
   * - 5
     - substituted by the mean (tone)
   * - 6
     - monitor warming up (tone)
   * - 7
     - retune (tone, record format 1 only)

This is record format 0. While the tracking loop is on, frames use record format 1, which is given under Resonance tracking. A frame of record format 0 always carries bit 7 as zero.

The output path holds one frame in its FIFO. A frame is started only when every beat of the frame before it has left the FIFO, whatever the formats of the two frames, so a started frame always completes. Up to four beats of earlier frames, of two frames when the one before is a three-beat event frame, can then still wait for ``tready`` in the output register and its queue. A completed window whose frame has not started by cycle t_r of the next window's drain (a frame taken in that cycle is not dropped) is dropped whole and counted, and its sequence number is not sent.

PPS alignment
-------------

The PPS input aligns the sample counters of several chips, so that windows start on the same converter sample on every chip fed the same pulse and program. ``pps`` is synchronous to ``clk`` and is captured in one flop with no synchronizer, because a synchronizer could resolve a cycle later on one chip than on another. Below, p is the output of that flop, W is the minimum width (``PPS_WIDTH``, where 0 counts as 1), Tp the period, Tt the tolerance, L the miss limit and T0 the load time, all from the PPS registers in the interface chapter. Times are values of the sample counter C, and comparisons between them are made on their difference.

Pulses
~~~~~~

A pulse begins in a cycle t_p in which PPS is enabled, p is high and p was low in the cycle before. Its time is P = C(t_p). The pulse has valid width when p is high in every cycle from t_p to t_p + W - 1, and it is decided in cycle t_d = t_p + W - 1. When p falls before t_d, the pulse is a runt. It is counted in the first cycle in which p is low and has no other effect. A pulse that is still being measured when PPS is disabled, or that began before a counter load and would be decided at or after it, is dropped and not counted. A pulse already high when PPS is enabled is not a pulse.

Qualification
~~~~~~~~~~~~~

The qualifier is either acquiring or locked. It is acquiring after reset, while PPS is disabled, and after a re-acquisition. While acquiring, every pulse of valid width qualifies. While locked, a pulse of valid width qualifies when E - Tt <= P <= E + Tt, with E the expected time in cycle t_p. A locked pulse of valid width outside this window is counted as outside and is otherwise ignored. The qualifier's state in cycle t_d decides which of these rules applies.

A qualified pulse locks the qualifier, clears the count of consecutive misses, stores P in ``PPS_CAPTURE`` and sets E = P + Tp from cycle t_d + 1 on.

While locked, a missing pulse is counted in every cycle t in which C(t) > E + Tt, unless a pulse that began inside the window has p high in cycle t and has not been decided before t. E then becomes E + Tp from cycle t + 1 on, and the count of consecutive misses increments. When that count reaches L, the qualifier returns to acquiring and a re-acquisition is counted. L = 0 never re-acquires. Because E moves on by one period at every miss, a single lost pulse does not shift the window, and the pulse after it qualifies when it lies within Tt of the expected time.

Each event (qualified pulse, runt, outside, miss, re-acquisition) is decided in one cycle. ``PPS_STATUS`` and ``PPS_CAPTURE`` show its result from the next cycle, and the counters from the cycle after that.

Armed start
~~~~~~~~~~~

``PPS_CONTROL.ARM`` arms a start. It is accepted exactly when ``CONTROL.START`` would be, and while a start is armed ``STATUS`` shows a start as not allowed, so ``CONTROL.START`` and a second ARM are rejected. ``PPS_CONTROL.DISARM`` and ``CONTROL.STOP`` cancel an armed start. Disabling PPS does not, but no pulse qualifies while PPS is disabled.

The armed start is taken by the first pulse that qualifies in a cycle t_d after the cycle of the ARM, unless a DISARM or a STOP completes in cycle t_d. From t_d + 1 the engine counts as running, and the start stays armed in ``PPS_STATUS`` until the load, so a later DISARM does nothing. Then:

* The generator presents every generator index whose first cycle is t_d + 2 or earlier in both its cycles, with its markers and descriptor as usual. From cycle t_d + 3 it presents nothing, so the lanes give zero. A landing, a settings landing or a sweep step due at a start that is therefore never presented stays pending.
* In cycle t_L = t_d + 4 the counter holds C = T0. T0 is a multiple of 16, so t_L is the first cycle of channel sample m0 = T0 / 8, and m0 is even. On the new scale the start pulse began at P0 = T0 - 4(W + 3), the value that C would have had in cycle t_p, and E = P0 + Tp from t_L on. A pulse that begins exactly one period after the start pulse therefore lands on E, whatever W is. ``PPS_CAPTURE`` keeps the start pulse's time on the old scale. A pulse decided in cycle t_L - 1 (possible only with W = 1 and a tolerance of about a period) is handled as usual, but the load sets E in cycle t_L, so E = P0 + Tp holds from t_L on.
* The first window starts at generator index s0 = m0 + 64, with timestamp T0 + 512 and start alone in its sideband, as a start from idle. The epoch increments there. By then every pipeline between the lanes and the demodulators holds the zeros of idle lanes.
* The PPS start is a window start for every other rule. A change, settings or a sweep step lands at it when its decision index (on the new scale for cycles from t_L on) is s0 or earlier, so a staging pass that completes in channel sample s0 - 4 or earlier lands there.
* ``CONTROL.START`` and ARM are rejected from t_d + 1 until the marker of the PPS start has left the reference delay, which is from channel sample s0 + D + 3 on, as after any start.
* A STOP that completes from t_d + 1 on makes the engine stopping. The PPS start still happens, and its window ends at its first boundary s0 + N.

Counter load
~~~~~~~~~~~~

When the load changes C mod 8, the channel sample that ends at t_L lasts one cycle, and when it changes C mod 16 the parity of the following channel samples changes. Markers and samples already in the loop belong to the old phase. Every load is therefore treated the same way, whether or not it changes C mod 16, so that chips whose phases differed before the pulse behave alike after it.

* Every window whose descriptor was recorded before t_L and whose finish or abort has not reached the demodulators before t_L is discarded. It receives no sequence number and its descriptor is dropped. ``ABORTS`` counts each such window, one per cycle from t_L + 1.
* The demodulators ignore the whole sideband (finish, start, abort and clip) at demodulator indices m0 to m0 + D + 31 on the new scale. This covers every marker still in the tone pipeline and the reference delay, and the clip bits of the banks' transient.
* A completed window whose flags are still open at t_L carries the reconfiguration flag. Windows whose finish reached the demodulators before t_L are otherwise unaffected.
* The datapath settles again after the load as it does after reset. From cycle t_L until the first cycle of channel sample m0 + 64 the DAC port drives zero and no csum or synth clip event decided in that span is counted, so the old samples still in the channel sums and the synthesis bank never reach the port. The DAC port then carries the zeros of the idle lanes until the first window's samples, which appear from C = T0 + 8 x 81. A clip event whose decision cycle (see Channel sum and Synthesis bank) comes before t_L is counted as usual.
* The front end skips the DC update of the channel sample that contains cycle t_L - 1, whatever its length, so a channel sample shortened by the load never reaches the estimate. Channel sample m0 is corrected with the estimate that corrected that channel sample, and the updates go on from m0 as usual. A front-end landing still waiting for channel sample s + D - 10 at a load applies after D - 10 elapsed channel samples, counted through the load.

Chips fed the same PPS, program and ADC samples therefore drive the same DAC words from cycle t_L on, whichever cycle their resets were released in, and send the same frames when their DC estimates agree at the load (DC removal disabled, or frozen at the same value).

Descriptors are recorded in the second cycle of their start's channel sample, so a start whose first cycle is t_d + 2 has its descriptor recorded in cycle t_d + 3, before the load.

Quality monitor statistics
--------------------------

The monitor sits between the result buffers and the output path. It takes one tone record per cycle, tones 0 to T - 1 of a frame in consecutive cycles, and a record that is at the monitor's input in cycle c is at its output in cycle c + 10. The monitor never stalls, drops or adds a record, and it keeps the header. It merges the flag byte and, where it substitutes, replaces I and Q. Bits 0 to 2 of the outgoing flag byte are the window flags of the frame, bit 3 is the tone's saturation flag, bits 4 to 6 are the monitor's glitch, substituted and warm-up bits, and bit 7 is the retune bit of the record as it entered the monitor.

Settings
~~~~~~~~

The settings are enable, substitute, k (1 to 15), the mean shift s_m (0 to 15), the variance shift s_v (0 to 15), the warm-up length W (1 to 255) and the restart count R (0 to 255, where 0 never restarts). The interface chapter gives their registers and reset values. The monitor samples them in the cycle in which the first record of a frame enters it and uses them for the whole frame. Records enter the monitor in the cycle in which they leave the result buffer. A register write that completes in cycle c applies to every frame whose first record leaves the result buffer in cycle c + 1 or later, and to no frame before it, so a write while frames flow switches the monitor once, at a frame boundary, and the frame in progress keeps the old settings. The write does not wait for a frame, and the output port shows no sign of the switch, so write the settings while the engine is idle if you need to know from outside which frame they start at.

Tone state
~~~~~~~~~~

The monitor keeps, for each tone t:

* for I and for Q separately, a mean m (40-bit signed with 8 fraction bits) and a variance v (unsigned integer, at most 2^62),
* a warm-up count w (8 bits) and a flag count f (8 bits),
* a fresh bit and a re-seed bit.

After reset every tone is fresh and no re-seed bit is set. The other fields of a fresh tone are never used, so they need no reset value.

The monitor also keeps the epoch E of the last frame that it processed with the monitor enabled, and a bit P that says E is valid. Reset clears P. At the first record of each frame:

* if the monitor is disabled for the frame, P is cleared,
* otherwise, if P is clear or the frame's epoch differs from E, every tone becomes fresh and every re-seed bit is cleared before the frame is processed, and then E takes the frame's epoch and P is set.

A frame that starts a new epoch therefore restarts every tone even when the first frame of that epoch was dropped, and so does the first frame after the monitor is enabled.

Records
~~~~~~~

While the monitor is disabled for a frame, its records leave with bits 4 to 6 clear and I and Q unchanged, and no state changes.

While it is enabled, a record is unusable when any of bits 0 to 3 or bit 7 of its merged flag byte is set (over-range, clip, reconfiguration, saturation or retune), or when it is a pulse record (see Photon-pulse capture). An unusable record leaves with bits 4 to 6 clear and I and Q unchanged, and leaves its tone's state, fresh bit included, as it was, except that a record with bit 7 or a pulse record sets the tone's re-seed bit.

Every other record is usable. Each usable record of tone t, with values x_I and x_Q, is handled by the first rule that applies:

1. Fresh: the tone starts from this record. For I and Q, m = x x 2^8 and v = 0. Then w = W - 1, f = 0 and the fresh and re-seed bits are cleared. The record leaves with the warm-up bit.
2. Re-seed bit set: the tone's mean moves to this record, because its resonator was retuned. For I and Q, m = x x 2^8 and v is kept. Then f = 0, w is kept and the re-seed bit is cleared. The record is not judged and leaves with bits 4 to 6 clear and I and Q unchanged.
3. w > 0: m and v are updated for I and Q, w = w - 1, and the record leaves with the warm-up bit.
4. w = 0: the record is judged. When it is not flagged, m and v are updated for I and Q, f = 0, and the record leaves with bits 4 to 6 clear. When it is flagged, the rules below apply.

A flagged record leaves with the glitch bit set and counts one glitch event. Its f' = min(f + 1, 255). When R is not 0 and f' >= R, the tone restarts from the record as in rule 1 (m = x x 2^8, v = 0, w = W - 1, f = 0), and the record leaves with the glitch and warm-up bits and with I and Q unchanged. Otherwise m, v and w are left as they were and f = f'. When substitute is set, I is then replaced by m_I >>> 8 and Q by m_Q >>> 8 (the means before this record, 32 bits) and the substituted bit is set. Both values are replaced when either one is flagged.

The glitch event is given in the cycle in which the record leaves the monitor, and the ``GLITCHES`` counter counts it.

Arithmetic
~~~~~~~~~~

For each of I and Q, with x the 32-bit value of the record and m and v the tone's values before the record:

* a = m >>> 8, the integer part of the mean (32 bits)
* d = sat32(x - a)
* e = d x d, unsigned, at most 2^62
* m' = m + ((x x 2^8 - m) >>> s_m)
* v' = v + ((e - v) >>> s_v)

The differences are exact signed numbers, so m' lies between m and x x 2^8 and fits 40 bits, and v' lies between v and e. The variance is updated with e from the mean before the update. An update sets m = m' and v = v'.

A record is flagged when e_I > k^2 x v_I or e_Q > k^2 x v_Q, with both products exact. No square root or division is involved. Note that a tone with v = 0 flags any record with d not 0.

Pipeline and state memory
~~~~~~~~~~~~~~~~~~~~~~~~~

The monitor is a fixed pipeline of 10 stages. Stage 1 registers the record, looks up the fresh bit and reads the tone's state. Stage 2 registers the state. Stages 3 to 9 compute d, e, the products, the comparison and the updates, and stage 10 drives the record out and writes the new state back. Every multiply is split into registered 8 x 8 partial products: e from the bytes of \|d\| (four squares and six cross products), and k^2 x v from eight products of k^2 with the bytes of v. The sums for the comparison and the variance update are kept as carry-save rows and added in three pieces over stages 6 to 8.

The state of a tone (both means and variances, w and f, 222 bits) is one word in a single-port RAM. Even tones are in one bank and odd tones in the other, at address t div 2. The write-back of a tone comes 9 cycles after its read. Because 9 is odd and the records of a frame are contiguous, the read of tone t and the write-back of tone t - 9 are always in different banks. A frame can start fewer than 9 cycles after the previous frame ended, and when the gap is odd its first reads meet the last write-backs of the previous frame in the same bank. Such a write-back waits for one cycle in a holding register of its bank. The bank is free in the next cycle, because the next read and the next write-back both go to the other bank. A tone's next record enters at least T cycles (T >= 64) after the previous one, after its write-back, so no forwarding is needed. Records that leave the state unchanged do not write.

The fresh and re-seed bits are flops, updated in stage 1 because whether a record is usable is known from its flags alone. The first record of a frame that makes every tone fresh sets all of them in its stage 1.

Resonance tracking
------------------

The tracking loop keeps each tracked tone on its resonator. It measures every completed window of every tracked tone as the window is drained, keeps an estimate of where the resonance sits, and moves the tone's frequency word by whole bins when the estimate has left the tone's bin. A move is applied by a tracking pass, which is a staging pass with a per-tone offset, and it lands at a window start like a change, but without a new epoch. While the loop is on, every record carries the offset that was in force in its window, so the science value of a tracked tone is that offset plus the residual that its I and Q show. The loop runs in ``tbx_track``, which sits between the demodulators' dump registers and the result buffer.

Modes
~~~~~

The mode is OFF, RUN or HOLD (``TRACK_MODE``). While the loop is off, frames have the record format of the Frames section and the block behaves as if the loop did not exist, apart from the drain timing below. While it is on (RUN or HOLD), frames have record format 1.

* OFF to RUN or HOLD is a setting. It follows the rules of Settings changes: while the engine is idle and no settings are pending it applies to the next start, and otherwise it is held and lands at the first window start at or after the write's decision index with a new epoch. Windows from that start on have the loop on.
* RUN to HOLD and HOLD to RUN change no epoch. A write that completes in cycle c applies to every window whose drain starts in cycle c + 1 or later.
* RUN or HOLD to OFF, while the loop is on, is the return to OFF. It is a change: it cancels a tracking change in flight, starts a staging pass at once with the rules of a commit (N = ``N_ACTIVE``, the active bank, every offset zero), and lands at the first window start at or after the decision index of the cycle in which that pass completes, with a new epoch. Windows from that start on have the loop off, and the loop state is cleared there (Clearing below).
* OFF written while the loop is off changes the held setting, if one is pending, and does nothing otherwise. Held settings then stay pending and land at their window start with a new epoch, and the loop stays off. For this rule the loop counts as on once its setting is in force and the engine is running or stopping, even before the first window with the loop on starts. While the engine is idle and no window has started with the loop on, OFF undoes a setting in force at once, so the next start has the loop off.

In HOLD the loop state is frozen: estimates, outlier runs, counters and decisions stay as they are. A tracking change already in flight still lands, and records still carry offsets and retune bits.

Per-tone parameters and state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each tone t has two parameters, written by the host in the per-tone region:

* eta_t, a complex calibration with 16-bit signed real and imaginary parts,
* the loop enable of the tone.

Both are zero after reset. The loop state of tone t is

* p_t, the applied offset, in whole bins (11-bit signed),
* a_t, the decided offset, in whole bins (11-bit signed), equal to p_t except while a tracking change is in flight,
* f_t, the estimate of the resonance relative to the table word, in 1/256 bin (20-bit signed),
* r_t, the outlier run (0 to 255).

Every field is zero after reset and after a clearing.

The loop also has one global state: whether a tracking change is in flight, and if so the tracking-landing count c* that its landing will give.

Tracking-landing count and window tags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tracking-landing count K is a 4-bit counter in the window sequencer. It is zero after reset and increments, modulo 16, at every tracking landing. Every window descriptor carries, from its start:

* the loop state of the window (on or off), which is the record format of its frame,
* K after any landing at that start,
* land, set when a tracking landing happened at that start,
* clear, set when a host landing (a commit's change or a sweep step) or the return to OFF happened at that start.

At the finish of a completed window, when the finish carries a start, the demodulators also note whether that start has land set. This is the window's after-land bit. A finish without a start (a stop) has after-land clear.

Drain
~~~~~

The drain of a completed window now starts when its flags are final. With e the demodulator index of its finish, let c_d be the first cycle of channel sample e + 36. The dump registers hand tones 2k and 2k + 1 to ``tbx_track`` in cycle c_d + k, for k = 0 to T/2 - 1, together with the window's flags (bits 0 to 2, final), its tags and its after-land bit. ``tbx_track`` writes each pair into the result buffer with its I, Q, saturation flag, offset, retune bit and pulse bit (see Photon-pulse capture). The dump registers are not overwritten before the next finish, at least N channel samples later.

The demodulators announce every drain in cycle c_d - 4, the first cycle of channel sample e + 34. The drain always starts exactly 4 cycles after its announcement. When a counter load leaves channel sample e + 34 or e + 35 one cycle long, c_d is therefore the second cycle of channel sample e + 36, and the flags are final one cycle before the drain starts. Every rule below that names c_d uses this cycle.

Let t_r = c_d + T/2 + 24. The window's frame can be read from the result buffer from cycle t_r + 1 on, and the loop asks for a tracking pass in cycle t_r when the window's decisions move any tone.

A window that is aborted at the demodulators, or discarded at a counter load, is handed to the loop with its tags when it is discarded. When a completed window before it has not yet started its drain, or is still being drained, the discarded window is handed over in the cycle after t_r of that drain instead, so the loop always sees windows in the order in which they started.

A window aborted at demodulator index j is discarded in the first cycle of channel sample j, and the windows that a counter load discards are discarded one per cycle from cycle t_L, so each is handed over in the cycle after that. The loop takes at most one discarded window per cycle. Discarded windows that wait for a drain are handed over one per cycle, in order, from cycle t_r + 1 on, and a window discarded while some still wait is handed over after them.

Offset in force and retune records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a window W with the loop on, the offset in force for tone t is a_t when a tracking change is in flight and W's count is c*, and p_t otherwise. That is the offset that the lanes used from W's start.

Tone t is moved by a tracking change when a_t differs from p_t while the change is in flight. Its record in W carries flag bit 7 (retune) when the change is in flight, t is moved by it, and W has land set or after-land set. These are the last window before the landing and the first window from it, across which the banks spread the move.

When the loop takes a window with count c* (drained or discarded) while a change is in flight, the change has landed. p_t takes a_t for every tone, and no change is in flight any more. For a drained window this happens as the window's pairs pass, after its records have taken their offsets and retune bits.

Every record of a window with the loop off has offset zero and bit 7 clear.

Clearing
~~~~~~~~

When the loop takes a window (drained or discarded) whose clear tag is set, it first clears the state of every tone, and no change is in flight any more. The window is then handled with the cleared state. The eta and enable parameters are kept.

Measurement
~~~~~~~~~~~

A change is pending in cycle c when its commit, or the write that returns to OFF, completed in a cycle before c and it has not landed by then. The same holds for a cancel: a cancel in cycle t0 acts from cycle t0 + 1.

The window W is measured for tone t when the loop is on for W, the mode in force for its drain is RUN, and no host change and no return to OFF is pending in cycle c_d (a commit holds the loop until its landing clears it). The mode in force is the one written last in a cycle before c_d. A window that is not measured changes nothing for tone t apart from the landing and clearing above.

With I and Q of the record, p the offset in force, and the settings S (scale shift), G (gain shift), B (bound), L (outlier limit), R (run count), M (maximum step) and H (hysteresis) in force for the drain:

1. zs = (sat16(I >>> S), sat16(Q >>> S)).
2. e = sat16(rnd(re(eta_t) x im(zs) + im(eta_t) x re(zs), 14)). This is Im(eta_t x zs), formed exactly, in 1/256 bin of detuning of the tone below its resonance.
3. The record is usable when the tone's loop is enabled, bits 0 to 3 of its flag byte are clear (over-range, clip, reconfiguration, saturation), it does not carry bit 7, it is not a pulse record (see Photon-pulse capture), and \|e\| <= L.
4. A record that fails only the last test is an outlier. It is counted in ``TRACK_OUTLIERS`` and r_t = min(r_t + 1, 255). When R is not zero and r_t >= R, the record is taken anyway: it is counted in ``TRACK_REACQUIRES``, r_t = 0, and f_t is re-seeded as f_t = clamp(256 p + e). Otherwise the outlier changes nothing else.
5. A usable record sets r_t = 0 and f_t = clamp(f_t + rnd(256 p + e - f_t, G)).
6. A record that fails any other test changes nothing.

clamp(x) limits x to [-256 B, +256 B]. Each record for which clamp changes its argument is counted in ``TRACK_BOUND_HITS``. Every difference and sum above is exact.

Decisions
~~~~~~~~~

A window is decided when it is measured, its mode is RUN, and no tracking change is in flight when the loop takes it (after a landing by this window, see above). The tracking change in flight is the lockout, so the loop decides nothing from the window after its request until the first window that starts at or after the landing.

For each tone t of a decided window whose record was usable or taken by step 4, with f = f_t after the update:

* n = (f + 128) >>> 8, the bin nearest to f,
* when \|f - 256 p_t\| > 128 + H, a_t = p_t + min(max(n - p_t, -M), M), and otherwise a_t = p_t.

Every other tone keeps a_t = p_t. The window moves a tone when any a_t differs from p_t.

Because f_t lies within 256 B, \|a_t\| never exceeds B (or its earlier value, when B is lowered), and B is at most 1,023, so \|a_t\| < N always.

Tracking pass and landing
~~~~~~~~~~~~~~~~~~~~~~~~~

When a decided window moves a tone and no host change and no return to OFF is pending in cycle t_r, the loop asks for a tracking pass in cycle t_r, a tracking change is in flight from then on, and c* = (K of the window + 1) mod 16. When a host change or a return to OFF is pending in cycle t_r, no pass is asked for and every a_t is p_t again.

The tracking pass is a staging pass that starts as if a commit had completed in cycle t_r. It reads every entry of the active bank, and stages tone t with the word

* w' = (w + a_t) mod N, with N = ``N_ACTIVE``,

before the split into wq and wr. Offset, amplitude and enable are staged as they are. The pass reads tone k in cycle t_r + 1 + k and completes in cycle t_r + T + 41. The change lands at the first window start at or after the decision index of that cycle, with the rules of a change, except that the epoch does not increment, no window is flagged for it, and K increments. The landing does not change N, the active bank or the sweep index. A tracking change whose pass has completed lands at a start from idle, a restart or a PPS start like any change.

A commit or a return to OFF that completes in a cycle of channel sample m cancels a tracking change in flight. Its pass, if still running, is abandoned at the end of cycle t0, the cycle of the commit, together with the words still in its divider, so no tracking word leaves the staging pass after cycle t0. The change lands at no start from m + 4 on, and at no start after a counter load that follows the cancel, because the load restarts the count of channel samples. A tracking landing at a start up to m + 3 still happens, and the loop learns of it from the count of the windows that start there. The loop therefore keeps every a_t and c* after a cancel, although a_t reads as p_t from the cycle after it. A window with count c* that the loop takes before a clearing window still lands the change, and its records and those of the window before it carry the offsets and retune bits of a landing. The commit's own pass starts with the usual rules and stages every tone with its table word, so the host pass never meets staged registers that a tracking pass is still writing. The commit's landing clears the loop.

With 1,024 tones, N = 1,024 and D = 255 the pass completes after the next window start, so a move decided from the window that starts at s lands at s + 3N, the start of the third window after it. Each measurement is taken against the offset in force in its own window, so the estimate is not disturbed by the delay.

Write rules
~~~~~~~~~~~

``TRACK_SCALE``, ``TRACK_GAIN``, ``TRACK_BOUND``, ``TRACK_OUTLIER`` and ``TRACK_STEP``, and RUN to HOLD or back, apply to every window whose drain starts in a cycle after the write completes. A write of eta_t or of the loop enable applies in the same way.

The per-tone region shares the loop's memory with the drain and the tracking pass. It is busy from cycle c_d - 4 to cycle t_r of every drain, and to cycle t_r + T when the loop asks for a tracking pass in cycle t_r, even if a commit in that cycle abandons the pass. An access to the region completes within 4 cycles of its access phase when the region is not busy, and within 4 cycles of the end of the busy span otherwise, so it never waits more than 3T/2 + 32 cycles. A read returns the values after every window that the loop has taken before the access completes.

Record format 1
~~~~~~~~~~~~~~~

While the loop is on for a window, each tone record has 12 bytes: I (4 bytes), Q (4 bytes), the flag byte, a zero byte, and the offset in force as a 16-bit signed number of bins. The frame layout becomes

.. list-table:: Frame layout, record format 1
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 31
     - header as in record format 0, with byte 21 = 1
   * - 32 + 12t to 43 + 12t
     - tone t: I, Q, flag byte, zero, offset
   * - 32 + 12T to 43 + 12T
     - zero
   * - 44 + 12T to 47 + 12T
     - CRC-32 of bytes 0 to 43 + 12T

A frame of record format 1 has 3 + 3T/4 beats (771 at 1,024 tones, 51 at 64). Byte 21 of the header is the record format in both formats. The frame FIFO holds one frame of 771 beats at 1,024 tones (51 at 64), the longer of the two formats.

Photon-pulse capture
--------------------

A photon or a cosmic ray absorbed in a resonator shifts its resonance for a short time, with a fast rise and a decay over a few to a few hundred windows. In capture mode the block watches the resonance position of every enabled tone window by window, triggers on a pulse, follows it to its end and sends one event per pulse: the tone, the window in which it started, its height, the window of its peak, its area and the baseline it rose from. The events of each window leave in an event frame, beside the window frames or instead of them. Capture runs in ``tbx_pulse``, which works on the drained pairs in lock step with ``tbx_track``, and ``tbx_event``, which stores the events and applies the coincidence veto. With capture off, every frame, register value and landing is as it would be without it.

Capture setting
~~~~~~~~~~~~~~~

The capture setting (``CAPTURE_MODE``) has a mode, OFF or ON, and an output select:

* WINDOWS: window frames only,
* BOTH: window frames and event frames,
* EVENTS: event frames only.

The capture setting is a setting and follows the rules of Settings changes. While the engine is idle and no settings are pending it applies to the next start, and otherwise it is held and lands at the first window start at or after the write's decision index with a new epoch, together with any other pending settings. Every window carries in its descriptor the capture setting in force at its start, so the stream changes kind only at an epoch boundary. Capture is on for a window when its mode is ON.

Per-tone parameters and state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each tone t has two parameters, written by the host in the per-tone capture region:

* T_t, the threshold, a 16-bit unsigned number in 1/256 bin,
* the capture enable of the tone.

Both are zero after reset. The capture state of tone t is

* the baseline b_t, a 32-bit signed number in units of 2^-20 bin (1/256 bin with 12 more fraction bits),
* the phase: WARMUP, IDLE, ACTIVE or HOLDOFF,
* a count c_t (0 to 255), used by each phase as given below,
* the pulse fields: trigger sequence number (16 bits), peak (16-bit unsigned), peak position (8 bits), area (32-bit unsigned), and the flagged and retuned bits.

After reset and after a clearing every tone is in WARMUP with c_t = 0. The other fields are then unused until they are written, so they need no reset value, and they read as zero.

Settings
~~~~~~~~

The capture settings are the polarity s (+1 or -1), the baseline gain shift G_b (0 to 12), the end shift R (0 to 15), the hold-off H (0 to 255 records), the maximum length L (2 to 255 records), the warm-up W (1 to 255 usable records, where 0 counts as 1), the coincidence limit C (0 to 4,095) and the veto enable. The interface chapter gives their registers and reset values. A write that completes in cycle c applies to every window whose drain starts in cycle c + 1 or later, and to no window before it. A write of the threshold or the capture enable of a tone applies the same way.

Measurement and deviation
~~~~~~~~~~~~~~~~~~~~~~~~~

Capture uses the measurement that the tracking loop forms for each record of each window, whatever the tracking mode:

* m = 256 p + e, a 20-bit signed number in 1/256 bin,

with e = sat16(rnd(re(eta_t) x im(zs) + im(eta_t) x re(zs), 14)) from the tone's eta_t and zs = (sat16(I >>> S), sat16(Q >>> S)) as in Measurement under Resonance tracking, S from ``TRACK_SCALE``, and p the offset in force for the record (zero while the loop is off). m is the resonance position relative to the table word, and it does not move when the loop retunes the tone. A tone whose eta_t is zero has m = 256 p.

With the integer baseline bi = rnd(b_t, 12), the deviation of a record is

* d = s x (m - bi), exact (22-bit signed).

A resonance moves down in frequency when a photon is absorbed, so s = -1 is the usual setting.

A record of tone t is usable for capture when the tone's capture enable is set, bits 0 to 3 of its flag byte are clear (over-range, clip, reconfiguration, saturation) and it does not carry bit 7 (retune).

Per-tone rules
~~~~~~~~~~~~~~

Each drained window with capture on passes every tone's record through the rules below, once, in the tone's current phase. A window with capture off changes no capture state, apart from a clearing (below).

1. WARMUP: a usable record with c_t = 0 seeds the baseline, b_t = m x 2^12. A usable record with c_t > 0 updates it, b_t = b_t + rnd(m x 2^12 - b_t, G_b). Either way c_t = c_t + 1, and when c_t reaches W, or exceeds it after W was lowered, the tone goes to IDLE with c_t = 0. An unusable record changes nothing. No record triggers during warm-up.
2. IDLE: a usable record with d > T_t triggers a pulse. The tone goes to ACTIVE with c_t = 1, trigger sequence number = the low 16 bits of the window's sequence number, peak = min(d, 65,535), peak position 0, area = d, and the flagged and retuned bits clear, and a trigger is counted. Any other usable record updates the baseline, b_t = b_t + rnd(m x 2^12 - b_t, G_b), and c_t stays 0. An unusable record changes nothing.
3. ACTIVE: every record, usable or not, gives the length n = c_t + 1. A usable record with d > (T_t >> R) adds d to the area (saturating at 2^32 - 1), and when d is greater than the peak, the peak becomes min(d, 65,535) and the peak position n - 1. An unusable record sets the flagged bit when any of bits 0 to 3 of its flag byte is set and the retuned bit when it carries bit 7. Then the pulse ends when the record is usable with d <= (T_t >> R), or otherwise when n >= L (the event is then truncated, and n exceeds L only after L was lowered). A record that ends the pulse below T_t >> R is therefore not truncated, even at n = L. Otherwise c_t = n and the tone stays ACTIVE.
4. End: the pulse is sent as an event with length n. After a truncated pulse the tone goes to WARMUP with c_t = 0 and a truncation is counted, so a lasting step of the resonance gets a new baseline instead of triggering for ever. Otherwise it goes to HOLDOFF with c_t = H, or to IDLE when H = 0.
5. HOLDOFF: every record gives c_t = c_t - 1, and the tone goes to IDLE when c_t reaches 0.

The baseline does not move from the trigger to the end of the hold-off, so the event reports the baseline the pulse rose from, bi at the trigger. Every sum and difference above is exact.

Pulse records
~~~~~~~~~~~~~

A record is a pulse record when its tone is ACTIVE or in HOLDOFF as the record arrives, or when it triggers. The trigger record, every record of the pulse including the one that ends it, and the H hold-off records are pulse records. Records in WARMUP are not.

The tracking loop neither uses a pulse record nor counts it as an outlier. In step 3 of Measurement under Resonance tracking, a pulse record is not usable and not an outlier, whatever \|e\| is, so a pulse never moves a tone, never counts toward a re-acquisition and never changes f_t. The pulse bit travels with the record to the quality monitor, which treats a pulse record like a record with bit 7 (see Records under Quality monitor statistics): no update, no glitch decision, no substitution, and the tone's re-seed bit is set. The pulse bit is not sent in the frames.

With capture off for a window, no record of it is a pulse record.

Clearing
~~~~~~~~

When a drained window is first-of-epoch, every tone's capture state is cleared to WARMUP with c_t = 0 before its records are used, whatever the window's capture setting. Every tone that was ACTIVE is counted as an aborted pulse, and its event is not sent. A tracking landing is not an epoch and keeps the capture state. Windows that are aborted or discarded change no capture state.

Events
~~~~~~

An event is 16 bytes, one beat, little-endian:

.. list-table:: Event layout
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 1
     - [9:0] tone, [11:10] zero, [12] truncated, [13] flagged, [14] retuned, [15] coincident
   * - 2 to 3
     - low 16 bits of the trigger window's sequence number
   * - 4
     - length n in records
   * - 5
     - peak position, the record of the peak counted from the trigger record as 0
   * - 6 to 7
     - peak, 16-bit unsigned, in 1/256 bin
   * - 8 to 11
     - area, 32-bit unsigned, in 1/256 bin
   * - 12 to 15
     - baseline bi at the trigger, 32-bit signed, in 1/256 bin

The events of a window are those that end in its records. They are held in tone order. A window holds at most E_max events (256 at 1,024 tones, 16 at 64). The events of a window beyond E_max are lost and counted, in tone order, and the state of their tones moves on as if they had been sent. Every tone's event ends at least one window after its trigger, because L >= 2.

Coincidence
~~~~~~~~~~~

A cosmic ray hits many resonators at once, and their pulses cross the threshold in the window of the hit or the next one. Let n_S be the number of triggers in the records of the completed window with sequence number S (zero for a window with capture off, and for sequence numbers below zero). When the drain of window S + 1 ends, window S is marked coincident when n_S + n_(S-1) > C or n_S + n_(S+1) > C, with C in force for the drain of window S + 1, and a coincident window is counted. The drain of window 0 marks no window. The marks are kept for the last 256 sequence numbers, so an event whose trigger window lies 256 or more sequence numbers before its own window finds no mark and carries the coincident bit clear.

Each event carries the coincident bit of its trigger window's mark, whatever the veto enable. When the veto is on for the drain of the event's own window, an event whose trigger window is coincident is vetoed: it is not sent and it is counted as vetoed. Its tone still runs through ACTIVE and HOLDOFF, so the tail of the pulse never triggers again and the loop is held for the whole hit. A vetoed event still occupies room among the window's E_max. Because an event ends at least one window after its trigger, the mark of its trigger window is final when its own window's drain ends.

Event frames
~~~~~~~~~~~~

While capture is on for a window and its output select is BOTH or EVENTS, the window yields exactly one event frame, whether or not it holds events, so that you can tell a quiet window from a lost frame. Aborted and discarded windows yield none. An event frame has the header of the window frame with byte 21 = 2, and then one beat per sent event, in tone order, and a trailer:

.. list-table:: Event frame layout
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 23
     - header as in the frame layout of Frames (sequence number, epoch, timestamp, N, tone count, window flags, sweep index), with byte 21 = 2
   * - 24 to 25
     - E, the number of events in the frame
   * - 26 to 27
     - events of the window lost beyond E_max
   * - 28 to 29
     - events of the window vetoed
   * - 30 to 31
     - triggers of the window, n_S
   * - 32 + 16k to 47 + 16k
     - event k, k = 0 to E - 1
   * - 32 + 16E to 43 + 16E
     - zero
   * - 44 + 16E to 47 + 16E
     - CRC-32 of bytes 0 to 43 + 16E, as in Frames

An event frame has 3 + E beats. The events vetoed field is zero while the veto is off. The window flags are those of the window frame.

Event store and drops
~~~~~~~~~~~~~~~~~~~~~

``tbx_event`` holds the events of three windows in three banks. A bank fills during the drain of its window, from cycle c_d to cycle t_r, then waits, and is read while its event frame is written into the frame FIFO. A bank being read is never the one being filled, so a started event frame always completes with its own window's events. In cycle c_d of each drain that yields an event frame, the window takes a free bank. When no bank is free, the oldest event frame that has not started is dropped whole and its bank is taken, and the drop is counted in ``CAPTURE_DROPS``. Its sequence number is then missing from the event-frame stream. A frame that the frame builder takes in cycle c_d itself has started and is not dropped. With the output select WINDOWS, capture runs and counts triggers, truncations, lost events and coincident windows, but the window takes no bank and yields no event frame, so none of its events is counted as sent or vetoed.

Output order
~~~~~~~~~~~~

The window frames keep the rules of Frames. Every frame, of either kind, starts only when every beat of the frame before it has left the frame FIFO, so a started frame always completes. An event frame can start from cycle t_r + 1 of its window. Frames leave in window order, and for one window the window frame goes before the event frame: when the next frame is chosen, the waiting frame with the lower sequence number goes first, and a window frame goes before an event frame of the same sequence number.

While the output select of a window is EVENTS, its window frame is suppressed. The quality monitor still processes the window's records, so its statistics stay current, but no beat of the window frame enters the FIFO. A suppressed window frame is read into the monitor from cycle t_r + 1, as soon as the records of the frame before it have passed. A suppressed window frame is not a drop and is not counted in ``DROPS``. A window frame and its event frame keep their own drop rules and counters, so the sequence numbers of each kind are contiguous apart from counted drops and, for window frames in EVENTS mode, suppressed windows.

At N = 1,024 and 50% random ready, with up to 64 events a window, an event frame leaves before the next window frame can start, so the output-path target holds in BOTH mode. An event frame's last beat then leaves within about 2,400 cycles of its window's end at the demodulators. Above about 200 events a window in BOTH mode with record format 1, frames are dropped and counted.

Capture timing
~~~~~~~~~~~~~~

``tbx_pulse`` takes the pairs of every drain in the cycles in which ``tbx_track`` takes them and finishes every write-back of a drain before cycle t_r, and so does ``tbx_track``. The tracking pass, its landing and the per-tone tracking region keep the cycles given under Resonance tracking in every mode, capture on or off.

The per-tone capture region shares the capture memory with the drain. It is busy from cycle c_d - 4 to cycle t_r of every drain. An access to the region completes within 4 cycles of its access phase when the region is not busy, and within 4 cycles of the end of the busy span otherwise, so it never waits more than T/2 + 32 cycles. A read returns the values after every window that capture has taken before the access completes.

The triggers, truncations and lost events of a window are counted by cycle t_r of its drain, and aborted pulses in cycle c_d + 1 of the clearing window. A coincident window is counted by cycle t_r of the drain that marks it. Sent and vetoed events are counted as the event frame is read from its bank, by the cycle in which its trailer enters the FIFO.

Square-wave excitation and crest-factor control
-----------------------------------------------

The CORDIC tone can be replaced by a square wave, which needs only the signs of each tone's cosine and sine. A square wave carries more power and a higher composite peak than a sine, so the block also gives every tone a seeded phase dither (the phase plan), measures the peak and power of every window at the DAC (the crest meter), and can try several dither seeds and keep the one whose peak is lowest (the search). The plan, the meter and the search work in both excitation modes. With the excitation mode SINE, the plan off and no search running, every frame, register value and landing is as it would be without them, and the meter only observes.

Excitation mode
~~~~~~~~~~~~~~~

The excitation mode (``EXCITATION``) is SINE or SQUARE and is the same for every tone. It is a setting and follows the rules of Settings changes: while the engine is idle and no settings are pending, a write that completes in channel sample m applies from generator index m + 1, and otherwise it is held and lands at the first window start at or after the write's decision index, with a new epoch, together with any other pending settings. Every window therefore has one mode. The mode in force for generator index g decides the lane values and the reference signs of every tone at g.

A write of ``EXCITATION`` is rejected unless ``TRACK_MODE`` is OFF and the loop is off (as for ``SWEEP_CONTROL.GO``), because the loop's calibrations eta_t belong to one mode. ``TRACK_MODE`` written with RUN or HOLD is rejected while an excitation write is held, which is from a held write of ``EXCITATION`` until the landing of the settings it joined. The same holds for sweep calibrations and capture thresholds: a resonance circle measured in one mode does not fit the other, so measure them again after a change of mode.

Square generator
~~~~~~~~~~~~~~~~

In SQUARE mode the lane forms tone t from the angle theta of Phase accumulator (with the plan's dither below, if any) instead of the CORDIC output:

* sc = theta[15] xor theta[14], ss = theta[15],
* I = -L if sc else +L, Q = -L if ss else +L, with L = 24.

The lane value is (I x 2^(7-a), Q x 2^(7-a)) when the tone is enabled and the generator runs, and zero otherwise, as for a CORDIC tone, and sc and ss are the tone's reference signs whether or not the tone is enabled. So each tone's generator still supplies its own reference, and the demodulators work as in Demodulation. The duty is exactly 50%, since theta[15] and theta[15] xor theta[14] are each set for half of the angles. Values and signs of both modes leave the lanes at the same stage, so the mode in force for generator index g applies to every tone at g, and a switch lands on one channel sample in every lane.

A square wave of level L has a fundamental of amplitude 4L/pi = 30.6 against the CORDIC's 31 (-0.12 dB), and harmonics of order -3, +5, -7, ... (complex, relative to the tone's frequency) with 1/\|n\| of the fundamental's amplitude. For the same fundamental it carries pi^2/8 (0.9 dB) more power than a sine, and with L = 24 against the CORDIC's amplitude it carries 0.79 dB more per tone. Demodulated by its own reference a square tone gives 2L per sample in a flat channel, of which only 8/pi^2 comes from its own frequency.

Square-mode tone sets
~~~~~~~~~~~~~~~~~~~~~

Square excitation demodulated by a square reference couples tone A into tone B whenever n w_A = m w_B (mod N) for an excitation harmonic n of A and a reference harmonic m of B (n, m in 1, -3, 5, -7, ...), with weight 1/\|n m\|. Tone B sees tone A when A sits in B's channel or in a neighbouring channel, where the 2x-oversampled banks map A's word w to w + N/2. A square-mode tone set is free of collisions when no such pair with \|n m\| <= 15 meets for any two tones (A = B included, for n different from m), taking A's word as it is and, for the tones of the two neighbouring channels, plus N/2, all modulo N. This covers the rule of the first release (n = 1 or m = 1) and the pairs it missed, such as (3, 3) and (3, 5). A pair that meets adds a fixed pickup, a bias in B's I and Q, but no noise.

A tone's own harmonics also leave the chip at other RF frequencies, where they can fall inside another resonator's line and come back into the tone's I and Q with weight up to 1/9. No rule on the words removes that crosstalk. It is a limitation of square mode.

Phase plan
~~~~~~~~~~

The plan has an enable and a 32-bit seed (not zero). While a plan with the enable set is in force, every staging pass (a commit, a sweep step, a tracking pass, the return to OFF, a search candidate) stages each tone with the phase offset

* o' = (o + d_t) mod 2^16

in place of its table offset o, where d_t is the top 16 bits of x_(t+1), x_0 is the seed and x_(k+1) = xs(x_k) is one step of the xorshift32 generator:

* x = x xor (x << 13), then x = x xor (x >> 17), then x = x xor (x << 5), all on 32 bits.

The pass steps the generator once per tone in tone order, so d_t depends only on the seed and the tone number, and the reduced build's tones have the dither of the product's first 64 tones. The table is not changed and reads back as written.

``PLAN_NEXT`` and ``PLAN_NEXT_SEED`` hold the next plan. ``COMMIT`` gains a PLAN bit, which copies them into the pending plan as NEW_N copies ``N_NEXT``. A commit may combine SWAP, NEW_N and PLAN, and a commit with PLAN alone restages the active bank with N = ``N_ACTIVE`` and the pending plan. A commit without PLAN keeps the plan in force as its pending plan. At the landing the pending plan becomes the plan in force (``PLAN_ACTIVE``), the epoch increments, and the windows around the landing carry reconfiguration like any change. Every staging pass stages with the pending plan, which equals the plan in force except from a commit with PLAN (or a search candidate) until its landing, so sweep steps, tracking passes and the return to OFF keep each tone's dither. A commit with PLAN is a commit for every other rule: it cancels a tracking change in flight, and its landing clears the loop state and sets the window's clear tag.

The plan is off with seed 1 after reset, in ``PLAN_NEXT`` and in force.

Crest meter
~~~~~~~~~~~

The crest meter (``tbx_crest``) watches the synthesis bank's output. The window that starts at generator index s with length N covers the output samples y[8s] to y[8(s + N) - 1], the 8N samples that come from generator indices s to s + N - 1 (Synthesis bank), which the DAC port carries in channel samples s + 17 to s + N + 16. For each window the meter forms, with yr[n] the value of Synthesis bank before the output saturation (yr[n] = rnd(sum over i of g[r + 8i] x v_(M-i)[(r + 8i) mod 16], 14), so y[n] = sat16(yr[n]) part by part):

* the peak P, the largest of \|re(yr[n])\| and \|im(yr[n])\| over the window, a 20-bit unsigned number, so a peak beyond full scale is seen,
* the power E, the sum over the window of re(y[n])^2 + im(y[n])^2 of the saturated DAC words, a 50-bit unsigned number, exact for every legal N (8 x 65,534 x 2 x 2^30 is below 2^50),
* the saturated DAC samples D_s, the number of samples n of the window at which re(yr[n]) or im(yr[n]) lies outside the 16-bit range,
* the channel-sum saturations C_s, the number of generator indices g from s to s + N - 1 at which any channel X_c[g] is clipped (Channel sum).

The sum D_s + C_s is the window's saturations. A saturation of v inside the synthesis bank (Synthesis bank) is not among them: it trims the samples yr, and so the peak, without being counted, and only the synth clip events (``SYNTH_CLIPS``) show it. Choose amplitudes and headroom at which v does not saturate when you compare plans by the meter. The per-component crest factor of the window is P / sqrt(E / (2 x 8N)), which the host computes.

A window is reported when its finish (a boundary or a stop's boundary, or a restart at the boundary) follows its start with no abort between them. The report of the window is its report cycle, the second cycle of channel sample s + N + 23. At the end of that cycle the meter's registers take P, E, D_s, C_s and the window's timestamp (bits [31:0] of the descriptor's timestamp, the counter C in the first cycle of channel sample s), so a read that completes in the report cycle returns the previous window's values and a read from the first cycle of channel sample s + N + 24 on returns the new ones. A window discarded by a restart that is not at its boundary (an abort) is not reported, and neither is any window that has not been reported in or before a counter load's cycle t_L, nor one that starts before t_L and would end after it. A stop lets the running window end at its boundary, so that window is reported. The DAC port's zeros after a load, and the idle lanes' zeros, never belong to a reported window.

At each report the sticky maximum peak takes max(sticky, P). A write of ``CREST_MAX_PEAK`` sets it to zero. A write that completes in the report cycle and the report take effect together, so the sticky peak then reads P. A report with P above the peak limit (``CREST_LIMIT``, as in force before a write of it in the same cycle) increments ``CREST_OVERS`` and sets the sticky status bit OVER in ``CREST_STATUS``. Every report increments ``CREST_WINDOWS``. The reset values are zero for the results, the sticky peak and the counters, and 32,767 for the limit, so that by default a window counts when its peak lies beyond full scale.

Search
~~~~~~

The search tries M plans (``SEARCH_COUNT``, 1 to 16) and keeps the one whose window is best. Candidate c (0 to M - 1) is the plan with the enable set and the seed b + c modulo 2^32, with b the base seed (``SEARCH_BASE``). A GO whose seeds would include zero is rejected, which is b = 0 or b > 2^32 - M.

GO, when accepted in cycle t0, copies M and b and starts candidate 0 as a commit with PLAN alone completed in cycle t0, with the candidate's plan as the pending plan. Candidate 0 lands at the first window start at or after the decision index of the cycle in which its staging pass completes, as a commit does. The staging pass of candidate c + 1 starts when candidate c lands, as for a sweep step (Sweep), and the candidate is armed in the first cycle in which its pass has completed and one window start has been counted after that landing, exactly as a sweep step with K = 2. Each candidate therefore holds for exactly two windows when its pass completes within a window, which it always does (a pass takes T/2 + 20 channel samples, at most 532): the landing window, whose DAC output still holds the previous candidate's tail, and the measured window, which starts at the first window start after the landing and is one steady period of the candidate's composite. Each landing increments the epoch and clears the loop and capture state like any landing of a commit.

The search takes a meter report as the measurement of candidate c when its timestamp is the timestamp of c's measured window. Candidates are ranked first by their saturations D_s + C_s and then by peak P. The first measured candidate is the best so far, and a later one replaces it only when it is strictly better, so ties keep the earlier candidate. A candidate that saturates therefore never wins over one that does not, and a trimmed peak cannot look low.

At the report of candidate M - 1, the search commits the best candidate: its staging pass starts as a commit with PLAN alone completed in the cycle after the report cycle, with the best's plan, and it lands at the first window start at or after the decision index of the cycle in which the pass completes. The search decides in the report cycle, so a STOP or another ending request that completes in the cycle after it no longer keeps the best from being staged, and the best then lands as a committed change. When the best is candidate M - 1 itself, nothing is committed and it stays. The search is running from the cycle after GO to the first cycle of the channel sample of the best's landing, or to the cycle after the last report when the last candidate stays, and it is then done.

A STOP (``SEARCH_CONTROL``), an engine stop that is accepted, a restart that is accepted, or a counter load (in cycle t_L) ends the search early. From that cycle the search stages nothing more, neither a candidate nor the best, and ranks no more reports. A candidate whose pass has started is a committed change: it still lands, and the search is running until the first cycle of the channel sample of that landing. A candidate whose pass completes after the cycle that ends the search, or has completed and is armed already, lands at the first window start at or after the decision index of the cycle in which it is armed or completes. A candidate that has completed and is still held for its slot is armed in the cycle that ends the search. After an engine stop the landing is at the next start from idle. With no candidate pending, the search stops running in the cycle after the one that ends it. It is then ended early (not done), with the best so far in its status, even when the change that lands is the best's. The plan in force is the last candidate that landed, not the best.

While a search runs, ``COMMIT``, ``SWEEP_CONTROL.GO``, ``TRACK_MODE`` and ``EXCITATION`` writes are rejected, and GO is rejected while a search runs, while a change is pending, while a sweep runs, while ``TRACK_MODE`` is not OFF or the loop is on, and while the engine is not running. Settings writes (``HEADROOM``, ``FE_CONTROL``, ``IQ_GAIN``, ``IQ_PHASE``, ``CAPTURE_MODE``) are accepted and land by their own rules, and a settings landing at a candidate's landing start increments the epoch once. ``STATUS`` shows each candidate's pass and landing as a pending change with neither pending swap nor pending new N, as for a sweep step.

At N = 1,024 and T = 1,024 a candidate's report comes 2N + 24 channel samples after its landing, and the best's pass completes about 560 channel samples after the last report, so a search of M candidates ends about (2M + 1) N channel samples after GO.

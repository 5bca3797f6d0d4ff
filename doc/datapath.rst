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

Each tone has a frequency word w, a phase offset o (16 bits), an amplitude shift a (0 to 7) and an enable bit, taken from the active bank of the tone table when a change lands. The word is used modulo the window length N, so its offset from the channel centre is (w mod N) / N x 225 MHz, taken modulo 225 MHz.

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

X_c[g] is clipped when either part saturates. One csum clip event is counted for every generator index at which any channel is clipped.

Change the headroom shift while the engine is idle. A write while windows run takes effect within a few channel samples, but the index at which it applies is not specified and the windows that it touches are not flagged.

Synthesis bank
--------------

The prototype g[0..127] is a table of 16-bit signed coefficients in the generated coefficient package. Its sum is close to 2^17. The same table serves both banks.

For each generator index M the bank first rotates the channels: X'_c = X_c[M] when c x M is even and -X_c[M] when it is odd. It then takes the 16-point transform F below of X', and

* v_M[p] = sat16(rnd(F[p], 2)) for p = 0 to 15.

The output sample n = 8M + r (r = 0 to 7) is

* y[n] = sat16(rnd(sum over i = 0..15 of g[r + 8i] x v_(M-i)[(r + 8i) mod 16], 14)).

v of an index before the first running channel sample is zero, because idle lanes give zero. A synth clip event belongs to generator index M when any part of any v_M[p] saturates or any part of y[8M] to y[8M+7] saturates. One synth clip event is counted for every index with such an event.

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

* from the loopback: y[C + i - 8 x 18]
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

As with the headroom, change the front-end settings while the engine is idle if you need exact results. A write while windows run takes effect at the next channel sample of the front end, which the specification does not tie to an index, and the windows that it touches are not flagged.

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

* Start while idle: the first window starts at the decision index, with start alone in the sideband. The datapath is not reset, so the first start after reset is deferred to generator index 64 if its decision index is lower. By then every pipeline between the lanes and the demodulators holds the zeros of the idle lanes.
* Start while running (restart): a new window starts at the decision index. If that index is the boundary of the running window, the sideband carries finish and start and the running window completes. Otherwise it carries abort and start and the running window is discarded.
* Stop while running: the running window ends at its next boundary at or after the decision index, which carries finish alone. The engine is stopping until the demodulators have seen that finish, and is idle from demodulator index b + D + 3 on, where b is the boundary.
* Stop while idle or stopping: ignored.
* Start while stopping, or while the previous start's marker is in flight, is rejected. The marker is in flight while m <= s + D + 2, where s is the index of the previous start or restart.

A change (bank swap, new N, or both) lands at the first window start at or after the decision index of the cycle in which its staging pass completes. At that start the lanes switch to the staged parameters, the new N applies to the window that begins there, the active bank flips for a swap, and the epoch increments. Cycles are counted from the first cycle after reset, which is cycle 0. The clear pass writes entry k of both banks in cycle k. The staging pass of a commit completed in cycle t0 reads tone k in cycle t_s + k, where t_s = max(t0 + 1, T), and completes in cycle t_s + T + 40, the cycle whose decision index decides the landing.

The epoch is zero after reset and increments at every start from idle, every restart and every landing, once for each start that has any of these.

Window descriptors
------------------

Each window start records a descriptor: the epoch and N of the window, its timestamp (the counter C in the first cycle of channel sample s), the sweep index (zero while no sweep runs), and first-of-epoch (set when the epoch incremented at this start). The descriptor travels to the demodulators and is matched with the window's finish or abort. A completed window receives the next sequence number, which starts at zero after reset. Aborted windows receive none.

Window flags
------------

Each completed window with demodulator indices a to e - 1 (e is the index of its finish) carries three flags.

* Over-range: any analysis output with demodulator index a to e - 1 carries the over-range flag.
* Clip: any sideband clip bit at demodulator index a - 40 to e - 1 + 36.
* Reconfiguration: the window is first-of-epoch, or it is the last of its epoch. It is the last when its finish carries no start (a stop), when the start at its finish is first-of-epoch (a landing or a restart on the boundary), or when an abort reaches the demodulators at an index from e + 1 to e + 36.

The flags are final at demodulator index e + 36, and the window's frame is released only after that.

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
     - zero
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
     - zero

The output path holds one frame in its FIFO. A frame is started only when the FIFO has room for all of it, so a started frame always completes. A completed window whose frame has not started when the next window completes is dropped whole and counted, and its sequence number is not sent.

PPS alignment
-------------

This section gives the rules for PPS qualification and the aligned start. That logic is not built yet, and the ``pps`` port is unused in the current design.

``pps`` is synchronous to ``clk``. It is captured in one flop before qualification, and its setup and hold at the port are constrained like every other input, because a synchronizer could resolve a cycle later on one chip than on another and start that chip 4 converter samples late.

A pulse is qualified by a minimum high width and by arriving within a programmed tolerance of an expected time E. The first pulse after PPS is enabled is accepted and sets E one period later. A qualified pulse sets E to its own time plus one period. When E plus the tolerance passes with no pulse, a missing pulse is counted and E advances by one period. After a programmed number of consecutive misses, the input re-acquires on the next pulse of valid width. When an armed start loads the sample counter, E is set in the same cycle to the loaded time plus one period, so that the load cannot place every later pulse outside the window.

A counter load that changes the channel-sample phase or parity (C mod 16) would change the banks' sign rotation under windows that are still in the loop. Such a load therefore discards every window that has not been dumped, counts each as aborted, pops its descriptor, and makes the demodulators ignore the markers already in the reference delay.

Quality monitor statistics
--------------------------

This section gives the rules for the monitor's running statistics. They are not built yet, and the monitor currently merges the window flags and passes every record unchanged with bits 4 to 6 of the flag byte at zero.

The monitor keeps, for every tone and for I and Q separately, an exponential running mean and variance. It flags a value whose squared deviation from the mean exceeds k^2 times the variance. Flagged values and values from flagged windows do not update the statistics. The monitor remembers the epoch of the last window it processed and restarts the statistics and the warm-up whenever a window of another epoch arrives, so a dropped first window of an epoch still restarts them. A tone whose values are flagged in a programmed number of consecutive windows restarts its own statistics and warm-up from the current value and stops substituting, so a lasting level shift cannot lock the output to the old mean.

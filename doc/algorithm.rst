Code and fixed-point algorithm
==============================

This document defines the code that Allegheny-FEC encodes and the arithmetic that its decoder performs. A model written from it is bit-exact with the RTL on every block. The reference is the slide set *Turbo codes for Tb/s communications: code design and hardware architecture* (sections "Interleaving and puncturing" and "New high throughput architecture"), which supplies the construction and the decoder organization.

Constituent code
----------------

Both constituent encoders are the 8-state recursive systematic code with feedback 13 and feedforward 15 (octal). The state is three bits (s1, s2, s3), s1 being the most recent, and its index is 4*s1 + 2*s2 + s3. For an input bit u at one trellis step:

- the feedback bit is a = u xor s2 xor s3,
- the parity bit is p = a xor s1 xor s3,
- the next state is (a, s1, s2).

Termination is circular. An encoder first runs over the K input bits from state 0 and ends in state Z. The circulation state C satisfies C = A^K C xor Z, where A is the zero-input state transition. Because A^7 is the identity, C depends only on K mod 7 and Z, and no C exists when K is a multiple of 7. Such a K is rejected. The encoder then runs again from C and ends in C. Every parity bit below comes from this second run.

Interleaver
-----------

The permutation of a block of K bits is pi(i) = (P*i + S(i mod 4)) mod K, with P and S(0..3) from the parameter set. The second encoder encodes the sequence u(pi(0)), u(pi(1)), and so on. Its parity at its own step i is p2(i).

The permutation is a bijection exactly when P is coprime with K and l -> (P*l + S(l)) mod 4 is one to one over l = 0..3. The descriptor checker tests the first condition. The engine tests the second at run time and fails the job with ILV_COLLISION when it does not hold, because the four class memories of the engine would then collide.

Puncturing and transmission order
---------------------------------

A rate entry has a data mask D, a parity mask Q and a period T from 1 to 16. Bit j of a mask (bit 0 is the leftmost character of a mask string) applies to every position i with i mod T = j. For each info position i in turn, the coded stream carries s(i) = u(i) if D(j) = 1, then p1(i) if Q(j) = 1, then p2(i) if Q(j) = 1. One parity mask serves both constituents. A phase that keeps no value is allowed once per period (the R = 8/9 masks have one, phase 8), and then the period must keep at least T + 1 values. Phase 0 must keep a value. These rules keep a 64-value beat within 64 positions.

Repetition
~~~~~~~~~~

A rate entry also has a repetition count REP from 1 to 4. Every value that the masks keep is sent REP times in a row, so a position i whose phase keeps all three values is sent as s(i) REP times, p1(i) REP times, then p2(i) REP times. The code rate is the masks' rate divided by REP, down to 1/12 for REP = 4 on the 1/3 masks. A block that keeps C values at K is REP*C values long, at most 98,304 at K = 8,192. The reference points of the lower rates are R = 1/6 (REP = 2) and R = 1/12 (REP = 4), both on the 1/3 masks. ``make fer`` measures their fixed-point loss beside that of R = 1/3 and 8/9, and the Reference model document gives the figures in its section Fixed-point loss.

The reference masks, written as register values, are:

========  ==========  ===========  ======
Rate      Data mask   Parity mask  Period
========  ==========  ===========  ======
1/3       0x0001      0x0001       1
2/3       0x007E      0x0083       8
8/9       0xFEFE      0x0005       16
========  ==========  ===========  ======

Rate recovery
-------------

An input LLR is a signed 8-bit value, positive for bit 0. The LLRs of a packet are taken in runs of REP, the first run starting with the packet's first LLR, and the REP LLRs of a run are added exactly into one value x from -512 to 508. With REP = 1, x is the input LLR itself. With the descriptor's LLR scale s (0 to 255, in sixteenths), the channel value is y = clip(floor((x*s + 8) / 16)), where clip limits to -31..31. The value counts as clipped when the unclipped value lies outside -31..31, and as non-zero when y is not 0. A job's clip and non-zero counts are taken over the combined values of the runs that the job accepted in full, saturating at 65,535, and a run cut short by a failed input is dropped with its job.

The scale applies to each LLR, not to each value: a value sent REP times enters x with REP times the weight of one copy, which matches its reliability. Every transmission of one HARQ process should therefore use the same LLR scale whatever its REP, so that the sums in the HARQ buffer weigh each copy alike.

De-puncturing places the channel values of a good packet in transmission order into ys(i), yp1(i) and yp2(i). Every position that the masks puncture gets 0.

HARQ storage
------------

A HARQ job forms sum = sat8(stored + new) for every value, with sat8 limiting to -127..127 (Interface document, section Combining). A buffer in the 4-bit format keeps each sum as a code of one of 15 values, and only the stored copy is rounded, so the decoder of the job itself always sees clip6 of the exact sum.

The eight levels are:

=====  ====  ====  ====  ====  ====  ====  ====  ====
m      0     1     2     3     4     5     6     7
=====  ====  ====  ====  ====  ====  ====  ====  ====
L(m)   0     2     4     8     16    24    40    56
=====  ====  ====  ====  ====  ====  ====  ====  ====

Every gap g(m) = L(m+1) - L(m) is a power of two of at most 16. The decoder takes clip6(stored + new), so a stored magnitude above 31 still matters: three transmissions of +20 stored as 56, followed by a saturated -31, still give the decoder +25.

A sum s of value v in a job whose destination COUNT is c is rounded as follows, with a the magnitude of s:

1. If a is L(7) or more, m = 7.
2. Otherwise let m0 be the largest index with L(m0) <= a, and f = 16 * (a - L(m0)) / g(m0), the position of a in its gap in sixteenths (an integer from 0 to 15, because g(m0) divides 16). Then m = m0 + 1 when f > d(v, c), and m = m0 otherwise.
3. The code is 0 when m is 0. Otherwise it is m, with bit 3 set when s is negative.

A sum on a level is therefore kept exactly, and a sum between two levels is rounded up with probability f/16 over the dither values, so the stored value is unbiased on average. Rounding to the nearest level would freeze a buffer whenever each transmission adds less than half a gap, and chase combining over many weak transmissions would then stop gaining.

The dither is a fixed 4-bit hash of the value index v (0 to 3K - 1) and the destination COUNT c (1 to 255):

  d(v, c) = rev4(v[3:0]) xor v[7:4] xor v[11:8] xor v[15:12] xor rev4((c[3:0] + c[7:4]) mod 16)

where v[j:i] are bits j to i of v, and rev4 reverses the order of four bits (bit 0 becomes bit 3). Over any 16 values that share v[15:4] the dither takes each of its 16 values once. The COUNT term changes at every step of COUNT from 1 to 255, so the dither of a value moves from one transmission to the next. It is bit-reversed so that a few transmissions in a row already spread their dithers over the whole range (COUNT 1, 2 and 3 give 8, 4 and 12). Once COUNT has saturated at 255 the dither of each value stays fixed, and a buffer that keeps being combined from then on can stop gaining on weak transmissions.

You should not use the 4-bit format for chase combining of more than four transmissions, because every combining job rounds the stored sums again and the loss grows with each transmission, to about 0.5 dB at eight. Nor should you use it where a transmission can arrive saturated with the wrong sign after good ones, because the rounded buffer then keeps the FER above 1e-2 at every Eb/N0 measured. The Reference model document gives both losses in its section Fixed-point loss.

Decoder
-------

Windows
~~~~~~~

With L lanes per engine, a block is split into M = min(L, K/32) windows of N = K/M trellis steps. Window w covers steps w*N to (w+1)*N - 1 of a half-iteration, and its own local offset x runs from 0 to N-1. Each recursion of a window also runs through a warm-up of G = 16 trellis steps that belong to the neighbouring window, so the window is decoded over the local offsets -G to N+G-1. Note that N is at least 32, so a warm-up never reaches beyond the neighbouring window.

Half-iterations
~~~~~~~~~~~~~~~

An iteration is the half-iteration D1 followed by D2. E(i) is the extrinsic memory, one value from -127 to 127 per natural position i.

====  ===================  ============  ======  ========================
Half  Step k uses natural  Lu(k)         Lp(k)   Written after step k
====  ===================  ============  ======  ========================
D1    i = k                E(i) + ys(i)  yp1(k)  E(i) = sat(e(k) + ys(i))
D2    i = pi(k)            E(i)          yp2(k)  E(i) = sat(e(k)), hd(i)
====  ===================  ============  ======  ========================

Here sat limits to -127..127. In the first iteration of a block, D1 reads E(i) as 0 for every i. Every read of a half-iteration happens before every write of it, so a half-iteration sees only the values that the previous half-iteration left.

Branch, state and output metrics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For a transition at step k with input bit u and parity bit p, the branch metric is

    g_k(u, p) = (u = 0 ? Lu(k) : 0) + (p = 0 ? Lp(k) : 0).

Step k below is the half-iteration step that a local offset stands for (see Window boundaries). In window w, the forward metrics start from alpha_(wN-G) = A(w) and the backward metrics from beta_((w+1)N+G) = B(w), with step indices taken modulo K:

    alpha_(k+1)(s') = max over (s, u) leading to s' of alpha_k(s) + g_k(u, p(s, u))

    beta_k(s) = max over u of g_k(u, p(s, u)) + beta_(k+1)(next(s, u))

    L(k) = max over (s, u = 0) of [alpha_k(s) + g_k(0, p) + beta_(k+1)(next(s, 0))] - max over (s, u = 1) of [alpha_k(s) + g_k(1, p) + beta_(k+1)(next(s, 1))]

All of this is exact integer arithmetic. The extrinsic value is Le(k) = L(k) - Lu(k), scaled by the parameter set's extrinsic scale f (0 to 15, in eighths) and rounded half up:

    e(k) = floor((Le(k) * f + 4) / 8)

The hard decision of D2 step k is hd(pi(k)) = 1 when L(k) < 0, else 0.

Window boundaries
~~~~~~~~~~~~~~~~~

The forward recursion of window w starts at local offset x = -G and runs through G warm-up steps and then the window's own N steps. The backward recursion starts at x = N+G and runs down through G warm-up steps and then the N own steps to x = 0. LLRs, extrinsic values and hard decisions are produced only for x = 0 to N-1, from the alpha and beta of the window's own recursions.

A warm-up step at local offset x (x < 0 or x >= N) uses exactly the values of the half-iteration step k = (w*N + x) mod K that it stands for, that is Lu(k) and Lp(k) of the table above, and every read happens before every write of the half-iteration as for any other step. For window 0 the forward warm-up covers steps K-G to K-1, and for window M-1 the backward warm-up covers steps 0 to G-1, so the circular trellis is closed inside every half-iteration. In D2, step k is the interleaved order, so the warm-up of window w reads the natural positions pi((w*N + x) mod K).

The start vectors come from the same half-iteration (D1 or D2) of the previous iteration, and D1 and D2 keep separate sets:

- A(w) is the forward vector that window (w - 1) mod M held at its local offset N-G, after its step N-G-1.
- B(w) is the backward vector that window (w + 1) mod M held at its local offset G, after it had processed its steps N-1 down to G (beta_G in that window's own indexing).

Both are the previous iteration's metrics at the trellis point where the recursion of window w now starts, because local offset N-G of window w-1 and local offset -G of window w name the same step, as do local offset G of window w+1 and local offset N+G of window w. In the first iteration of a block every A(w) and B(w) is all zeros. Only differences between the metrics of one vector matter, so the RTL may add any constant to a vector.

The interleaved windows line up with the natural windows. For an offset x in the extended range and the interleaved window v, pi((v*N + x) mod K) = (j*N + pi(x mod K)) mod K with j = (P*v) mod M, because N is a multiple of 4 and P*v*N = j*N modulo K. The lane that decodes window v therefore reads the same local address as every other lane, and only the window that holds it differs.

Stopping and the result
~~~~~~~~~~~~~~~~~~~~~~~

After D2 of iteration t, the hard decisions hd_t are complete. They are stable when t > 1 and hd_t equals hd_(t-1) bit for bit. The block stops after iteration t when either

- early termination is enabled, the CRC length is above 0, the CRC of hd_t passes and hd_t is stable, or
- t equals the descriptor's iteration bound (1 to 16).

The result is hd_t, its CRC check and t as the iterations used. The RTL may run part of the next half-iteration before it stops, with no effect on the result.

CRC
---

The CRC is checked over the K hard decisions in natural order, hd(0) first. With CRC length n (0 to 24) and polynomial g (bit j is the coefficient of x^j, x^n implied, bits at and above n ignored), an n-bit register r starts at all ones. For every bit b, f = r(n-1) xor b, r is shifted left by one within n bits, and g is added when f = 1. The CRC passes when r is zero after all K bits, which is the same as saying that the last n bits of the block are the register after the first K-n bits, most significant first. A CRC length above 0 needs g(0) = 1, so that the register never reaches zero on an all-zero block. A CRC length of 0 means no CRC.

Fixed-point realization
-----------------------

The RTL uses these widths, which keep the integer arithmetic above exact.

=====================  ================  ==============================================
Quantity               Width             Range
=====================  ================  ==============================================
Channel value          6 bits            -31..31
Extrinsic memory       8 bits            -127..127
Lu in D1               9 bits            -158..158
Branch metric spread   per step          at most 158 + 31 = 189
State metric           12 bits, modulo   spread at most 945, compared by subtraction
LLR unit candidates    13 bits           metrics taken relative to state 0 first
=====================  ================  ==============================================

State-metric spread bound. Any state reaches any state in exactly three trellis steps, so a forward vector computed three or more steps into a recursion spreads by at most 3 * 189 = 567. A window starts from all zeros or from a vector that another window's recursion reached after more than three steps, which satisfies that bound. The vector after one radix-4 step spreads by at most 567 + 2 * 189 = 945, and every vector after two radix-4 steps again by at most 567. The four candidates of a radix-4 add-compare-select differ by at most 945 + 378 = 1,323. A 12-bit modulo metric (range 4,096) keeps every comparison below half the range (2,048), so every comparison by subtraction is correct. The backward recursion is bounded the same way. An 11-bit metric would not be safe for the first step of a window.

The LLR units first subtract each vector's state-0 metric (a signed difference of at most 945), then add the branch metrics of the two steps exactly. L(k) and Le(k) are exact, so e(k) equals the integer formula above.

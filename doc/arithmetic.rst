Bit-true arithmetic
===================

This section defines every value the block computes, exactly. The
reference model is written from it alone and the RTL matches it bit for
bit. Integers are two's complement; ``>>>`` is an arithmetic (floor)
right shift; ``mod`` is the non-negative remainder.

Samples
-------

x[n] = I[n] + jQ[n], I and Q signed 12-bit in [-2048, 2047]. A sample
is *full scale* when I or Q is -2048 or 2047. In the ring a sample is
the 24-bit word ``{Q[11:0], I[11:0]}`` (I in bits 11..0).

Lag products and sums
---------------------

For one term with newest sample a = x[k] and lagged sample b = x[k-L]:

.. code-block:: text

   re(k) = a.I*b.I + a.Q*b.Q          each product 24 bits, sum 25 bits
   im(k) = a.Q*b.I - a.I*b.Q
   e(k)  = a.I*a.I + a.Q*a.Q          unsigned, at most 2^23

   P(n) = sum over k = max(t0, n-W+1)  .. n of re(k) + j im(k)
   R(n) = sum over k = max(t0, n-WR+1) .. n of e(k)

   coarse:  L = W = 64,     WR = L + W = 128   R spans every sample of P
   fine:    L = 512, W = 1024, WR = W = 1024

with x[j] = 0 for j < 0 (j counted from the arm point). The bounds
``|re|, |im|, e <= 2^23`` give ``|P| <= W * 2^23`` and R <= WR * 2^23: P
at most 2^29 and R at most 2^30 in the coarse configuration, both at
most 2^33 in the fine one; ACC_W = 35 holds all of them exactly. The accumulators add the twelve products in the order
of the slot table with wrap-around 35-bit arithmetic; only the value in
cycle 18 is defined, and it is exact.

Scaling
-------

.. code-block:: text

   coarse:  Ps = P                     (fits 31 bits, sign-extended to 32)
            R_scaled = R               (at most 2^30, 31 bits)
   fine:    Ps = P >>> FINE_SHIFT      (FINE_SHIFT = 3, at most 2^30, fits 32)
            R_scaled = R >> FINE_SHIFT (at most 2^30, 31 bits)

The fine shift drops three LSBs of sums of 1024 products, far below
any decision margin.

Threshold and compare
---------------------

Latched on the arm pulse: ``thresh = thresh_i`` (8 bits), then

.. code-block:: text

   thK = (thresh * K_Q) >> 8           K_Q = 1686 = round(K * 2^10)
                                       thK <= 1679, 11 bits, value thK/2^10

K = prod over i = 0..15 of sqrt(1 + 2^(-2i)) = 1.6467602..., the gain
of the 16-iteration CORDIC; folding it into the threshold lets the
compare use the CORDIC magnitude, which is K|P|, directly.

Each frame forms thR = thK * R_scaled with three products of the
12x12 multiplier. R_scaled is cut into 11-bit chunks, zero-extended to
12 bits signed (thK likewise):

.. code-block:: text

   Rc0 = R_scaled[10:0]   Rc1 = R_scaled[21:11]   Rc2 = R_scaled[30:22]
   TH  = thK*Rc2                          (load, cycle 15)
   TH  = (TH << 11) + thK*Rc1             (cycle 16)
   TH  = (TH << 11) + thK*Rc0             (cycle 17)
   thR = TH                               exact, < 2^41

With mag(n) the CORDIC magnitude of Ps(n) (below), the compare is

.. code-block:: text

   cmp(n) = ((mag(n) << CMP_SHIFT) > thR(n))  and  (R_scaled(n) >= r_min)
            and  (n - t0 >= WR)

   CMP_SHIFT = 11 coarse, 10 fine

strict, exact integer arithmetic, no divider. In the coarse
configuration R spans both halves of P's 128 samples, so the ideal
metric of a pure repetition is ``|P| = R/2``; the extra bit of the shift
is that halving, ``K|P| > thK * R / 2``, and thresh_i keeps one meaning
in both configurations: a fraction of the ideal metric, 1.0 on a clean
repetition. All-zero input gives mag = 0, thR = 0 and R = 0, so cmp is
false. The last term holds the compare off until the energy window
has filled since the last restart t0: a sum of a few terms has a
meaningless ratio (one term gives ``|x[k-L]| / |x[k]|``), and after a
restart its lagged samples are real data, so without it noise would
cross at once.

Why the coarse R covers both halves: with R over the newer half only,
a burst that ends in quiet leaves the lagged half full and the newer
half empty, so ``|P|/R`` grows with the burst's level (about
``A / (64 sigma)`` at its falling edge for an impulse of amplitude A in
noise of rms sigma), and a decaying ringing ``x[k] = a^k e^(j w k)``
gives ``|P|/R = a^-64 > 1`` at any SNR. Over both halves either edge of
a burst gives a small ratio, and the ringing gives ``1 / cosh(64 / tau)``
for a decay constant tau: below 0.5 (thresh_i = 128) for tau below
48.6 samples. The same four R products serve: the leaving operand is C,
which the table reads anyway.

CORDIC
------

One serial CORDIC, 16 iterations (CORDIC_ITERS), inputs x_in, y_in
signed 32 bits. Registers x, y are CORD_W = 38 bits, z is ZW = 20 bits
(a full circle is 2^20, arithmetic mod 2^20). The angle table holds
ATAN[i] = round(2^20 * atan(2^-i) / (2*pi)) for i = 0..15:

.. code-block:: text

   131072  77376  40884  20753  10417  5213  2607  1304
      652    326    163     81     41    20    10     5

Vectoring (drive y to 0, z collects the angle of (x_in, y_in)):

.. code-block:: text

   x = x_in << 4 ; y = y_in << 4                     (CGUARD = 4)
   if x < 0:  x = -x ; y = -y ; z = 2^19             (pre-rotation by pi)
   else:      z = 0
   for i in 0..15:
       if y >= 0:  x, y, z = x + (y >>> i), y - (x >>> i), z + ATAN[i]
       else:       x, y, z = x - (y >>> i), y + (x >>> i), z - ATAN[i]
   mag   = x >>> 4                                   (COUT_W = 34 bits)
   yres  = y >>> 4
   angle = ((z + 8) mod 2^20) >> 4                   (16 bits, 2^16 per circle)

Rotation (rotate (x_in, y_in) by angle a, 16 bits):

.. code-block:: text

   x = x_in << 4 ; y = y_in << 4 ; z = a << 4        (mod 2^20)
   if z in [2^18, 3*2^18):  x = -x ; y = -y ; z = z + 2^19 (mod 2^20)
   for i in 0..15:                                   (z read as signed)
       if z >= 0:  x, y, z = x - (y >>> i), y + (x >>> i), z - ATAN[i]
       else:       x, y, z = x + (y >>> i), y - (x >>> i), z + ATAN[i]
   xo = x >>> 4 ; yo = y >>> 4                       (the vector times K)
   zres = ((z + 8) mod 2^20) >> 4

The pre-rotation maps every input into the convergence range of the
iterations (about +-99.9 degrees), so both modes are correct in all four
quadrants and on both sides of +-pi; the angle wraps for free. 38 bits
hold K * sqrt(2) * 2^31 * 2^4 for any 32-bit input, so no input
overflows. The pre-rotation and iteration 0 happen in the load clock
and iterations 1 to 15 in the next fifteen clocks: a request in clock k
is answered in clock k+16, and a new request may come in that clock.

Error bounds, checked by the model against double precision, with
``|v| = sqrt(x_in^2 + y_in^2)``:

* vectoring angle within 1.5 LSB of 2^16 * atan2(y_in, x_in) / (2*pi)
  for ``|v|`` >= 2^14, and within 8 LSB for ``|v|`` >= 2^10;
* vectoring magnitude within K * ``|v|`` * 2^-14 + 2 of K * ``|v|``;
* rotation output within K * ``|v|`` * 2^-13 + 2 of the exact rotated
  vector times K.

Small vectors lose angle resolution to the guard bits; the energy
floor r_min keeps the decisions away from them.

Offset estimate
---------------

At the fine maximum the detector holds Ps_f = (xf, yf), the scaled fine
sum, and the coarse angle thc (the vectoring angle at the coarse
maximum). Then:

.. code-block:: text

   rot   = (-(8 * thc)) mod 2^16          one constant rotation, -8*thc
   (xr, yr) = rotation(xf, yf, rot)        keep the low 32 bits: |K*Ps_f| < 2^31
   thr   = vectoring(xr, yr).angle         fine residual, signed 16 bits
   cfo   = 8 * thc + thr                   thc, thr read as signed 16 bits

cfo is signed 20 bits in units of 2^-25 cycles per sample: thc is the
phase advance over 64 samples (2^-16 circle per LSB, so 8 * thc is the
same phase per sample in 2^-25 units), thr the residual over 512
samples. The coarse range is +-4 subcarrier spacings (a spacing is
1/512 cycles per sample, 2^16 LSB of cfo). The rotation removes the
coarse estimate from the fine sum first, so a fine angle near +-pi (an
offset near half a spacing) leaves a small residual and the sum is
right.

Index arithmetic
----------------

The accepted-sample index is IDX_W = 16 bits and wraps. The ring
address of sample n is n mod 4096. Every comparison the block makes on
indices is a difference of two indices less than 2^15 apart, or is kept
by a saturating counter or a one-shot flag, so none fails however long
the block runs.

Bit-true arithmetic
===================

Every value the block computes is defined here; the reference model is
written from this page and the RTL matches it bit for bit. Integers are
two's complement, ``>>>`` is an arithmetic (floor) right shift, ``/``
an exact rational quotient, ``floor`` the largest integer not above.

Reference entries (load port)
-----------------------------

A load transfer carries bin k and C_R,k = a + jb, a and b signed 16
bits. The block stores the reciprocal

.. code-block:: text

   R_k = conj(C_R,k) / |C_R,k|^2 = (a - jb) / N ,   N = a^2 + b^2

as two 14-bit quotients and an exponent:

.. code-block:: text

   N    = a*a + b*b                        1 .. 2^31, 32 bits unsigned
   p    = floor(log2 N)                     leading one of N, 0 .. 31
   f    = p >> 1                            entry exponent, 0 .. 15
   q_i  = floor( a * 2^(12+f) / N + 1/2 )   -4096 .. 4096, 14 bits signed
   q_q  = floor(-b * 2^(12+f) / N + 1/2 )   -4096 .. 4096

   R_k  ~  (q_i + j q_q) * 2^-(12+f)

Rounding is to nearest, ties upward (the ``+ 1/2`` inside the floor).
The two squares are taken on the block's multipliers (section
*Schedule*); the rest is the divider.

Why these widths. ``|a|, |b| <= sqrt(N)`` and ``2^f <= sqrt(N)``, so
``|a| 2^(12+f) / N <= 2^12``: every quotient lies in [-4096, 4096] and fits
14 bits signed. The larger of the two exact quotients is at least
2^(12+f) / sqrt(2N) > 2^(10.5), so the quotient keeps at least 11.5
significant bits whatever the reference's magnitude: the exponent f
moves the scale in steps of 2 in N (one octave of ``|C_R|``), which is the
leading-one normalization of the denominator. The rounding error of a
quotient is at most 1/2, a relative error of R below 2^-11 (-66 dB),
rms about -77 dB: far below the estimation noise at any SNR of interest
(section *Targets*). ±4096 (R = ±1 or ±j times 2^-f) is reached
exactly by entries with one component zero and the other a power of
two.

The divider computes the same numbers from normalized operands. With
D = N << (31 - p) (top bit set, 2^31 <= D < 2^32) and, for each
component c in {``|a|``, ``|b|``}, the numerator X = c << (31 - ((p + 1) >> 1))
(X <= D, 32 bits):

.. code-block:: text

   t   = floor(X * 2^13 / D)         0 .. 8192, 14 bits: 14 quotient bits
   nz  = (X * 2^13 mod D) != 0       remainder not zero

   q   = (t + 1) >> 1                for a >= 0 (q_i), for b < 0 (q_q)
   q   = (-t - nz + 1) >>> 1         for a < 0 (q_i), for b >= 0 (q_q)

since X / D = c 2^f / N, so t = floor(2 c 2^(12+f) / N) and the two
lines are floor(y + 1/2) for y = ±c 2^(12+f) / N. (q_q takes the sign
of -b.) t and nz come from 14 iterations of radix-2 non-restoring
division on a 34-bit partial remainder r:

.. code-block:: text

   r = X - D ;  bit 13 = (r >= 0)
   for j = 12 down to 0:
       r = (r >= 0) ? 2r - D : 2r + D ;  bit j = (r >= 0)
   if r < 0: r = r + D                   (final correction)
   t = bits 13 .. 0 ;  nz = (r != 0)

Every partial remainder lies in [-D, D). The quotient bits equal
those of restoring division; no quotient digit is ever corrected
after the fact.

Why radix 2. The divider runs only at load time (two quotients per
loaded bin, never in a frame's path), so its speed sets only the table
load time: 14 clocks a quotient, 35 clocks a bin, 17,920 clocks
(224 us) for the whole table (section *Schedule*), against seconds or
more between reference changes. Radix 4 would halve the 28 iteration
clocks but needs the multiples D, 2D and 3D and a three-way compare
(or an SRT digit-selection table and a redundant remainder) in one
clock; radix 2 is one 34-bit adder-subtractor and a sign test, the
smallest and the shortest path.

Zero entries. a = b = 0 marks an unused bin: no division, the entry
holds the zero code (below), R_k = 0, the bin is masked. No value
reaches the divider with N = 0.

The table half of a RAM word
----------------------------

Bin k's table entry is 32 bits, ``ce_pkg::ce_ent_t``:

=========  =====  ==========================================
bits       field  meaning
=========  =====  ==========================================
13 .. 0    qi     q_i, signed
27 .. 14   qq     q_q, signed
31 .. 28   f      entry exponent f, 0 .. 15
=========  =====  ==========================================

=====================  =============================  ====================
code                   fields                         meaning
=====================  =============================  ====================
active                 (qi, qq) != (0, 0)             a loaded value, R_k
zero                   qi = qq = 0, f = 0             loaded as 0: unused
unloaded               qi = qq = 0, f = 15            not loaded since the
                                                      last clear
=====================  =============================  ====================

An active entry always has a non-zero quotient (the larger exceeds
2^10.5), so the three codes never collide. Any other pattern with
qi = qq = 0 is treated as unloaded (it never occurs: the table is swept
after reset).

Table status
------------

* ``tbl_count_o``: bins whose entry went from unloaded to loaded (zero
  or active) since the last clear; a bin loaded again does not count
  twice. ``tbl_complete_o`` = (count = 512).
* fmin: the smallest f of the active entries written since the last
  clear, 15 if none. It is the table's common exponent: a bin's
  estimate is scaled by 2^-(f - fmin) against the table's largest
  reciprocals, so a reference of constant magnitude (every f equal)
  loses nothing, and a table with ``|C_R|`` spread over several octaves
  loses only on its largest references.

A clear (and reset) sets count = 0 and fmin = 15 and writes the
unloaded code into every entry (the sweep, section *Schedule*).

Estimate window
---------------

Window exponents: E0 of reference window 0 (kept from its first
value), E1 of reference window 1, each 0 .. 18. Bin values X0 (from the
copy buffer) and X1 (from the stream), components within
[-23172, 23172] (the framer's bound).

.. code-block:: text

   Ec   = max(E0, E1)                                common exponent
   nrm(u, 0) = u ;  nrm(u, s) = (u + 2^(s-1)) >>> s  for s >= 1 (each component)
   X0a  = nrm(X0, Ec - E0) ;  X1a = nrm(X1, Ec - E1)
   C_O  = X0a + X1a                                 17 bits per component
   D    = X1a - X0a                                 17 bits per component

With one reference window only (section *Errors*), X its values and E
its exponent: Ec = E, X0a = X1a = X, so C_O = 2X and D = 0.

The entry of bin k, read in the same access as X0,k: ``(qi, qq, f)``;
``mask`` = 1 unless the code is active (and also for a bin read while
the sweep has not reached it, section *Schedule*). With s = f - fmin
(0 .. 15; 0 for a masked bin):

.. code-block:: text

   P.re = C_O.re * qi - C_O.im * qq                 32 bits signed
   P.im = C_O.re * qq + C_O.im * qi
   sh   = 14 + s                                    14 .. 29
   Ĥ.re = (P.re + 2^(sh-1)) >>> sh                  16 bits (out_i_o)
   Ĥ.im = (P.im + 2^(sh-1)) >>> sh                  16 bits (out_q_o)
   E_H  = Ec + 1 - fmin                             -14 .. 19 (out_exp_o)

A masked bin has qi = qq = 0, hence Ĥ = 0. Then

.. code-block:: text

   Ĥ * 2^E_H  =  P 2^(Ec - 13 - f)  ~  (C_O 2^Ec / 2) * R_k  =  mean of the two copies / C_R,k

No overflow, proved: ``|C_O| <= 46344 sqrt(2) < 65541`` and
``|qi + j qq| <= 4096 + 0.71`` (the exact reciprocal scaled by 2^(12+f) has
magnitude at most 4096, each component rounds by at most 1/2), so each
component of P is below 2^28.01 in magnitude and ``|Ĥ.re|, |Ĥ.im| <=
16389`` (``ce_pkg::H_BOUND``) at any input and any table, whatever s.
The fixed shift gives up one bit of the 16-bit field against a
data-dependent exponent; a bin of the strongest reference and of a
full-scale window still carries 14 significant bits, and no second
pass over the window is needed, so the estimate leaves at the
stream's rate.

The exponent is the window's: the estimate window's 512 values share
E_H, like the framer's block exponent.

Quality sums
------------

Over the active (unmasked) bins of a two-copy estimate, in the same
clock as the estimate:

.. code-block:: text

   n    = number of active bins                      0 .. 512
   SX   = sum (X1a.re * X0a.re + X1a.im * X0a.im)    signed, 42 bits
   SN   = sum (D.re^2 + D.im^2)                      unsigned, 42 bits

exact integer sums (products below 2^31 and 2^32 in magnitude, 512 terms). With
X0 = S + N0 and X1 = S + N1 (the same signal, independent noise of
power sigma^2 per bin), ``E[Re(X1 X0*)] = |S|^2`` and ``E|D|^2 = 2 sigma^2``:

.. code-block:: text

   signal per bin  = SX / n              (|S|^2)
   noise per bin   = SN / (2n)           (sigma^2)
   SNR             = 2 SX / SN

all in units of the aligned mantissas squared; a level adds
Ec * 20 log10(2) dB for the exponent.

The framer's share of D
-----------------------

Besides the noise, D holds what the framer does differently to the two
copies. Its rotator rounds the phase to one of 512 steps a cycle,
``k = ((phi + 2^15) >> 16) mod 512`` with phi in 2^-25 cycles
(fft_framer, section *Bit-true arithmetic*). Copy 1 lies 512 samples
after copy 0, so its phase is copy 0's less ``512 cfo``, that is
``cfo / 128`` steps on; only the fraction of a step matters:

.. code-block:: text

   f = cfo mod 128                 0 .. 127, the low 7 bits of cfo
   u = f / 128                     the step fraction between the copies

Sample by sample, copy 1's rounding error is copy 0's with the phase
moved by u steps: the two differ by -u steps where no rounding
boundary lies between the two phases and by 1 - u steps where one
does, in the fractions 1 - u and u of the samples while the phase
sweeps the steps evenly. The mean square difference is u (1 - u)
steps^2, step = 2 pi / 512. The error term of D, the signal times j
times that difference, spreads evenly over the 512 bins while the
signal fills the 400 bins of element C (+-1 .. +-200, the receive
chain's reference), so SN sums 400/512 of it:

.. code-block:: text

   E[SN] = 2 n sigma^2 + c(u) SX
   c(u)  = (400/512) (2 pi/512)^2 u (1 - u)  =  1.177e-4 u (1 - u)       0 .. 2.94e-5

With ``h = f (128 - f) = 16384 u (1 - u)``, 0 .. 4096, this is
``c = 7.18e-9 h``; the block takes 2^-27 = 7.45e-9 (3.8 % more, a
shift; at the largest share the excess is 1.1e-6 of SX, 0.03 dB at
41 dB), with h of the frame's offset (below, near a whole spacing
from a table):

.. code-block:: text

   t    = SX >> 14                                0 .. 2^27 - 1 for SX > 0
   SN_c = max(0, SN - ((t * h) >> 13))            if SX > 0
   SN_c = SN                                      otherwise

and uses SN_c wherever the noise enters the outputs below. Uncorrected,
the share reads the estimate up to about 1 dB low at 41 dB; a constant in
its place cannot fit every offset (it spans a factor of ten between
frames, section *Targets*). With no offset taken (no pulse since
reset, or ``cfo_valid_i`` low at the pulse) h = 0 and nothing is
subtracted.

Near a whole spacing the phase sweeps less than three rotator steps in
a window, and the rounding errors of the two copies no longer mix: for
an offset within 32 cfo LSB of a whole spacing they differ by the same
u steps in every sample (a common phase between the copies, all of it
inside the signal's bins), and further out in long runs that depend on
where the window starts. There u (1 - u) does not describe the share,
and h, up to 6,274, comes from a table of the share computed from the
rotator's own rounding:

.. code-block:: text

   m = cfo mod 2^16, taken in -32768 .. 32767      the offset's fraction of a spacing
   h = HW[|m| >> 2]                                if |m| < 352 (0.0054 spacings)
     = f (128 - f)                                 otherwise

HW[i] is c(m) of the definition below, halfway between its largest and
its smallest value over m = 4i .. 4i + 3, times 2^27, rounded: the
share of D over the active bins for a signal flat over element C's
bins, with copy 0 starting at sample d0 = -1032, that is -(1024 + b)
for fft_framer's default back-off b = 8 (fft_framer, section
*Bit-true arithmetic*, derotation phase):

.. code-block:: text

   e(d) = (((-m d + 2^15) mod 2^16) - 2^15) / 2^16             rounding error of sample d, steps
   g(n) = exp(j 2 pi (e(d0 + 512 + n) - e(d0 + n)) / 512) - 1   n = 0 .. 511
   G_q  = (1/512) sum_n g(n) exp(-j 2 pi q n / 512)
   c(m) = (1/400) sum over k and l in A of |G_((k - l) mod 512)|^2      A = element C's bins

.. code-block:: text

   HW[ 0..10]      6    40   114   228   381   573   805  1076  2304  4227  5405
   HW[11..21]   6043  6274  6195  5887  5412  4825  4367  4075  3929  3914  4011
   HW[22..32]   4214  4524  4402  3916  3368  2806  2219  1618   996   363   220
   HW[33..43]    767  1256  1716  2105  2459  2781  3089  3644  4238  4695  5012
   HW[44..54]   5201  5270  5241  5110  4917  4746  4600  4479  4378  4306  4263
   HW[55..65]   4219  3924  3535  3090  2587  2075  1547   925   350   212   766
   HW[66..76]   1302  1756  2195  2577  2944  3314  3772  4233  4576  4830  5004
   HW[77..87]   5099  5111  5027  4918  4805  4700  4581  4470  4359  4248  4099

The listed values are the table (HW[37] lies 1.5e-4 of a unit from a
rounding tie, so another way of computing c may round it otherwise).
c(-m) equals c(m) within 1.5e-7, and for m under 32 it is
(2 pi/512)^2 (m/128)^2, the common phase. Within each cell of four m
the table stays within 6.6e-6 of c (largest on the rise at m = 32 .. 35,
where the runs begin); a back-off of 0 or 16 instead of 8 moves c by
1.2e-6 at most, one of 64 by 8.4e-6. Away from whole spacings
f (128 - f) is c's limit for a phase that sweeps the steps evenly; the
largest departures left lie in narrow bands near other simple fractions
of a spacing, up to 1.4e-5 of SX within 40 cfo LSB of half a spacing
(section *Targets*).

Which offset. The block takes the frame's offset from the framer's own
inputs, as the framer does: at a pulse (``sym_start_i`` high with
``enable_i`` high) the offset is ``cfo_i`` if ``cfo_valid_i`` is high,
else 0. A reference window 0 takes h of the latest pulse when it opens
(0 if there was none since reset), and a two-copy estimate uses the h
of its reference window 0. That is the pulse that framed both copies:
a later pulse abandons the framer's reference window 1 unless that
window has begun to unload, and it can begin only after reference
window 0 has opened here (its 512 values have left the framer by then
but for the few in flight). The clocks are in section *Schedule*.

What the correction leaves out, each measured in section *Targets*:
offsets whose phase step per sample is close to a simple fraction of a
table step (the errors then do not sweep the steps evenly within a
window), the framer's transform rounding, and the input's own
impairments (the ADC's rounding and clipping), which differ between the
copies like noise.

Leading-one log converter
-------------------------

For an integer x >= 1 (42 bits):

.. code-block:: text

   p     = floor(log2 x)                                  0 .. 41
   m     = floor(x * 2^(6 - p)) mod 64                    6 bits below the leading one
                                                          (zeros below bit 0 for p < 6)
   LG(x) = DBP[p] + DBM[m]                                ~ 160 log10(x), 1/16 dB
   DBP[p] = round(160 log10(2) p)                         p = 0 .. 41
   DBM[m] = round(80 (log10(1 + m/64) + log10(1 + (m+1)/64)))   m = 0 .. 63

DBM takes the midpoint, in dB, of the mantissas that share m. Tables
(``ce_pkg``, constant functions; no entry lies within 0.005 of a
rounding tie, so double precision gives them everywhere):

.. code-block:: text

   DBP  0    48   96   144  193  241  289  337  385  433  482  530  578  626
        674  722  771  819  867  915  963  1011 1060 1108 1156 1204 1252 1300
        1349 1397 1445 1493 1541 1589 1638 1686 1734 1782 1830 1878 1927 1975
   DBM  1  2  3  4  5  6  7  8  9  10 11 11 12 13 14 15 16 17 18 18 19 20 21 22
        23 23 24 25 26 26 27 28 29 29 30 31 31 32 33 33 34 35 35 36 37 37 38 39
        39 40 40 41 42 42 43 43 44 45 45 46 46 47 47 48

``|LG(x)/16 - 10 log10(x)| <= 0.090`` dB for every x >= 1 (the largest
error over every cell edge of the 42 x 64 cells; within a cell the
table value is constant and the true value monotone). LG is
monotone non-decreasing. DBP[2e] = round(320 log10(2) e) is the level
of an exponent e.

Quality outputs
---------------

Signed 13 bits, 1/16 dB, levels in dB re one unit of the framer's bin
(the mantissa times 2^E) squared, per active bin:

.. code-block:: text

   q_signal = LG(SX) - LG(n) + DBP[2 Ec]            if n > 0 and SX > 0, else -4096
   q_noise  = LG(SN_c) - LG(n) - 48 + DBP[2 Ec]     if n > 0 and SN_c > 0, else -4096
   q_snr    = LG(SX) - LG(SN_c) + 48                if n > 0, SX > 0 and SN_c > 0
            = +4095                                 if n > 0, SX > 0 and SN_c = 0
            = -4096                                 otherwise
   q_bins   = n

(48 = round(160 log10 2): the factor 2 of SN = 2 n sigma^2.)
The converter takes SX in the clock after the last sum, n in the
next and SN_c in the one after (section *Schedule*). Every
value lies inside the 13-bit range (the largest, q_signal, is at most
2023 + 1734 < 4095). The quality is computed for two-copy estimates
only; a single-reference estimate has no D and leaves the quality
outputs and ``q_valid_o`` untouched.

The error of q_snr against 10 log10(2 SX / SN_c) is at most 0.18 dB
(two conversions). Its statistical spread over 400 active bins and its
bias from the framer's own rounding are in section *Targets*.

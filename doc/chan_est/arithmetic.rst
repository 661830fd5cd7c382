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

The framer's own errors that differ between the two copies enter D
like noise, with a power proportional to the signal: its rotator
steps the phase in 512 steps a cycle and the two copies, 512 samples
apart, meet the steps at different fractions (a uniform phase error
of +-pi/512: ``(pi/512)^2 / 3 = 1.25e-5`` of the power per copy, spread
over 512 bins against a signal in 400, twice in D: 1.96e-5 of
``|S|^2`` per bin on average over offsets), and its transform rounding
adds about 0.3e-5 at the model's levels. So ``E[SN] = 2 n sigma^2 +
c SX`` with c near 2.3e-5, which alone puts the SNR estimate 0.6 dB
low at 40 dB. The block subtracts that part, with c = 2^-15
(3.05e-5, a power of two near the analysis; the first joint runs
measured the uncorrected estimate 0.79 dB low on average at 40 dB and
0.27 dB at 35 dB, which is c = 3.2e-5; the share varies with the offset,
section *Targets*):

.. code-block:: text

   SN_c = max(0, SN - (SX >> 15))     if SX > 0
   SN_c = SN                          otherwise

and uses SN_c wherever the noise enters the outputs below.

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
The converter takes SX in the clock after the last sum, SN_c in the
next and n in the one after (section *Schedule*). Every
value lies inside the 13-bit range (the largest, q_signal, is at most
2023 + 1734 < 4095). The quality is computed for two-copy estimates
only; a single-reference estimate has no D and leaves the quality
outputs and ``q_valid_o`` untouched.

The error of q_snr against 10 log10(2 SX / SN_c) is at most 0.18 dB
(two conversions). Its statistical spread over 400 active bins and its
bias from the framer's own rounding are in section *Targets*.

Bit-true arithmetic
===================

Every value the block computes is defined here; the reference model is
written from this page and the RTL matches it bit for bit. Integers are
two's complement, ``>>>`` is an arithmetic (floor) right shift, ``mod``
the non-negative remainder.

Samples and indices
-------------------

x[n] = I[n] + jQ[n], signed 12 bits. The index n is the framer's own
accepted-sample index (16 bits, wraps). For the arithmetic below a
framed sample is named by its *distance from the boundary*
d = n - B, the true signed distance taken from the window geometry
(section *Windows*), never from wrapped indices: sample m (0 .. 511) of
a window with start offset o has d = o + m, where

==============  ========================================
window          o = start - B
==============  ========================================
reference 0     -1024 - b
reference 1     -512 - b
payload k       cp_len - b + (k - 1)(512 + cp_len)
==============  ========================================

with b = min(cp_backoff, cp_len) the back-off of section *Windows*.

Derotation phase
----------------

cfo is the signed 20-bit estimate latched at the pulse (0 if
``cfo_valid_i`` was low), in 2^-25 cycles per sample. The phase of a
framed sample, in 2^-25 cycles:

.. code-block:: text

   phi(d) = (-cfo * d) mod 2^25

exactly, for every d however far the payload runs (only d mod 2^25
matters). The reference index is B: sample B would be rotated by zero,
and the phase is continuous across windows, cyclic prefixes and
dropped windows, because it depends on d alone.

The RTL does not multiply: at the pulse it forms the start phase of
the first window (``cfo * (1024 + b)``, ``cfo * (512 + b)`` or
``-cfo * (cp_len - b)``) and the window steps ``cfo * 512`` and
``cfo * (512 + cp_len)`` (shift-and-add of a constant), keeps the start
phase of the next window in sequence (advanced also past a dropped
window), and steps ``phi -= cfo`` (mod 2^25) from one sample of a
window to the next. All of this is exact modular arithmetic, equal to
the closed form above.

Twiddle and rotation table
--------------------------

One quarter-wave table, a constant function of ``ff_pkg`` evaluated at
elaboration:

.. code-block:: text

   QS[m] = round(2^14 * sin(2*pi*m/512))     m = 0 .. 128, signed 16 bits

(no value lies within 0.0004 of a rounding tie, so double precision
gives the same table everywhere; QS[0] = 0, QS[128] = 16384). For
k = 0 .. 511, with q = k >> 7 and r = k mod 128:

==  ==================  ==================
q   C_k                 S_k
==  ==================  ==================
0   QS[128 - r]         QS[r]
1   -QS[r]              QS[128 - r]
2   -QS[128 - r]        -QS[r]
3   QS[r]               -QS[128 - r]
==  ==================  ==================

so C_k = round(2^14 cos(2 pi k/512)) and S_k = round(2^14 sin(2 pi k/512))
exactly. First entries of QS: 0, 201, 402, 603, 804, 1005, 1205, 1406;
last: 16340, 16353, 16364, 16373, 16379, 16383, 16384 (m = 122 .. 128).
``ff_pkg::ff_coef(k)`` returns ``{C_k, S_k}``; the derotator and the
twiddle ROM use it for k = 0 .. 511 and k = 0 .. 255.

Rotator
-------

.. code-block:: text

   k   = ((phi + 2^15) >> 16) mod 512          nearest of 512 steps a cycle
   y.I = (I*C_k - Q*S_k + 2^10) >>> 11          signed 16 bits (DATA_W)
   y.Q = (I*S_k + Q*C_k + 2^10) >>> 11

y = x e^{j 2 pi phi / 2^25} times 8, within the error below: three
fraction bits below the ADC LSB. ``|x| <= 2048 sqrt(2)``, so
``|y.I|, |y.Q| <= 23171``.

Why a table and not a CORDIC: the table is the FFT's own twiddle
function (no second constant set), the rotation is four 12 x 16
products in one pipeline stage and the latency is fixed at 4 clocks. A
pipelined CORDIC of 16 stages would need about 16 x 3 adders of 18 to
25 bits and its gain K compensated by another multiplication. The
price is phase resolution: the phase is rounded to 2 pi/512, an error
of at most pi/512 = 0.0061 rad (0.35 degrees), uniform, rms 0.0035 rad,
and it does not accumulate because phi is exact. Error bound, checked
by the model against double precision:

.. code-block:: text

   | y - 8 x e^{j 2 pi phi/2^25} |  <=  0.0062 * |8x| + 1.0

that is an error vector 49 dB (rms) below the signal: 19 dB below the
noise of a 30 dB SNR input, negligible for QPSK. The output SQNR
targets below are against the transform of this derotated y, so the
rotator's error is not counted there.

Inverse
-------

With ``inverse`` set in a window's meta the engine swaps I and Q of
every value it loads and of every value it unloads. Since
swap(v) = j conj(v), swap(DFT(swap(y))) = sum_n y(n) e^{+j 2 pi nk/512}:
the inverse DFT without the 1/512.

Transform: radix-2 decimation in frequency, in place
----------------------------------------------------

The buffer holds v[x], x = 0 .. 511, loaded in natural order
(v[n] = y[n], swapped if inverse). For stage s = 0 .. 8 with h = 256 >> s,
butterfly j = 0 .. 255:

.. code-block:: text

   g = j >> (8 - s) ;  p = j mod h
   a = 2h*g + p ;  b = a + h ;  e = p << s          (twiddle index 0 .. 255)
   A = nrm(v[a], sh_s) ;  B = nrm(v[b], sh_s)      (each component)
   sum = A + B ;  d = A - B
   t.re = (d.re*C_e + d.im*S_e + 2^13) >>> 14     (d times W^e, W = e^{-j 2 pi/512})
   t.im = (d.im*C_e - d.re*S_e + 2^13) >>> 14
   v[a] = sum ;  v[b] = t

   nrm(u, 0) = u ;  nrm(u, sh) = (u + 2^(sh-1)) >>> sh   for sh = 1, 2

Butterflies of a stage run in order of j (section *Schedule*); the
order does not change the result.

Block floating point
--------------------

The *class* of a set of values is

.. code-block:: text

   cls = 2  if some component lies outside [-2^14, 2^14 - 1]
         1  else if some component lies outside [-2^13, 2^13 - 1]
         0  otherwise

sh_0 is the class of the 512 loaded values, sh_(s+1) the class of the
512 results of stage s. The block exponent is E = sh_0 + ... + sh_8,
0 .. 18, one per window.

No overflow, proved: every stored component lies in [-23172, 23172]
(below), so nrm brings any class-2 value into [-5793, 5793], a class-1
value u in [-2^14, 2^14 - 1] to ``(u + 1) >>> 1`` in [-2^13, 2^13], and a
class-0 value stays in [-2^13, 2^13 - 1]. Hence every component of A and B
lies in [-2^13, 2^13]. Then

* sum and d have components in [-2^14, 2^14]: 16 bits;
* ``|d| <= 2^14 sqrt(2)`` and ``|C_e + jS_e| <= 2^14 + 0.71``, so each
  of ``d.re*C_e + d.im*S_e`` and ``d.im*C_e - d.re*S_e`` is at most
  ``2^28 sqrt(2) (1 + 2^-14.5)`` < 2^29 in magnitude (30-bit signed
  sums of two 29-bit products) and t's components lie in
  [-23172, 23172];
* the loaded values lie in [-23171, 23171] (rotator bound).

So no value ever exceeds 16 bits signed, at any input. A one-bit rule
("shift by one when the top two bits are used") is not enough for
radix 2: the worst-case growth of a component through one butterfly is
2 sqrt(2) (d = A - B on the diagonal, rotated onto an axis), so after
a one-bit shift the bound still grows by sqrt(2) a stage. Inputs with
components up to 2^13 can give 19,776 in one component (8191 + 11585);
shifted by one that is 9,888, above 2^13, and two stages later the
bound is past 32,767. Two bits of shift are needed whenever a result
used bit 14.

Output
------

Bin k (0 .. 511) is ``v9[bitrev9(k)]``, the final buffer content at
the bit-reversed address (swapped if inverse), with exponent E:

.. code-block:: text

   out(k) * 2^E  ~  Y(k) = sum_n y(n) e^{-j 2 pi n k/512}    (forward)
                              sum_n y(n) e^{+j 2 pi n k/512}    (inverse)

in units of y (1/8 ADC LSB). out_i_o, out_q_o carry out(k) (16 bits,
within [-23172, 23172]); out_exp_o carries E.

Accuracy targets
----------------

SQNR of the output against a double-precision DFT of the same y
(that is, of the RTL's own derotated values), over a window:
``10 log10( sum |Y|^2 / sum |out 2^E - Y|^2 )``.

==================================================  =========  ============================
input                                               target     measured by
==================================================  =========  ============================
full scale: random QPSK OFDM, rms 12 dB below       >= 58 dB   ``make test-ff_top_sqnr``
full scale, clipped to 12 bits, random cfo          (each
                                                    window)
30 dB backed off: the same at rms 42 dB below       >= 50 dB   ``make test-ff_top_sqnr``
full scale                                          (each
                                                    window)
model alone, same two inputs, 100 windows each      same       ``make test-ff_model_self``
==================================================  =========  ============================

Why these figures: normalized inputs use 14 bits, each stage adds
rounding of about 0.3 LSB rms in t and in the shift, and the noise of
early stages grows with the transform's gain; an analysis of the
algorithm above gives about 63 dB at full scale. At 30 dB back-off the
first stages run with shift 0 on small values, so their rounding is
relatively larger: about 56 dB. The targets keep 5 and 6 dB of margin.

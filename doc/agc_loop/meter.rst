Energy meter and level
======================

The sample frame
----------------

Each accepted sample starts a frame of 8 clocks, counted from frame
cycle 0. The multiplier is the only shared resource and it is used in
cycles 1 and 2 only, so frames never compete for it at
``clks_per_sample >= 8``; at the shipped 16 clocks per sample it idles
14 clocks of 16.

======  ===============================  ==================================  =========================
cycle   agc_meter                        agc_mul                             agc_log / agc_ctrl
======  ===============================  ==================================  =========================
0       classify sample n, count it,     --                                  --
        load request {I, I}
1       load request {Q, Q}              computes I*I, registers it          --
2       E = I*I (first) or E + I*I       computes Q*Q, registers it          --
3       E = E + Q*Q: final at end of 3   --                                  --
4       meas_o (event only)              --                                  stage 1: leading one
5       --                               --                                  stage 2: tables, add
6       --                               --                                  decision (hold_i)
7       restart if gain_upd_o            --                                  outputs visible
======  ===============================  ==================================  =========================

"Request {a, b}" means that agc_meter's request register, loaded at the
end of the named cycle, drives the multiplier in the next one; the
product is registered by agc_mul and accumulated at the end of the
clock after that. The multiplier is requested only for counted samples
(below).

Classification of an accepted sample
------------------------------------

The meter keeps a *gate-lost* flag, reset to 0. At the end of a frame
cycle 0 it becomes 0 (that clock's own ``enable_i`` and ``hold_i`` count
for the sample classified in it); at the end of any other clock it
becomes 1 if ``enable_i`` is low or ``hold_i`` is high in that clock,
and holds otherwise. Sample n is classified in its frame cycle 0, in
this order:

1. ``KIND_BLANK`` if the blanking counter is above 0: the counter
   decrements, the window is cleared.
2. ``KIND_IDLE`` if the gate-lost flag is set or, in cycle 0 itself,
   ``enable_i`` is low or ``hold_i`` is high: the window is cleared.
   So a window never holds a sample whose frame, counted from the
   clock after the previous accepted sample's cycle 0 up to its own
   cycle 0, saw hold or a low enable.
3. ``KIND_COUNT`` otherwise: the sample is measured.

"The window is cleared" means the sample count c and the clip count k
become 0. Blanking counts every accepted sample, whatever ``enable_i``
and ``hold_i`` do. Reset clears it, so no blanking follows a reset,
also when the reset moved ``gain_o`` to ``gain_init``; a gain change or
a load loads ``blank_len``.

For a counted sample, with the values of c and k before it:

* first = (c == 0): its I*I product loads E instead of adding.
* win_end = (c + 1 == N): the window ends with this sample; c becomes 0,
  else c becomes c + 1.
* clip_over = full_scale and (k == clip_max); k becomes 0 on win_end,
  else k + 1 when full_scale and k <= clip_max: it saturates at
  clip_max + 1, so clip_over fires at most once per window.

If win_end or clip_over, the sample is an *event*: ``meas_o`` is valid
in its frame cycle 4 with both flags and E (36 bits). A clip_over event
that is not a win_end carries the partial sum, which agc_log converts
like any other; the controller does not use that level.

A restart (``restart_i``) loads the blanking counter with ``blank_len``
and clears the window at the end of its clock. It comes from a gain
change (frame cycle 7 of the deciding sample) or from a host load (any
clock). So after a change at sample n, samples n+1 to n+blank_len are
blanked and the next window starts with sample n+blank_len+1 at the
earliest.

A restart also abandons the sample in the pipeline, if any: its
remaining multiplier requests, accumulations and its event are
cancelled (the stage flags and the request register are cleared at the
end of the restart clock), and a sample whose frame cycle 0 is the
restart clock itself is neither measured nor counted toward the
blanking (the load of ``blank_len`` wins). A change restarts in frame
cycle 7, when no sample is in the pipeline and none can be in cycle 0,
so only a load ever abandons one. An event already passed to agc_log
(frame cycles 4 to 6) still leaves the converter; the controller
discards it (section *Interface*, "Host gain load").

Energy arithmetic
-----------------

For the N counted samples x[m] = (I[m], Q[m]) of a window,

.. code-block:: text

    E = sum over the window of I[m]^2 + Q[m]^2

exactly, in 36 bits: each square is at most 2048^2 = 2^22, a sample at
most 2^23, a window of 4,096 samples at most 2^35. The multiplier is a
signed 12 x 12 product in 24 bits; the square is never negative and the
accumulator adds its low 23 bits zero-extended. No truncation, no
rounding, no saturation is needed anywhere in the meter.

Level converter
---------------

agc_log turns E into the window's mean power in dB re 1 LSB^2, in
units of 1/16 dB:

.. code-block:: text

    level ~= 16 * 10 * log10(E / N)

Stage 1 (frame cycle 4, registered at its end), with k = win_log2:

* p = position of the most significant 1 of E (0 .. 35).
* zero = (E == 0) or (p < k). The mean power is below 1 LSB^2 there;
  the level is 0.
* otherwise o = p - k (0 .. 23) and j = (E >> (p - 4)) mod 16, the four
  bits below the leading one (p >= k >= 6, so they exist).

Stage 2 (frame cycle 5, registered at its end):

.. code-block:: text

    level = zero ? 0 : DB_EXP[o] + DB_MANT[j]

with the tables (``agc_pkg``)

.. code-block:: text

    DB_EXP[o]  = round(160 * log10(2) * o),                   o = 0 .. 23
    DB_MANT[j] = round(80 * (log10(1 + j/16) + log10(1 + (j+1)/16))),  j = 0 .. 15

DB_MANT takes the midpoint, in dB, of the interval of mantissas that
share j, which halves the truncation error.

======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
o       0     1     2     3     4     5     6     7     8     9     10    11
DB_EXP  0     48    96    144   193   241   289   337   385   433   482   530
o       12    13    14    15    16    17    18    19    20    21    22    23
DB_EXP  578   626   674   722   771   819   867   915   963   1011  1060  1108
======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

=======  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
j        0    1    2    3    4    5    6    7    8    9    10   11   12   13   14   15
DB_MANT  2    6    10   14   17   21   24   27   30   32   35   38   40   43   45   47
=======  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

Resolution and error bound:

* Resolution 1/16 dB (0.0625 dB) per LSB; the level runs 0 .. 1110
  (the largest, 69.4 dB, for every sample at -2048 on both rails; a
  full-scale complex tone of amplitude 2047 gives 1058 (66.1 dB; its
  power is 66.2 dB)).
* For E >= N, | level / 16 - 10 log10(E / N) | < 0.170 dB (2.71 LSB).
  Within one (o, j) cell the table value is constant and the true value
  monotone, so the bound is the largest error at the 2 x 16 x 24 cell
  edges: 0.1692 dB, at j = 0 (half the 0.263 dB width of that cell plus
  the tables' rounding). The model's self test checks it on every cell
  edge and on random E for every window size.
* The level is monotone non-decreasing in E.

There is no divider: the division by N is the constant subtraction of
k from the leading-one position.

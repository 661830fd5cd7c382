Configuration
=============

One configuration struct, ``ff_cfg_t`` in ``ff_pkg``; ``FF_CFG_DEFAULT``
is the shipped configuration. The tests build a second one, the same
with cp_len = 0, for back-to-back symbols (declared in the bench). The
widths of the datapath are package constants derived for this geometry
(section *Bit-true arithmetic*); a field may only move inside its legal
range; ``ff_framer`` (and so the top, which instantiates it) stops
elaboration with an error on a field outside it.

================  =======  ============  ===============================================
field             default  legal range   meaning
================  =======  ============  ===============================================
clks_per_sample   16       16 .. 255     minimum clocks between accepted strobes
cp_len            128      0 .. 495 - b  cyclic prefix of a payload symbol, samples;
                                         the same value as volley_sync's cp_len;
                                         cp_len + b <= CP_LEN_MAX = 495 (0 .. 487
                                         at the default back-off)
fft_len           512      512           transform size, element C's symbol length
ring_depth        2048     2048          lookback ring, samples (one macro)
drop_margin       16       16            samples of slack kept before the ring
                                         overwrites a window's first sample
cp_backoff        8        0 .. 16       samples every window starts before its nominal
                                         place, into the cyclic prefix; the back-off
                                         is b = min(cp_backoff, cp_len)
================  =======  ============  ===============================================

Why a back-off of 8: volley_sync's boundary is within 8 samples of
the truth (its timing target), and a late boundary without back-off
puts the next symbol's first samples into the window (section
*Windows*). Eight samples cover the whole late half of that target
and leave cp_len - 8 = 120 samples of the default prefix for the
channel's delay spread and an early boundary. Every sample of back-off
also costs one sample of ring margin (below), hence the limit of 16.

Why cp_len + b stops at 495: a pulse abandons every window of an
earlier pulse that has not begun to unload (section *Framing*), so
its reference 0 always finds a free buffer and is decided two clocks
after the pulse, in every state of the block. Its oldest sample is
then 1,536 + cp_len + b + w samples back (w = 1 if a sample was
presented in the pulse clock, else 0), and a window may start loading
only while that distance is at most ring_depth - drop_margin = 2,032.
So both references are kept in every state, for every pulse clock,
while

.. code-block:: text

   cp_len + b <= CP_LEN_MAX = ring_depth - drop_margin - 3 * fft_len - 1 = 495

Reference 1 has 512 samples more of margin and waits at most for one
unload (section *Framing*: 477 samples inside the deadline with a
ready consumer). The legal range is exactly this bound: a cp_len with
cp_len + min(cp_backoff, cp_len) > 495 stops elaboration, so no legal
configuration can silently lose a reference window.

==============  ==========================  ==============================
cp_backoff      b at the largest cp_len     legal cp_len
==============  ==========================  ==============================
0               0                           0 .. 495
8 (default)     8                           0 .. 487
16              16                          0 .. 479
==============  ==========================  ==============================

volley_sync allows cp_len up to 511; with the framer behind it the
shared cp_len ends at 495 - cp_backoff. With ``ref_windows_i`` = 1 or
0 the first window is reference 1 or payload 1, with 512 or more
samples of margin, but the configuration is checked against the worst
case. A stalled consumer can still cost reference 1 (a drop, flagged
and counted); section *Framing* says exactly when.

Run-time settings (``ref_windows_i``, ``sym_count_i``, ``inverse_i``,
``enable_i``) are ports, not fields, so one build covers every mode.

Package constants
-----------------

==============  ======  ===============================================================
name            value   meaning
==============  ======  ===============================================================
SAMPLE_W        12      I and Q width at the input
SMP_WORD_W      24      one sample in the ring, ``{Q, I}``
IDX_W           16      accepted-sample index (wraps)
RING_AW         11      ring sample address, log2(ring_depth)
RING_WORD_AW    10      macro word address (two samples a word)
CFO_W           20      offset estimate, 2^-25 cycles per sample
PH_W            25      phase accumulator, mod 2^25 = one cycle
TAB_AW          9       table index, 512 steps per circle
COEF_W          16      table coefficient, signed, 2^14 = 1.0
COEF_FRAC       14      fraction bits of a coefficient
QTAB_LEN        129     quarter-wave table entries, sin(2 pi m / 512), m = 0 .. 128
DEROT_SHIFT     11      right shift of the rotator's sums (keeps 3 fraction bits)
DEROT_LAT       4       clocks from rot_i to ld_o
DATA_W          16      I and Q of a buffer value and of the output
BUF_WORD_W      32      buffer word ``{Q, I}``
FFT_LOG2        9       stages
BANK_AW         8       bank row address (256 rows)
NORM_LIM        8192    2^13: bound on a normalized butterfly input component
SHIFT_MAX       2       largest per-stage shift
EXP_W           5       block exponent, 0 .. 18
BIN_W           9       bin index
CNT_W           8       saturating counters
BFLY_PERIOD     2       clocks per butterfly
BFLY_WR         7       write cycle of a butterfly, after its read in cycle 0
STAGE_CLKS      518     clocks from a stage's first read to the next stage's
XFORM_CLKS      4662    9 x STAGE_CLKS
CP_LEN_MAX      495     largest cp_len + b: ring_depth - drop_margin - 3 fft_len - 1
CP_BACKOFF_MAX  16      largest cp_backoff
ABANDON_MAX     2       most windows one pulse can abandon
==============  ======  ===============================================================

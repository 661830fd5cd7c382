Configuration
=============

One configuration struct, ``ff_cfg_t`` in ``ff_pkg``; ``FF_CFG_DEFAULT``
is the shipped configuration. The tests build a second one, the same
with cp_len = 0, for back-to-back symbols (declared in the bench). The
widths of the datapath are package constants derived for this geometry
(section *Bit-true arithmetic*); a field may only move inside its legal
range.

================  =======  ============  ===============================================
field             default  legal range   meaning
================  =======  ============  ===============================================
clks_per_sample   16       16 .. 255     minimum clocks between accepted strobes
cp_len            128      0 .. 496      cyclic prefix of a payload symbol, samples;
                                         the same value as volley_sync's cp_len
fft_len           512      512           transform size, element C's symbol length
ring_depth        2048     2048          lookback ring, samples (one macro)
drop_margin       16       16            samples of slack kept before the ring
                                         overwrites a window's first sample
================  =======  ============  ===============================================

Why cp_len stops at 496: at the pulse the oldest sample of reference
window 0 lies 1,536 + cp_len samples back, and a window may start
loading only while that distance is at most ring_depth - drop_margin =
2,032 (section *Framing*). The first ring read comes within 6 clocks of
the pulse, before the next sample can be accepted, so every cp_len up
to 496 frames both references. With ``ref_windows_i`` = 1 the limit
would be 1,008 and with 0 it would be unlimited, but the configuration
is checked against the worst case. volley_sync allows cp_len up to
511; a system with cp_len in 497 .. 511 loses reference window 0
(dropped, flagged, counted) and keeps everything else.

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
==============  ======  ===============================================================

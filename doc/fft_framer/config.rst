Configuration
=============

One configuration struct, ``ff_cfg_t`` in ``ff_pkg``; ``FF_CFG_DEFAULT``
is the shipped configuration. The tests build a second one, the same
with cp_len = 0, for back-to-back symbols (declared in the bench). The
widths of the datapath are package constants derived for this geometry
(section *Bit-true arithmetic*); a field may only move inside its legal
range; ``ff_framer`` stops elaboration with an error on a field outside
it.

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

Why cp_len stops at 496: at the pulse the oldest sample of reference
window 0 lies 1,536 + cp_len + b samples back, and a window may start
loading only while that distance is at most ring_depth - drop_margin =
2,032 (section *Framing*). Without back-off that gives cp_len <= 496;
the back-off takes b samples of it, and every sample written between
the pulse and reference 0's ``win_o`` takes one more, so both
references are kept while cp_len + b <= 496 - (samples written). How
far cp_len may go depends on what the pulse finds (16 clocks per
sample, consumer always ready):

==========================================  ===============  =======  ========  ===========  ===========
the pulse finds                             win_o within     samples  cp_len    both refs    both refs
                                            (clocks)         written  + b <=    cp_backoff   cp_backoff
                                                                                = 8          = 16
==========================================  ===============  =======  ========  ===========  ===========
framer idle, a buffer free, pulse in        3                0        496       0 .. 488     0 .. 480
cycle 1 (volley_sync's)
the same, pulse in cycle 15, or in cycle 0  3                1        495       0 .. 487     0 .. 479
of the next sample
a load in progress (a restart in LOAD)      560 + 3          36       460       0 .. 452     0 .. 444
both buffers holding windows (a pulse       4,662 + 514 + 4  324      172       0 .. 164     0 .. 156
during the previous pulse's backlog, or
shortly after its last window was loaded)
==========================================  ===============  =======  ========  ===========  ===========

(In every row the limit lies above cp_backoff, so b = cp_backoff
there; with cp_backoff = 0 the limits are those of the fourth column.)
The last row waits for the older buffer's transform and unload. So,
with the default back-off, both references are guaranteed for cp_len
0 .. 164 (0 .. 156 at cp_backoff = 16). Above it reference 0 may be
dropped (``drop_o``, counted), and above 496 - cp_backoff (488 by
default) it always is; reference 1 and the payload windows are kept
for every legal cp_len and cp_backoff (reference 1 has 512 samples more
of margin). With ``ref_windows_i`` = 1 each limit moves up by 512 and
with 0 there is none, but the configuration is checked against the
worst case. The legal range of cp_len stays 0 .. 496, the limit
without back-off. volley_sync allows cp_len up to 511; from
497 - cp_backoff (489 by default) to 511 the framer loses reference
window 0 (dropped, flagged, counted) and keeps everything else.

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

Configuration
=============

One configuration struct, ``agc_cfg_t`` in ``agc_pkg``, is the only
parameter of every module that needs one; ``AGC_CFG_DEFAULT`` is the
shipped configuration and the one the targets are stated for. The only
run-time setting is ``target_i``, latched at the enable edge. Widths are
package constants sized for the whole legal range, so no field changes
a width. The top level stops elaboration (``$error``) when a field is
outside its range or a constraint below fails (``agc_cfg_legal`` in the
package).

================  =======  ============  =====================================================
field             default  legal range   meaning
================  =======  ============  =====================================================
clks_per_sample   16       8 .. 255      minimum clocks between accepted strobes; the
                                         pipeline needs 8
win_log2          10       6 .. 12       energy window N = 2^win_log2 samples (64 .. 4,096)
blank_len         64       0 .. 4095     accepted samples ignored after every gain change
gain_min          0        0 .. 63       lowest gain code
gain_max          63       0 .. 63       highest gain code
gain_init         32       see below     gain code after reset
dead_band         24       0 .. 255      half-width D of the dead band, 1/16 dB units
                                         (24 = 1.5 dB)
hyst              8        0 .. 255      widening H of the dead band while settled_o is
                                         high, 1/16 dB units (8 = 0.5 dB)
attack_step       6        1 .. 15       codes down when the level is above the band
decay_step        2        1 .. 15       codes up when the level is below the band
clip_step         6        1 .. 15       codes down when a window's clipped samples
                                         exceed clip_max
clip_max          4        0 .. 4095     clipped samples a window may hold without an
                                         immediate step
================  =======  ============  =====================================================

Constraints between fields:

* ``gain_min <= gain_init <= gain_max``.
* ``attack_step >= decay_step`` (attack is the fast direction).
* For the targets of section *Control law* the defaults also satisfy
  the no-overshoot rule and the hysteresis rule (``hyst`` at least
  twice the measurement error) of that section, which involve the
  analog stage and the input and are not checked at elaboration.
* None joins ``dead_band`` and ``hyst``: their sum, at most 510, always
  fits the signed error of ERR_W bits.

Package constants
-----------------

==============  =====  ==============================================================
name            value  meaning
==============  =====  ==============================================================
SAMPLE_W        12     I and Q width
PROD_W          24     one signed 12 x 12 product
SQ_W            23     one square as accumulated (at most 2^22, unsigned)
ENERGY_W        36     energy sum: at most 2^12 samples of 2 * 2048^2 = 2^23
POS_W           6      leading-one position, 0 .. 35
OCT_W           5      octave index o, 0 .. 23
MANT_W          4      mantissa bits after the leading one (table of 16)
LVL_W           11     level, 1/16 dB per LSB, 0 .. 1110
LVL_MAX         1110   largest level (E = 2^(23 + win_log2))
ERR_W           12     signed level error, -2047 .. +1110
GAIN_W          6      gain code
CNT_W           12     window sample count, 0 .. N - 1
CLIP_CNT_W      13     clipped-sample count, 0 .. clip_max + 1
BLANK_W         12     blanking counter
OCT_N           24     entries of DB_EXP
MANT_N          16     entries of DB_MANT
==============  =====  ==============================================================

Configuration
=============

One configuration struct, ``agc_cfg_t`` in ``agc_pkg``, is the only
parameter of every module that needs one; ``AGC_CFG_DEFAULT`` is the
shipped configuration and the one the targets are stated for. The only
run-time settings are ``target_i``, latched at the enable edge, and the
host's loads. Widths are package constants sized for the whole legal
range, so no field changes a width. The top level stops elaboration
(``$error``) when a field is outside its range or a constraint below
fails (``agc_cfg_legal`` in the package).

================  =======  ==============  =====================================================
field             default  legal range     meaning
================  =======  ==============  =====================================================
clks_per_sample   16       8 .. 255        minimum clocks between accepted strobes; the
                                           pipeline needs 8
win_log2          10       6 .. 12         energy window N = 2^win_log2 samples (64 .. 4,096)
blank_len         64       0 .. 4095       accepted samples ignored after every gain change
                                           and every load (none after reset)
gain_min          0        0 .. 63         lowest gain code
gain_max          63       0 .. 63         highest gain code
gain_init         32       see below       gain code after reset
dead_band         36       0 .. 255        half-width D of the dead band, 1/16 dB units
                                           (36 = 2.25 dB)
hyst              32       0 .. 255        widening H of the dead band while settled_o is
                                           high, 1/16 dB units (32 = 2.0 dB)
attack_step       2        1 .. 15         codes down when the level is above the band,
                                           inside the acquisition threshold
decay_step        2        1 .. 15         codes up when the level is below the band,
                                           inside the acquisition threshold
clip_step         10       1 .. 15         codes down when a window's clipped samples
                                           exceed clip_max
clip_max          8        0 .. 4095       clipped samples a window may hold without an
                                           immediate step (8: the longest impulse of the
                                           mains model)
db_per_code       16       4 .. 64         nominal gain step of the analog stage, 1/16 dB
                                           per code (16 = 1 dB): the divisor of the
                                           proportional step and the scale of rssi_o
acq_thresh        48       0 .. 255        acquisition threshold A, 1/16 dB (48 = 3 dB):
                                           beyond +-A the step is proportional
acq_gain          14       1 .. 16         loop gain k of the proportional step, 1/16 units
                                           (14 = 0.875)
acq_max_step      40       1 .. 63         largest proportional step, codes
hold_max          0        0 .. 65535      longest hold in accepted samples; 0: no timeout
rssi_offset       -512     -1024 .. 1023   nominal gain of the stage at code 0, 1/16 dB
                                           (signed; -512: 0 dB at code 32)
================  =======  ==============  =====================================================

Constraints between fields:

* ``gain_min <= gain_init <= gain_max``.
* ``attack_step >= decay_step`` (attack is the fast direction).
* ``acq_recip >= 1`` and ``(dead_band + 1) * acq_recip > 512``, with
  the reciprocal constant ``acq_recip`` below: every proportional step
  moves at least one code.
* For the targets of section *Control law* the defaults also satisfy
  the rules of that section (no overshoot on a decay, no move once
  settled, the proportional landing), which involve the analog stage
  and the input and are not checked at elaboration.
* None joins ``dead_band`` and ``hyst``: their sum, at most 510, always
  fits the signed error of ERR_W bits.

Derived constants
-----------------

The proportional step divides the level error by ``db_per_code`` and
multiplies it by ``acq_gain / 16``. Both are constants, so the package
computes one reciprocal at elaboration,

.. code-block:: text

    acq_recip = round(2^RECIP_F * acq_gain / (16 * db_per_code))     RECIP_F = 10
              = 56 at the defaults (= 1024 * 0.875 / 16 exactly)

and the hardware multiplies by it with shifts and adds, one term per
non-zero digit of its non-adjacent form (56 = 64 - 8: two terms), no
divider and no multiplier; the gain in dB of ``rssi_o`` likewise
(``db_per_code`` = 16: one shift). At the
defaults the product is exact; for other values the reciprocal's
rounding changes k by at most 1/512 of a code per dB, far below the
stage's own step error. ``acq_recip`` runs from 1 to 256 over the legal
range (9 bits).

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
RECIP_F         10     fraction bits of acq_recip
RECIP_W         9      acq_recip, 1 .. 256
PROP_W          22     signed proportional sum, err * acq_recip + 2^9
STEP_W          8      signed code change of a decision, -63 .. +63
HOLD_W          16     hold timeout counter, 0 .. 65535
RSSI_W          14     signed rssi, -8192 .. 8191 (used: -5055 .. 2134)
GDB_W           14     signed gain in 1/16 dB, gain * db_per_code + rssi_offset, -1024 .. 5055
==============  =====  ==============================================================

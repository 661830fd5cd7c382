Units
=====

One module per file in ``rtl/agc_loop/``, prefix ``agc_``. Every module
that needs a parameter takes ``CFG`` of type ``agc_cfg_t``; every struct
on a port is a type parameter defaulting to the ``agc_pkg`` type.

==========  ======================  ==============================================
unit        specified in            ports (besides clk, rst_n)
==========  ======================  ==============================================
agc_pkg     Configuration           --
agc_front   Interface               clear_i, smp_valid_i, smp_i_i, smp_q_i;
                                    smp_o (SMP_T, frame cycle 0), clip_o,
                                    overrun_o
agc_mul     Energy meter            req_i (MREQ_T); rsp_o (MRSP_T, one clock
                                    later)
agc_meter   Energy meter            smp_i (SMP_T), enable_i, hold_i, restart_i;
                                    mul_req_o, mul_rsp_i, meas_o (MEAS_T, frame
                                    cycle 4)
agc_log     Energy meter (level)    meas_i (MEAS_T); lvl_o (LVL_T, frame cycle 6)
agc_hold    Interface (hold and     clear_i, smp_valid_i, hold_i; hold_o
            its timeout)            (effective hold, combinational), tmo_o
                                    (sticky)
agc_ctrl    Control law             lvl_i (LVL_T), enable_i, hold_i (effective),
                                    target_i, load_i, load_gain_i; clear_o,
                                    restart_o, gain_o, gain_upd_o, settled_o,
                                    level_o, level_valid_o, rssi_o,
                                    rssi_valid_o, at_min_o, at_max_o,
                                    load_clamp_o
agc_loop    Interface               the block's ports; instances only
==========  ======================  ==============================================

Structs between units
---------------------

All are packed structs in ``agc_pkg``; ``valid`` is high for one clock.

==============  =========================================================================
struct          fields
==============  =========================================================================
agc_smp_t       valid, i (12, signed), q (12, signed), full_scale. Valid in frame
                cycle 0; i, q and full_scale hold until the next accepted sample.
agc_mul_req_t   valid, a (12, signed), b (12, signed): operands in the clock the
                multiplier computes
agc_mul_rsp_t   valid, prod (24, signed): a*b, the clock after the request
agc_meas_t      valid, win_end, clip_over, energy (36, unsigned). Valid in frame
                cycle 4 of a sample that ends a window or makes the clip count
                exceed clip_max; energy is the window's sum so far (the full
                window's sum when win_end)
agc_lvl_t       valid, win_end, clip_over, level (11, unsigned): the same event
                two clocks later (frame cycle 6) with the level of ``energy``
==============  =========================================================================

Signals between units
---------------------

* ``clear_o`` of agc_ctrl is the enable edge (``enable_i`` high, its
  registered copy low), combinational; agc_front and agc_hold clear
  their sticky flags with it, agc_ctrl its own.
* ``restart_o`` of agc_ctrl is combinational: high in the commit clock
  (frame cycle 7) of a committed change and in every load clock;
  agc_meter restarts at the end of that clock: window and clip count
  cleared, blanking loaded with ``blank_len``, a sample in flight
  abandoned. ``gain_upd_o`` follows one clock after a change.
* agc_hold counts ``smp_valid_i`` (agc_front's ``smp_o.valid``, frame
  cycle 0) while ``hold_i`` (the block's) is high; its ``hold_o``
  (``hold_i`` and not released) is the hold of agc_meter and agc_ctrl.
  With ``hold_max`` = 0 it is ``hold_i`` itself and the unit holds no
  counter.
* agc_front owns the only copy of the sample; agc_meter reads ``smp_i.q``
  in frame cycle 1, when ``valid`` has already fallen (it holds until the
  next accepted sample, at least 8 clocks later).

Enums and named constants
-------------------------

``agc_kind_e`` is the meter's classification of an accepted sample
(section *Energy meter and level*): ``KIND_BLANK``, ``KIND_IDLE``,
``KIND_COUNT``. ``agc_dec_e`` is the controller's decision in the
decision clock (section *Control law*): ``DEC_NONE`` (no event, or
frozen by hold, enable or a load), ``DEC_CLIP``, ``DEC_ATTACK``,
``DEC_DECAY``, ``DEC_INBAND``, ``DEC_ACQUIRE`` (the proportional step;
value 5). The frame cycles of the pipeline are package constants
(``CYC_MUL_I`` = 1, ``CYC_MUL_Q`` = 2, ``CYC_MEAS`` = 4, ``CYC_DECIDE``
= 6, ``CYC_OUT`` = 7 (settled, level, rssi; the commit clock),
``CYC_GAIN`` = 8) and so are the two tables of the level converter and
the reciprocal ``acq_recip`` (function ``agc_acq_recip`` of the
package).

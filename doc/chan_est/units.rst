Units and ports
===============

One module per file in ``rtl/chan_est/``, prefix ``ce_``. Every module
that needs a parameter takes ``CFG`` of type ``ce_cfg_t``; every struct
on a port is a type parameter defaulting to the ``ce_pkg`` type named
below. The file lists are ``rtl/chan_est/chan_est.f`` (synthesis, in
dependency order) and ``rtl/chan_est/chan_est_sim.f`` (``-f`` of the
synthesis list plus the behavioral model
``rtl/sim/RM_IHPSG13_1P_512x64_c2_bm_bist.sv``).

Units
-----

==========  ===============================================  =====================================
unit        role                                             ports (besides clk, rst_n)
==========  ===============================================  =====================================
ce_pkg      configuration struct and default, structs,       --
            enums, constants, log tables
ce_in       input stage: two-entry skid buffer, registered   the in_* ports; head_o (IN_T, S0),
            ready; the hold rule, bin order and the          pop_i, busy_o
            input bound asserted
ce_seq      window sequencer: frame state, window            head_i, pop_o, ref_windows_i, adv_i,
            openings and events, replay of a lone            tbl_i (TBL_T), ld_req_i, ld_gnt_o,
            reference window 0, stage S1 (the item and the   ram_req_o (RAM_REQ_T), item_o
            RAM request register) and the RAM port's         (ITEM_T), in_frame_o, ev_o (EV_T),
            arbitration; the configuration check             busy_o, store_open_o (a reference
                                                             window 0 opens in this clock)
ce_ofs      frame offset: h of the step fraction between     sym_start_i, cfo_i, cfo_valid_i,
            the copies, pending from the latest pulse and    enable_i, store_open_i; frame_h_o
            per frame from a reference window 0's opening
ce_ram      RAM wrapper of the 512 x 64 macro (one word,     req_i (RAM_REQ_T), adv_i; rsp_o
            {table half, copy half}, per bin); pins from     (RAM_RSP_T, the clock after a read)
            the request register
ce_est      estimator datapath S2 .. S6: the macro's word    adv_i, item_i, rsp_i; s3_* (S3's
            captured, entry decode and mask, alignment,      two-copy item, D, X0a, X1a, to
            C_O and D, M0 .. M3 (C_O x q), rounding and      ce_qual), out_o (OUT_T), busy_o
            exponent of Ĥ, pass-through
ce_qual     quality: M4 .. M7 (D^2, X1a X0a; M4, M5 also     adv_i, s3_*, sq_req_i (SQ_REQ_T),
            take the loader's squares), the sums, M8 and     sq_gnt_o, sq_rsp_o (SQ_RSP_T),
            the correction, the conversion sequence, the     frame_h_i, the q_* ports
            outputs
ce_log      leading-one log converter, two registered        req_i (LG_REQ_T); rsp_o (LG_RSP_T)
            stages
ce_mul      signed multiplier, product registered with a     en_i, a_i, b_i; p_o
            load enable (the advance)
ce_load     load port, table sweep, table status (count,     the ld_* ports, tbl_complete_o,
            fmin), the loader's RAM requests and squares,    tbl_count_o; ld_req_o, ld_gnt_i,
            the ldframe event                                rsp_i, sq_req_o, sq_gnt_i, sq_rsp_i,
                                                             tbl_o, in_frame_i, ldframe_o
ce_div      serial divider: normalization, two radix-2       start_i, n_i, a_i, b_i; done_o, qi_o,
            non-restoring quotients, rounding                qq_o, f_o, busy_o
ce_out      output stage: two-entry skid buffer, the         out_i (OUT_T), adv_o, the out_*
            stream's advance, sticky flags and saturating    ports, ev_i, ldframe_i, clr_i, the
            counts, busy_o                                   flag and count ports, in_busy_i,
                                                             seq_busy_i, est_busy_i, busy_o
chan_est    top level: the ports of *Interface*,             --
            instances only
==========  ===============================================  =====================================

Structs between the units
-------------------------

================  ==================  =======================================================
type              between             fields
================  ==================  =======================================================
ce_in_t           ce_in, ce_seq       valid, x {i, q}, bin, last, kind (1 bit, the
                                      framer's), index, exponent (5 bits)
ce_item_t         ce_seq, ce_est      valid, op (``ce_op_e``), x, bin, last, meta {kind,
                                      index, exponent}, sh0, sh1, ec, fmin, unswept
ce_ram_req_t      ce_seq, ce_ram      valid, write, half (copy or table), owner (stream
                                      or loader), addr (9), wdata (32: the half written)
ce_ram_rsp_t      ce_ram, ce_est,     valid, owner, rdata (64: {table half, copy half})
                  ce_load
ce_ent_t          (table half)        f (4), qq (14), qi (14): section *Bit-true
                                      arithmetic*
ce_sq_req_t       ce_load, ce_qual    valid, a, b (16 bits signed each)
ce_sq_rsp_t       ce_qual, ce_load    valid, a2, b2 (32 bits each)
ce_tbl_t          ce_load, ce_seq     complete, count, fmin, sweeping, sweep_ptr, clear_take (a clear taken in this clock)
ce_lg_req_t       ce_qual, ce_log     valid, x (42 bits)
ce_lg_rsp_t       ce_log, ce_qual     valid, zero, lg (12 bits)
ce_out_t          ce_est, ce_out      valid, x, bin, last, meta, mask
ce_ev_t           ce_seq, ce_out      noest, single, incomplete, missing (17 bits, the
                                      number of windows found missing)
================  ==================  =======================================================

The operations of an item (``ce_op_e``): NONE (a value outside a
window, dropped), PASS (a payload value), STORE (reference window 0
into the copy half), EST2 (reference window 1 with window 0 stored),
EST1 (reference window 1 alone), EST1R (a replay bin: the stored
reference window 0 alone).

Package constants
-----------------

==================  ======  ==============================================================
name                value   meaning
==================  ======  ==============================================================
DATA_W              16      bin components, in and out
BIN_W               9       bin index
IDX_W               16      window index
IN_EXP_W            5       input block exponent, 0 .. 18
OUT_EXP_W           6       output exponent, signed
KIND_W              2       output kind
REF_W               16      reference components a, b
RQ_W                14      reciprocal quotient qi, qq, signed
RF_W                4       entry exponent f
RQ_FRAC             12      R ~ q 2^-(RQ_FRAC + f)
NSQ_W               32      N = a^2 + b^2
DIV_Q_BITS          14      quotient bits t per component
DIV_R_W             34      divider partial remainder, signed
CO_W                17      C_O and D components
P_W                 32      P components
SUM_W               42      SX (signed), SN (unsigned)
LG_W                12      LG(x)
LVL_W               13      quality outputs, signed
NBIN_W              10      bin counts 0 .. 512
CNT_W               8       saturating counts
RAM_AW              9       RAM word address (one word per bin)
HALF_W              32      one half of a RAM word
STORE_MAX           23172   the framer's bound on an input component
RQ_MAX              4096    bound on a quotient
H_SHIFT             14      base shift of P
H_BOUND             16389   bound on an estimate component
RF_UNLOADED         15      f of the unloaded code
FMIN_INIT           15      fmin of an empty table
DIV_CLKS            30      divider start to done
LD_CLKS             35      load transfer to the next (non-zero entry)
LD_ZERO_CLKS        5       load transfer to the next (zero entry)
Q_LAT               6       last accumulation to ``q_valid_o``
LG_MANT_W           6       mantissa bits of the log converter
DB_HALF_POWER       48      round(160 log10 2)
CFO_W               20      offset input cfo_i, signed, 2^-25 cycles per sample
OFS_F_W             7       step fraction f: the low bits of cfo
OFS_H_W             13      h, 0 .. 6,274
OFS_NEAR_LIM        352     |m| below it: h from the table HW (near a whole spacing)
OFS_NEAR_N          88      entries of HW, one per four m
HW_NEAR             (table) HW of *Bit-true arithmetic*, the framer's share of D
CORR_PRE_SHIFT      14      t = SX >> 14, M8's operand
CORR_POST_SHIFT     13      SN_c = SN - ((t h) >> 13)
NEW_FRAME_DELTA     32768   payload index step that starts a new frame
==================  ======  ==============================================================

/* chan_est reference model: the DPI-C interface (chan_est specification,
 * "Verification"). Random numbers, the double-precision estimator (truth), the
 * bit-true model of the block. DPI-C types: int is int, int unsigned is unsigned
 * int, longint is long long, real is double, string is const char *. */
#ifndef CEM_H
#define CEM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CEM_N 512            /* bins a window */
#define CEM_TAPS_MAX 16      /* taps of the truth, delays 0 .. 15 */
#define CEM_DEROT_GAIN 8.0   /* the framer's derotated values carry 3 fraction bits */
#define CEM_PI 3.14159265358979323846

/* Constants of the specification (chan_est, "Units and ports", Package constants) */
#define CEM_RQ_FRAC 12
#define CEM_DIV_Q_BITS 14
#define CEM_H_SHIFT 14
#define CEM_H_BOUND 16389
#define CEM_STORE_MAX 23172
#define CEM_RF_UNLOADED 15
#define CEM_FMIN_INIT 15
#define CEM_PIPE_LAT 8
#define CEM_DIV_CLKS 30
#define CEM_LD_CLKS 35
#define CEM_LD_ZERO_CLKS 5
#define CEM_Q_LAT 6
#define CEM_LG_MANT_W 6
#define CEM_DB_HALF_POWER 48
#define CEM_CFO_W 20           /* offset input cfo_i, signed, 2^-25 cycles per sample */
#define CEM_OFS_F_W 7          /* step fraction f between the copies: the low bits of cfo */
#define CEM_OFS_H_W 13         /* h, 0 .. 6,274 */
#define CEM_OFS_M_W 16         /* m = cfo mod 2^16, the offset's fraction of a spacing */
#define CEM_OFS_NEAR_LIM 352   /* |m| below it: h from the table HW (near a whole spacing) */
#define CEM_OFS_NEAR_N 88      /* entries of HW */
#define CEM_OFS_NEAR_SHIFT 2   /* one entry per four m: HW[|m| >> 2] */
#define CEM_CORR_PRE_SHIFT 14  /* t = SX >> 14, M8's operand */
#define CEM_CORR_POST_SHIFT 13 /* SN_c = SN - ((t h) >> 13): the framer's share of D */
#define CEM_NEW_FRAME_DELTA 32768
#define CEM_CNT_MAX 255
#define CEM_LVL_MIN (-4096)
#define CEM_LVL_MAX 4095

/* Entry codes, operations, kinds, RAM halves and owners */
#define CEM_ENT_ACTIVE 0
#define CEM_ENT_ZERO 1
#define CEM_ENT_UNLOADED 2
#define CEM_OP_NONE 0
#define CEM_OP_PASS 1
#define CEM_OP_STORE 2
#define CEM_OP_EST2 3
#define CEM_OP_EST1 4
#define CEM_OP_EST1R 5
#define CEM_KIND_REF 0
#define CEM_KIND_PAY 1
#define CEM_KIND_EST 2
#define CEM_HALF_COPY 0
#define CEM_HALF_TABLE 1
#define CEM_OWNER_STREAM 0
#define CEM_OWNER_LOADER 1

/* Cover points of the test plan, counted by the block model (chan_est specification,
 * "Verification", Cover points) */
enum {
    CEM_CV_LD_RD_WAIT,   /* a loader read waits for the stream's RAM access */
    CEM_CV_LD_WR_PASS,   /* a loader write waits for the end of an estimate pass */
    CEM_CV_SQ_WAIT,      /* the loader's squares wait for a two-copy estimate in S3 */
    CEM_CV_UNSWEPT,      /* an estimate bin read before the sweep reached it */
    CEM_CV_REPLAY,       /* a replay of reference window 0 */
    CEM_CV_EST2,         /* a two-copy estimate */
    CEM_CV_EST1,         /* an estimate from reference window 1 alone */
    CEM_CV_REF0_AGAIN,   /* reference window 0 replacing a stored one */
    CEM_CV_ADV_LOW,      /* a clock with adv low */
    CEM_CV_IN_FULL,      /* in_ready_o low */
    CEM_CV_NONE,         /* a value outside a window dropped */
    CEM_CV_CLR_EVENT,    /* clr_i in the clock an event reaches the flags */
    CEM_CV_SAT,          /* an event on a saturated count */
    CEM_CV_ZERO_ENTRY,   /* a zero entry loaded */
    CEM_CV_RELOAD,       /* a bin loaded again */
    CEM_CV_FMIN_DOWN,    /* fmin lowered by a load */
    CEM_CV_CLEAR_FRAME,  /* a clear taken during a frame */
    CEM_CV_SHIFT_BIG,    /* an alignment shift of 16 or more */
    CEM_CV_SX_NONPOS,    /* quality with SX <= 0 (q_signal -4096) */
    CEM_CV_SN_ZERO,      /* quality with SN = 0 (q_snr +4095) */
    CEM_CV_NEW_FRAME,    /* a payload window starting a frame without references */
    CEM_CV_PAY_GAP,      /* payload windows missing inside a frame */
    CEM_CV_INDEX_WRAP,   /* a payload index continuing across 65535 to 0 */
    CEM_CV_H_BIG,        /* an estimate component of 16000 or more in magnitude */
    CEM_CV_INCOMPLETE,   /* an estimate from an incomplete table */
    CEM_CV_SNC_CLAMP,    /* SN_c clamped at 0 with SN > 0 */
    CEM_CV_PULSE,        /* a pulse taken (sym_start_i with enable_i high) */
    CEM_CV_PULSE_IGNORED, /* sym_start_i high with enable_i low */
    CEM_CV_PULSE_NOCFO,  /* a pulse taken with cfo_valid_i low (h = 0) */
    CEM_CV_PULSE_IN_FRAME, /* a pulse taken from a reference window 0's opening to the end of
                            * its two-copy estimate's quality sequence */
    CEM_CV_CORR,         /* a two-copy estimate whose correction changed the converter's
                          * result: LG(SN_c) != LG(SN), or SN_c = 0 < SN */
    CEM_NCV
};

/* Events: flag bit and count index, in the order of the ports */
#define CEM_CNT_NOEST 0
#define CEM_CNT_SINGLE 1
#define CEM_CNT_INCOMPLETE 2
#define CEM_CNT_LDFRAME 3
#define CEM_CNT_MISSING 4
#define CEM_NCNT 5

/* ------------------------------------------------------------ random numbers */
typedef struct {
    uint64_t s[4];
    int have_spare;
    double spare;
} cem_rng_t;

void cem_rng_seed_state(cem_rng_t *rng, uint64_t seed);
uint64_t cem_rng_next_state(cem_rng_t *rng);
double cem_rng_uniform_state(cem_rng_t *rng);
double cem_rng_gauss_state(cem_rng_t *rng);

unsigned int cem_seed(const char *name);          /* 32-bit FNV-1a of the name */
void cem_rng_seed(unsigned int seed);
unsigned int cem_rng_u32(void);
int cem_rng_range(int lo, int hi);                /* uniform in [lo, hi] */
double cem_rng_uniform(void);                     /* [0, 1) */
double cem_rng_gauss(void);                       /* N(0, 1) */

/* ------------------------------------------------------------ double-precision estimator
 * The frame's truth: taps by delay, element C's QPSK symbols by bin (bits as the
 * generators give them: bit 0 the sign of I, bit 1 of Q, 1 = negative; -1 unused),
 * the signal amplitude (complex, ADC LSB, before the unit-power channel), true and
 * estimated offset (cycles per sample), true and estimated boundary (stream
 * indices) and the framer's back-off b. */
void cem_truth_clear(void);
void cem_truth_tap(int d, double re, double im);
void cem_truth_sym(int k, int bits);
int cem_truth_used(void);
void cem_truth_frame(double amp, double f_true, double f_est, long long b_true, long long b_est,
                     int backoff);
void cem_truth_chan(int k, double *re, double *im);        /* H(k) of the taps */
void cem_truth_ref(int m, int k, double *re, double *im);  /* ref window m, bin k, y units */
void cem_truth_ref_dft(int m, double *re, double *im);     /* the same, numerically, 512 bins */
double cem_truth_snr_db(double snr_db);                    /* in-band SNR of the used bins */

/* ------------------------------------------------------------ bit-true arithmetic */
long long cem_asr(long long v, int s);            /* arithmetic (floor) right shift */
int cem_ent_pack(int qi, int qq, int f);          /* table half {f, qq, qi} */
void cem_ent_unpack(int word, int *qi, int *qq, int *f);
int cem_ent_code(int word);                       /* CEM_ENT_* */
int cem_recip(int a, int b, int *qi, int *qq, int *f); /* closed form; returns the entry */
int cem_div_nr(int a, int b, int *qi, int *qq, int *f, int *t_i, int *t_q, int *bad);
int cem_nrm(int u, int s);                        /* (u + 2^(s-1)) >>> s */
void cem_hest(int co_re, int co_im, int qi, int qq, int s, int *h_re, int *h_im);
int cem_dbp(int p);
int cem_dbm(int m);
int cem_lg(long long x);                          /* LG(x), 1/16 dB, x >= 1 */
int cem_corr_h(int cfo, int cfo_valid);          /* h: HW[|m| >> 2] near a whole spacing, else
                                                   * f (128 - f), f = cfo mod 128; 0 if not valid */
int cem_hw_near(int i);                           /* HW[i], i = 0 .. 87; -1 outside */
double cem_share_c(int m);                        /* c(m), the share that HW samples */
long long cem_sn_corr(long long sx, long long sn, int h); /* SN_c */
void cem_qual_levels(long long sx, long long sn, int n, int ec, int h, int *sig, int *noise,
                     int *snr);

/* ------------------------------------------------------------ block model, clock by clock
 * cem_blk_reset() while rst_n is low (the state of every clock in reset and of the
 * first clock after it); then, once per clock with rst_n high, read the outputs of the
 * clock (cem_blk_out, _ctl, _q, _flags, _count) and call cem_blk_step with the inputs
 * of the same clock. */
void cem_blk_reset(void);
void cem_blk_scramble(unsigned int seed);         /* arbitrary RAM contents */
void cem_blk_step(int in_valid, int in_i, int in_q, int in_bin, int in_last, int in_kind, int in_index,
                  int in_exp, int ref_windows, int ld_valid, int ld_clear, int ld_bin, int ld_i,
                  int ld_q, int out_ready, int clr, int sym_start, int cfo, int cfo_valid,
                  int enable);
void cem_blk_out(int *valid, int *i, int *q, int *bin, int *last, int *kind, int *index, int *exp,
                 int *mask);
void cem_blk_ctl(int *in_ready, int *ld_ready, int *tbl_complete, int *tbl_count, int *busy);
void cem_blk_q(int *valid, int *sig, int *noise, int *snr, int *bins);
int cem_blk_flags(void);                          /* bit CEM_CNT_* set: sticky flag */
int cem_blk_count(int which);
int cem_blk_events(void);                         /* events reaching the flags this clock */
int cem_blk_entry(int bin);                       /* the table half of the model's RAM */
int cem_blk_fmin(void);
int cem_blk_frame_state(void);
int cem_blk_ld_state(void);
int cem_blk_est_pass(void);
void cem_blk_sweep(int *sweeping, int *ptr);    /* the loader's sweep flag and pointer */
int cem_blk_replay(void);
void cem_blk_sums(long long *sx, long long *sn, int *n, int *ec); /* of the last estimate */
int cem_blk_pending_h(void);                      /* h of the latest pulse */
int cem_blk_frame_h(void);                        /* h taken by the latest reference window 0 */
int cem_blk_est_h(void);                          /* h of the two-copy estimate in the sums */
long long cem_blk_clock(void);
long long cem_blk_cover(int k);                   /* count of cover point k */
const char *cem_cover_name(int k);
void cem_blk_cover_clear(void);

#ifdef __cplusplus
}
#endif

#endif

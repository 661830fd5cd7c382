/* fft_framer reference model: the DPI-C interface (fft_framer specification,
 * "Verification" and "Bit-true arithmetic"). Arithmetic, transform, framing,
 * generator and scoring; every function is callable from C and over DPI-C.
 * DPI-C types: int is int, int unsigned is unsigned int, real is double,
 * string is const char *, an output int is int *. */
#ifndef FFM_H
#define FFM_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FFM_N 512          /* transform size */
#define FFM_LOG2 9         /* stages */
#define FFM_QTAB_LEN 129   /* quarter-wave table entries */
#define FFM_PH_MOD (1 << 25) /* phase modulus: one cycle */
#define FFM_RING_DEPTH 2048
#define FFM_DROP_MARGIN 16
#define FFM_D_MAX (FFM_RING_DEPTH - FFM_DROP_MARGIN)
#define FFM_CP_BACKOFF 8    /* default back-off into the cyclic prefix, legal 0 .. 16 */
#define FFM_CP_BACKOFF_MAX 16
#define FFM_STORE_MAX 23172 /* bound on every stored component */
#define FFM_NORM_LIM 8192   /* bound on every normalized butterfly input component */
#define FFM_SLOTS 16        /* transform slots */
#define FFM_KIND_REF 0
#define FFM_KIND_PAY 1
#define FFM_PI 3.14159265358979323846

/* ------------------------------------------------------------ random numbers */
typedef struct {
    uint64_t s[4];
    int have_spare;
    double spare;
} ffm_rng_t;

void ffm_rng_seed_state(ffm_rng_t *rng, uint64_t seed);
uint64_t ffm_rng_next_state(ffm_rng_t *rng);
double ffm_rng_uniform_state(ffm_rng_t *rng);
double ffm_rng_gauss_state(ffm_rng_t *rng);

/* The model's global generator (the one the DPI-C calls use). */
unsigned int ffm_seed(const char *name);          /* 32-bit FNV-1a of the name */
void ffm_rng_seed(unsigned int seed);
unsigned int ffm_rng_u32(void);
int ffm_rng_range(int lo, int hi);                /* uniform in [lo, hi] */
double ffm_rng_uniform(void);                     /* [0, 1) */
double ffm_rng_gauss(void);                       /* N(0, 1) */

/* ------------------------------------------------------------ bit-true arithmetic */
int ffm_qs(int m);                                /* QS[m], m = 0 .. 128 */
void ffm_coef(int k, int *c, int *s);             /* C_k, S_k, k = 0 .. 511 */
int ffm_phase(int cfo, long long d);              /* phi(d) = (-cfo d) mod 2^25 */
int ffm_phase_next(int phi, int cfo);             /* (phi - cfo) mod 2^25 */
int ffm_rot_index(int phi);                       /* ((phi + 2^15) >> 16) mod 512 */
void ffm_rotate(int i, int q, int phi, int *yi, int *yq);
double ffm_rot_err(int i, int q, int phi);        /* |y - 8 x e^{j 2 pi phi/2^25}| */
int ffm_cls(int v);                               /* BFP class of one component */
int ffm_bitrev(int x);                            /* bitrev9 */

/* ------------------------------------------------------------ transform slots
 * A slot holds one window: put its 512 loaded values y[n] (before the swap of
 * the inverse), run the bit-true transform, read bins in natural order (after
 * the output swap of the inverse) and the double-precision reference. */
void ffm_fft_put(int slot, int n, int yi, int yq);
void ffm_fft_in(int slot, int n, int *yi, int *yq); /* loaded value n as put */
int ffm_fft_run(int slot, int inverse);           /* returns the block exponent E */
void ffm_fft_get(int slot, int k, int *oi, int *oq);
int ffm_fft_exp(int slot);
int ffm_fft_shift(int slot, int s);               /* sh_s, s = 0 .. 8 */
int ffm_fft_max_norm(int slot);                   /* largest |component| of A, B */
int ffm_fft_max_store(int slot);                  /* largest |component| stored */
double ffm_fft_sqnr(int slot);                    /* dB against the double DFT */
void ffm_fft_ref(int slot, int k, double *re, double *im); /* double DFT bin k */
int ffm_fft_copy(int dst, int src);               /* copy a slot (inputs and results) */

/* ------------------------------------------------------------ generator
 * A generator buffer of complex samples (12-bit ADC samples or 16-bit loaded
 * values, as the function says); read it with ffm_gen_i / ffm_gen_q. */
int ffm_gen_len(void);
int ffm_gen_i(int n);
int ffm_gen_q(int n);
/* one 512-sample random QPSK OFDM symbol (every bin but DC), complex rms
 * 2048 * 10^(-backoff_db/20), rounded and clipped to 12 bits; returns clips */
int ffm_gen_ofdm12(double backoff_db);
/* loaded-value test inputs, 512 values of at most 23171 per component */
void ffm_gen_tone16(int bin, double amp, double phase0);   /* amp e^{j(2 pi bin n/512 + phase0)} */
void ffm_gen_impulse16(int pos, int vi, int vq);
void ffm_gen_const16(int vi, int vq);
void ffm_gen_alt16(int vi, int vq);                         /* (+v, -v, +v, ...) */
void ffm_gen_random16(int lim);                             /* uniform in [-lim, lim] */
/* a frame: lead_in samples of noise, short symbols, two copies of element C,
 * n_payload payload symbols of random QPSK with cyclic prefix cp_len, then 600
 * samples of noise; offset cfo_spacings (1/512 cycles per sample), n_taps taps,
 * AWGN at snr_db, complex rms 2048 * 10^(-backoff_db/20), 12-bit quantization.
 * Returns the length; the boundary B (first sample after element C) is an
 * index of the buffer. */
int ffm_gen_frame(unsigned int seed, double snr_db, double cfo_spacings, double backoff_db,
                  int lead_in, int n_payload, int n_taps, int cp_len);
int ffm_gen_boundary(void);
double ffm_gen_cfo(void);                         /* true offset, cycles per sample */
int ffm_gen_qpsk(int sym, int bin);               /* symbol of payload sym (1 ..) at bin:
                                                     bit 0 sign of I, bit 1 sign of Q (1 = -) */
void ffm_gen_chan(int bin, double *re, double *im); /* channel response at bin */

/* ------------------------------------------------------------ framing
 * Window geometry (specification, "Windows, ring and buffers"): kind 0
 * reference (index 0 or 1), kind 1 payload (index k >= 1); every window starts
 * b = min(cp_backoff, cp_len) samples early (the back-off into the cyclic prefix). */
int ffm_backoff(int cp_len, int cp_backoff);     /* b = min(cp_backoff, cp_len) */
long long ffm_win_offset(int kind, long long index, int cp_len, int cp_backoff); /* o = start - B */
int ffm_win_start(int s0, int kind, long long index, int cp_len, int cp_backoff); /* mod 2^16 */
int ffm_win_d(int wr_idx, int ws);                /* D = (wr_idx - ws) signed 16 bits */
int ffm_win_ready(int wr_idx, int ws);            /* D >= 511 */
int ffm_win_present(int wr_idx, int fill, int ws);/* fill >= D + 1 */
int ffm_win_too_old(int wr_idx, int fill, int ws);/* D > 2032 or not present */

/* Front-end pacing, stepped once per clock: returns 1 if the strobe is
 * accepted (presented in the next clock), -1 if it is early (discarded), 0 for
 * no strobe. */
void ffm_front_reset(int clks_per_sample);
int ffm_front_step(int strobe);

/* Block model at the level of windows: every accepted sample goes into the
 * model's ring; a pulse starts a window list (the pulse's s0 is the last
 * accepted sample); each window of the list is computed (derotated,
 * transformed) as soon as its last sample is in the ring, and kept in the
 * window store under its sequence number w = 0, 1, ... (last 1024 kept). */
void ffm_blk_config(int clks_per_sample, int cp_len, int cp_backoff);
void ffm_blk_reset(void);
void ffm_blk_sample(int i, int q);                /* one accepted sample */
int ffm_blk_wr_idx(void);                         /* index of the last accepted sample */
int ffm_blk_fill(void);
/* returns 1 if a list started (enable high), 2 if it replaced an unfinished
 * list (a restart by the model's reckoning), 0 if ignored */
int ffm_blk_pulse(int enable, int cfo, int cfo_valid, int ref_windows, int sym_count, int inverse);
void ffm_blk_stop(void);                          /* enable fell: end the list now */
/* the pending payload window moves count windows on (a jump in time of count x
 * (512 + cp_len) samples, legal only if that is a multiple of 2^16 and cfo times it
 * a multiple of 2^25, so that only the payload number differs); 0 if not legal */
int ffm_blk_skip(long long count);
int ffm_blk_active(void);                         /* the list still has windows to come */
int ffm_blk_windows(void);                        /* windows computed so far */
/* window w: kind, index (16 bits), inverse, start index, start phase, exponent,
 * list number (one per pulse), too_old (1: too old or not present when it
 * became ready, so the block must drop it); returns 0 if w is not stored */
int ffm_blk_win(int w, int *kind, int *index, int *inverse, int *start, int *phase, int *exp,
                int *list, int *too_old);
/* the newest stored window of that list, kind and index (16 bits), or -1 */
int ffm_blk_find(int list, int kind, int index);
void ffm_blk_bin(int w, int k, int *oi, int *oq);
void ffm_blk_loaded(int w, int n, int *yi, int *yq); /* derotated value n */
double ffm_blk_sqnr(int w);

/* ------------------------------------------------------------ clock by clock
 * The control of the whole block, one call of ffm_ctl_step per clock with the
 * inputs of that clock (after reading the outputs of that clock): front-end
 * pacing, ring writes, the framer with the abandon rule, the loader's reads, the
 * derotator's latency, the engine's buffer phases and unload, the output stage's
 * skid buffer, flags and counts. A window is named by list (one per pulse with
 * enable_i high, from 0), kind and index; its values come from the block model. */
#define FFM_PH_EMPTY 0
#define FFM_PH_LOAD 1
#define FFM_PH_FULL 2
#define FFM_PH_XFORM 3
#define FFM_PH_DONE 4
#define FFM_PH_UNLOAD 5
#define FFM_ST_IDLE 0
#define FFM_ST_WAIT 1
#define FFM_ST_LOAD 2
#define FFM_ST_SETTLE 3
void ffm_ctl_config(int clks_per_sample, int cp_len, int cp_backoff);
void ffm_ctl_reset(void);
void ffm_ctl_step(int strobe, int pulse, int enable, int cfo, int cfo_valid, int ref_windows,
                  int sym_count, int inverse, int out_ready, int clr);
/* out_valid_o and, when valid, the value's window and bin */
int ffm_ctl_out(int *list, int *kind, int *index, int *inverse, int *bin);
/* flags 0 overrun, 1 restart, 2 drop, 3 abandon, 4 nocfo; counts 0 .. 3 the same */
#define FFM_FL_OVERRUN 0
#define FFM_FL_RESTART 1
#define FFM_FL_DROP 2
#define FFM_FL_ABANDON 3
#define FFM_FL_NOCFO 4
int ffm_ctl_flag(int which);
int ffm_ctl_count(int which);
int ffm_ctl_state(void);                          /* FFM_ST_* */
int ffm_ctl_phase(int buf);                       /* FFM_PH_* of buffer 0 or 1 */
int ffm_ctl_pointer(int which);                   /* 0 load, 1 transform, 2 unload */
int ffm_ctl_win_o(int *list, int *kind, int *index, int *start, int *phase);
/* ld_o of the derotator (in the abandon clock it is not taken): window and value n */
int ffm_ctl_ld(int *list, int *kind, int *index, int *n);
int ffm_ctl_abandon_clock(void);                  /* this clock is an abandon clock */
int ffm_ctl_taken(int buf);                       /* values of the buffer's window taken */
int ffm_ctl_unloading(int *list, int *kind, int *index); /* the window in UNLOAD, if any */
int ffm_ctl_xform_last(int buf);                  /* this clock is the buffer's last transform clock */
int ffm_ctl_handover(void);                       /* bin the engine hands over this clock, or -1 */
int ffm_ctl_skip(long long count);                /* as ffm_blk_skip, for the pending window */
int ffm_ctl_list(void);
/* the framer's unit bench: the model without its engine, ld_ready_i set before each step */
void ffm_ctl_external_engine(int on);
void ffm_ctl_ld_ready(int ready);
/* framer events of this clock: 0 restart_o, 1 drop_o, 2 nocfo_o, 3 abandon_o,
 * 4 abandon_load_o */
int ffm_ctl_event(int which);
/* the ring read on the port this clock: window start, number of its first sample, samples */
int ffm_ctl_ring_read(int *start, int *m_first, int *samples);
/* rot_o and ld_o: the window (start, phase of its sample 0, cfo, meta) and the number n */
int ffm_ctl_rot(int *start, int *phase, int *cfo, int *kind, int *index, int *inverse, int *n);
int ffm_ctl_ld_full(int *start, int *phase, int *cfo, int *kind, int *index, int *inverse,
                    int *n);
int ffm_ctl_win_cfo(int *cfo, int *inverse);      /* win_o's cfo and inverse */
int ffm_ctl_pending(int *kind, int *index, int *start, int *d); /* the list's next window */
int ffm_ctl_loader_busy(void);
int ffm_ctl_active(void);                         /* anything framed, in the engine or out */
int ffm_ctl_errors(void);                         /* the model's own consistency checks */
/* cover points of the abandon rule since reset, each counted in an abandon clock: the
 * pulse found a window in the loader (LOADER); buffers in each phase; two windows
 * abandoned; both buffers holding windows; bin 511 of the unloading window taken in
 * the abandon clock; a consumer holding the output with a window unloading; a first
 * unload read formed in the pulse clock itself (that window completes); the block
 * idle; a restart with nothing abandoned; an abandon without a restart; a second
 * pulse in the abandon clock of the first */
#define FFM_COV_LOADER 0
#define FFM_COV_LOAD 1
#define FFM_COV_FULL 2
#define FFM_COV_XFORM 3
#define FFM_COV_DONE 4
#define FFM_COV_UNLOAD 5
#define FFM_COV_TWO 6
#define FFM_COV_BOTH_BUSY 7
#define FFM_COV_LAST_BIN 8
#define FFM_COV_STALLED 9
#define FFM_COV_FIRST_READ 10
#define FFM_COV_IDLE 11
#define FFM_COV_RESTART_NONE 12
#define FFM_COV_ABANDON_ONLY 13
#define FFM_COV_BACK_TO_BACK 14
#define FFM_COV_N 15
long long ffm_ctl_cover(int which);
/* figures since reset: 0 abandon events, 1 windows abandoned, 2 drops, 3 restarts,
 * 4 clocks */
long long ffm_ctl_figure(int which);

/* ------------------------------------------------------------ the engine alone
 * The transform engine's control by itself, one ffm_eng_step per clock with the
 * value on ld_i (its number n in the window, 0 first, 511 last), abandon_i and
 * fout_ready_i of that clock; read ffm_eng_fout (fout_o: the window, named by its
 * load number from 0 and its meta, and the bin) and ffm_eng_ld_ready before it.
 * ffm_eng_step returns abandon_bufs_o of the clock. */
void ffm_eng_reset(void);
int ffm_eng_step(int ld_valid, int ld_n, int kind, int index, int inverse, int abandon,
                 int fout_ready);
int ffm_eng_bufs(int abandon);                    /* abandon_bufs_o before the step */
int ffm_eng_fout(int *load, int *kind, int *index, int *inverse, int *bin);
int ffm_eng_ld_ready(void);
int ffm_eng_phase(int buf);
int ffm_eng_load_of(int buf);                     /* load number of the buffer's window */
int ffm_eng_errors(void);

#ifdef __cplusplus
}
#endif

#endif

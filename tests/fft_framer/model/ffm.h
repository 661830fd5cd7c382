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
int ffm_blk_active(void);                         /* the list still has windows to come */
int ffm_blk_windows(void);                        /* windows computed so far */
/* window w: kind, index (16 bits), inverse, start index, start phase, exponent,
 * list number (one per pulse), too_old (1: too old or not present when it
 * became ready, so the block must drop it); returns 0 if w is not stored */
int ffm_blk_win(int w, int *kind, int *index, int *inverse, int *start, int *phase, int *exp,
                int *list, int *too_old);
void ffm_blk_bin(int w, int k, int *oi, int *oq);
void ffm_blk_loaded(int w, int n, int *yi, int *yq); /* derotated value n */
double ffm_blk_sqnr(int w);

#ifdef __cplusplus
}
#endif

#endif

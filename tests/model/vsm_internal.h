/* volley-sync reference model: helpers shared by the model's source files.
 * Integer helpers give floor shifts and wrap-around without relying on
 * implementation-defined behaviour of signed shifts. */
#ifndef VSM_INTERNAL_H
#define VSM_INTERNAL_H

#include <stdint.h>

/* Arithmetic (floor) right shift of a signed 64-bit value. */
static inline int64_t vsm_asr(int64_t v, int s)
{
    if (v >= 0)
        return v >> s;
    return -(((-(v + 1)) >> s)) - 1;
}

/* Left shift by multiplication: defined for negative values. */
static inline int64_t vsm_shl(int64_t v, int s)
{
    return v * ((int64_t)1 << s);
}

/* Sign-extend the low w bits of v (1 <= w <= 63). */
static inline int64_t vsm_sext(int64_t v, int w)
{
    uint64_t m = ((uint64_t)1 << w) - 1u;
    uint64_t u = (uint64_t)v & m;
    if (u & ((uint64_t)1 << (w - 1)))
        return (int64_t)(u | ~m);
    return (int64_t)u;
}

/* The low w bits of v, as a non-negative value (mod 2^w). */
static inline int64_t vsm_wrapu(int64_t v, int w)
{
    return (int64_t)((uint64_t)v & (((uint64_t)1 << w) - 1u));
}

/* Model constants of the specification (sections "Configuration" and
 * "Bit-true arithmetic"). */
#define VSM_SHORT_LEN 64
#define VSM_FINE_LAG 512
#define VSM_FINE_WIN 1024
#define VSM_DEPTH 4096
#define VSM_POST_EXTRA 256
#define VSM_MAX_SEARCH 320
#define VSM_R_MIN 4096
#define VSM_FINE_CAND_START 1400
#define VSM_FINE_CAND_LEN 400
#define VSM_CP_LEN 128
#define VSM_SYM_PERIOD (VSM_FINE_LAG + VSM_CP_LEN)
#define VSM_ACC_W 35
#define VSM_RSC_W 31
#define VSM_CIN_W 32
#define VSM_CGUARD 4
#define VSM_CORD_W 38
#define VSM_ZW 20
#define VSM_ANG_W 16
#define VSM_CFO_W 20
#define VSM_FINE_SHIFT 3
#define VSM_K_Q 1686
#define VSM_ITERS 16
#define VSM_CMP_SHIFT_C 11
#define VSM_CMP_SHIFT_F 10
#define VSM_WR_COARSE (2 * VSM_SHORT_LEN)
#define VSM_WR_FINE VSM_FINE_WIN
#define VSM_HDR_LEN 33
#define VSM_FORMAT_ID 0x02
#define VSM_RESTART_AHEAD 3

/* Detector states, encoded as vs_state_e. */
#define VSM_ST_IDLE 0
#define VSM_ST_SEARCH 1
#define VSM_ST_MAXSEARCH 2
#define VSM_ST_FINE 3
#define VSM_ST_ESTIMATE 4
#define VSM_ST_POST 5
#define VSM_ST_FROZEN 6

/* Generated stream (vsm_gen.c), read by the scorer. */
int vsm_gen_length(void);
const int32_t *vsm_gen_stream_i(void);
const int32_t *vsm_gen_stream_q(void);

/* PRNG (vsm_prng.c) */
typedef struct {
    uint64_t s[4];
    int have_spare;
    double spare;
} vsm_rng_t;
void vsm_rng_seed(vsm_rng_t *rng, uint64_t seed);
uint64_t vsm_rng_next(vsm_rng_t *rng);
double vsm_rng_uniform(vsm_rng_t *rng);  /* [0, 1) */
double vsm_rng_gauss(vsm_rng_t *rng);    /* N(0, 1), polar Box-Muller */

/* Estimator internals for the self test (vsm_est.c). Count of checks of the
 * sliding sums against the direct sums, and of the threshold product. */
long long vsm_est_check_count(void);
/* Force a restart of the sums at t0 in the given configuration (self test:
 * random restarts); takes effect like a detector restart. */
void vsm_est_test_restart(int t0, int fine);
/* Keep the detector from changing configuration (self test: drive the
 * engine only); 1 = decisions off. */
void vsm_est_test_hold(int hold);
/* The sliding accumulators of a sample as the engine holds them in cycle 18
 * (35-bit, sign-extended); returns 1 if the frame ran. */
int vsm_est_sliding(int idx, long long *p_re, long long *p_im, long long *r);
/* 1 if the frame of idx ran in the fine configuration. */
int vsm_est_fine_of(int idx);
/* Search time-out and fine rejection counts; returns 1 once an estimate exists. */
int vsm_est_counts(int *n_timeout, int *n_reject);
/* Edge rejection count since arm (saturating at 255). */
int vsm_est_edge_count(void);

/* Generator internals for the self test (vsm_gen.c, section "Mains switching
 * transients"). Transient classes and the train spacing. */
#define VSM_TR_IMPULSE 0
#define VSM_TR_RINGING 1
#define VSM_TR_BURST 2
#define VSM_TR_NONE 3
#define VSM_TRAIN_PERIOD 2048
#define VSM_TRAIN_JITTER 8
/* The clean waveform of a transient, noise floor sigma = 1, phase phi: writes
 * len samples (at most n) to re, im and returns len. For a burst, the
 * waveform draws from rng; the other classes draw nothing. */
int vsm_gen_test_wave(int cls, double level_db, double tau, double freq, double phi, int len,
                      vsm_rng_t *rng, double *re, double *im, int n);

#endif

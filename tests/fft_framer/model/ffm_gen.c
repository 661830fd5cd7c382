/* fft_framer reference model: test signals (fft_framer specification,
 * "Verification"): random QPSK OFDM symbols at a given back-off, tones,
 * impulses and constants of loaded values, and frames with two copies of element
 * C and payload symbols with a cyclic prefix, offset, taps, AWGN, 12 bits. */
#include <math.h>
#include <stdlib.h>

#include "ffm.h"

#define GEN_MAX (1 << 20)
#define PAY_MAX 1024
#define TAPS_MAX 8
#define TAP_SPACING 3
#define SHORT_LEN 64
#define SHORT_REPS 10
#define TAIL_LEN 600
#define ADC_FS 2048.0
#define ADC_MAX 2047
#define LOAD_MAX 23171

static int gen_i[GEN_MAX], gen_q[GEN_MAX];
static int gen_n;
static int gen_b;
static double gen_cfo;
static unsigned char gen_sym[PAY_MAX][FFM_N];
static int gen_nsym;
static double tap_re[TAPS_MAX], tap_im[TAPS_MAX];
static int gen_ntaps;

static int clip_int(double v, int lim, int *clipped)
{
    double r = floor(v + 0.5);
    if (r > lim) {
        *clipped = 1;
        return lim;
    }
    if (r < -lim - 1) {
        *clipped = 1;
        return -lim - 1;
    }
    return (int)r;
}

int ffm_gen_len(void)
{
    return gen_n;
}

int ffm_gen_i(int n)
{
    return (n >= 0 && n < gen_n) ? gen_i[n] : 0;
}

int ffm_gen_q(int n)
{
    return (n >= 0 && n < gen_n) ? gen_q[n] : 0;
}

/* unit-power OFDM symbol of random QPSK on every bin but DC; syms[k] keeps the
 * two sign bits of bin k when non-null */
static void ofdm_symbol(ffm_rng_t *rng, double *re, double *im, unsigned char *syms)
{
    double xr[FFM_N], xi[FFM_N];
    const double norm = 1.0 / sqrt(2.0 * (FFM_N - 1));
    int k, n;
    for (k = 0; k < FFM_N; k++) {
        unsigned bits = (unsigned)(ffm_rng_next_state(rng) >> 62);
        if (syms)
            syms[k] = (unsigned char)(k == 0 ? 0 : bits);
        xr[k] = k == 0 ? 0.0 : ((bits & 1u) ? -1.0 : 1.0);
        xi[k] = k == 0 ? 0.0 : ((bits & 2u) ? -1.0 : 1.0);
    }
    for (n = 0; n < FFM_N; n++) {
        double sr = 0.0, si = 0.0;
        for (k = 0; k < FFM_N; k++) {
            double a = 2.0 * FFM_PI * (double)((n * k) & (FFM_N - 1)) / FFM_N;
            double c = cos(a), s = sin(a);
            sr += xr[k] * c - xi[k] * s;
            si += xr[k] * s + xi[k] * c;
        }
        re[n] = sr * norm;
        im[n] = si * norm;
    }
}

int ffm_gen_ofdm12(double backoff_db)
{
    static ffm_rng_t rng;
    double re[FFM_N], im[FFM_N];
    double amp = ADC_FS * pow(10.0, -backoff_db / 20.0);
    int n, clips = 0;
    ffm_rng_seed_state(&rng, ((uint64_t)ffm_rng_u32() << 32) | ffm_rng_u32());
    ofdm_symbol(&rng, re, im, NULL);
    for (n = 0; n < FFM_N; n++) {
        int c = 0;
        gen_i[n] = clip_int(re[n] * amp, ADC_MAX, &c);
        gen_q[n] = clip_int(im[n] * amp, ADC_MAX, &c);
        clips += c;
    }
    gen_n = FFM_N;
    return clips;
}

void ffm_gen_tone16(int bin, double amp, double phase0)
{
    int n, c = 0;
    for (n = 0; n < FFM_N; n++) {
        double a = 2.0 * FFM_PI * (double)((n * bin) & (FFM_N - 1)) / FFM_N + phase0;
        gen_i[n] = clip_int(amp * cos(a), LOAD_MAX - 1, &c);
        gen_q[n] = clip_int(amp * sin(a), LOAD_MAX - 1, &c);
        if (gen_i[n] < -LOAD_MAX)
            gen_i[n] = -LOAD_MAX;
        if (gen_q[n] < -LOAD_MAX)
            gen_q[n] = -LOAD_MAX;
    }
    gen_n = FFM_N;
}

void ffm_gen_impulse16(int pos, int vi, int vq)
{
    int n;
    for (n = 0; n < FFM_N; n++) {
        gen_i[n] = n == pos ? vi : 0;
        gen_q[n] = n == pos ? vq : 0;
    }
    gen_n = FFM_N;
}

void ffm_gen_const16(int vi, int vq)
{
    int n;
    for (n = 0; n < FFM_N; n++) {
        gen_i[n] = vi;
        gen_q[n] = vq;
    }
    gen_n = FFM_N;
}

void ffm_gen_alt16(int vi, int vq)
{
    int n;
    for (n = 0; n < FFM_N; n++) {
        gen_i[n] = (n & 1) ? -vi : vi;
        gen_q[n] = (n & 1) ? -vq : vq;
    }
    gen_n = FFM_N;
}

void ffm_gen_random16(int lim)
{
    int n;
    for (n = 0; n < FFM_N; n++) {
        gen_i[n] = ffm_rng_range(-lim, lim);
        gen_q[n] = ffm_rng_range(-lim, lim);
    }
    gen_n = FFM_N;
}

int ffm_gen_frame(unsigned int seed, double snr_db, double cfo_spacings, double backoff_db,
                  int lead_in, int n_payload, int n_taps, int cp_len)
{
    ffm_rng_t rng;
    double *re, *im;
    double sre[FFM_N], sim[FFM_N];
    double amp = ADC_FS * pow(10.0, -backoff_db / 20.0);
    double sigma = amp * pow(10.0, -snr_db / 20.0) / sqrt(2.0);
    double pw = 0.0;
    int n, l, s, total, pos, c = 0;
    if (n_payload > PAY_MAX)
        n_payload = PAY_MAX;
    if (n_payload < 0)
        n_payload = 0;
    if (n_taps < 1)
        n_taps = 1;
    if (n_taps > TAPS_MAX)
        n_taps = TAPS_MAX;
    if (lead_in < 0)
        lead_in = 0;
    total = lead_in + SHORT_LEN * SHORT_REPS + 2 * FFM_N + n_payload * (FFM_N + cp_len) + TAIL_LEN;
    if (total > GEN_MAX)
        return -1;
    re = (double *)calloc((size_t)total, sizeof(double));
    im = (double *)calloc((size_t)total, sizeof(double));
    if (!re || !im) {
        free(re);
        free(im);
        return -1;
    }
    ffm_rng_seed_state(&rng, seed);
    /* short symbols: one random 64-sample symbol of unit power, repeated */
    for (n = 0; n < SHORT_LEN; n++) {
        sre[n] = ffm_rng_gauss_state(&rng) / sqrt(2.0);
        sim[n] = ffm_rng_gauss_state(&rng) / sqrt(2.0);
    }
    pos = lead_in;
    for (s = 0; s < SHORT_REPS; s++)
        for (n = 0; n < SHORT_LEN; n++, pos++) {
            re[pos] = sre[n];
            im[pos] = sim[n];
        }
    ofdm_symbol(&rng, sre, sim, NULL);
    for (s = 0; s < 2; s++)
        for (n = 0; n < FFM_N; n++, pos++) {
            re[pos] = sre[n];
            im[pos] = sim[n];
        }
    gen_b = pos;
    for (s = 0; s < n_payload; s++) {
        ofdm_symbol(&rng, sre, sim, gen_sym[s]);
        for (n = 0; n < cp_len; n++, pos++) {
            re[pos] = sre[FFM_N - cp_len + n];
            im[pos] = sim[FFM_N - cp_len + n];
        }
        for (n = 0; n < FFM_N; n++, pos++) {
            re[pos] = sre[n];
            im[pos] = sim[n];
        }
    }
    gen_nsym = n_payload;
    /* taps at delays 0, 3, 6, ...: the first 1, the others random, power 0.1^l,
     * normalized to unit total power */
    gen_ntaps = n_taps;
    for (l = 0; l < n_taps; l++) {
        double p = pow(0.1, l);
        tap_re[l] = l == 0 ? 1.0 : ffm_rng_gauss_state(&rng) * sqrt(p / 2.0);
        tap_im[l] = l == 0 ? 0.0 : ffm_rng_gauss_state(&rng) * sqrt(p / 2.0);
        pw += tap_re[l] * tap_re[l] + tap_im[l] * tap_im[l];
    }
    for (l = 0; l < n_taps; l++) {
        tap_re[l] /= sqrt(pw);
        tap_im[l] /= sqrt(pw);
    }
    gen_cfo = cfo_spacings / FFM_N;
    for (n = total - 1; n >= 0; n--) {
        double yr = 0.0, yi = 0.0, a, cr, ci;
        for (l = 0; l < n_taps; l++) {
            int m = n - l * TAP_SPACING;
            if (m < 0)
                break;
            yr += tap_re[l] * re[m] - tap_im[l] * im[m];
            yi += tap_re[l] * im[m] + tap_im[l] * re[m];
        }
        a = 2.0 * FFM_PI * gen_cfo * (double)n;
        cr = yr * cos(a) - yi * sin(a);
        ci = yr * sin(a) + yi * cos(a);
        re[n] = cr;
        im[n] = ci;
    }
    for (n = 0; n < total; n++) {
        gen_i[n] = clip_int(re[n] * amp + sigma * ffm_rng_gauss_state(&rng), ADC_MAX, &c);
        gen_q[n] = clip_int(im[n] * amp + sigma * ffm_rng_gauss_state(&rng), ADC_MAX, &c);
    }
    gen_n = total;
    free(re);
    free(im);
    return total;
}

int ffm_gen_boundary(void)
{
    return gen_b;
}

double ffm_gen_cfo(void)
{
    return gen_cfo;
}

int ffm_gen_qpsk(int sym, int bin)
{
    if (sym < 1 || sym > gen_nsym)
        return -1;
    return gen_sym[sym - 1][bin & (FFM_N - 1)];
}

void ffm_gen_chan(int bin, double *re, double *im)
{
    int l;
    *re = 0.0;
    *im = 0.0;
    for (l = 0; l < gen_ntaps; l++) {
        double a = -2.0 * FFM_PI * (double)bin * (double)(l * TAP_SPACING) / FFM_N;
        *re += tap_re[l] * cos(a) - tap_im[l] * sin(a);
        *im += tap_re[l] * sin(a) + tap_im[l] * cos(a);
    }
}

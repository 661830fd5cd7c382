/* volley-sync reference model: frame and channel generator (specification,
 * "Reference model", Generator). Our own pseudorandom preamble: four short
 * symbols, element C (three copies), payload symbols with a cyclic prefix. */
#include <math.h>
#include <stdlib.h>

#include "vsm.h"
#include "vsm_internal.h"

#define GEN_SHORT_N 64
#define GEN_SHORT_BAND 12
#define GEN_LONG_N 512
#define GEN_LONG_BAND 200
#define GEN_N_SHORT 4
#define GEN_N_C 3
#define GEN_TAIL 2048
#define GEN_MAX_TAPS 4
#define GEN_MAX_DELAY 7
#define GEN_FULL_POS 2047
#define GEN_FULL_NEG (-2048)

static const double gen_pi = 3.14159265358979323846;
static const double gen_sqrt2 = 1.41421356237309504880;
static const double gen_sqrt1_2 = 0.70710678118654752440;

static int32_t *gen_i;
static int32_t *gen_q;
static int gen_len;
static int gen_cap;
static int gen_truth_boundary = -1;
static double gen_truth_cfo;

static void gen_alloc(int n)
{
    if (n > gen_cap) {
        free(gen_i);
        free(gen_q);
        gen_i = (int32_t *)malloc(sizeof(int32_t) * (size_t)n);
        gen_q = (int32_t *)malloc(sizeof(int32_t) * (size_t)n);
        gen_cap = (gen_i && gen_q) ? n : 0;
    }
    gen_len = gen_cap >= n ? n : 0;
}

/* Complex working buffer of the clean signal before quantization. */
typedef struct {
    double *re;
    double *im;
    int n;
} cbuf_t;

static void cbuf_init(cbuf_t *b, int n)
{
    int k;
    b->re = (double *)malloc(sizeof(double) * (size_t)(n > 0 ? n : 1));
    b->im = (double *)malloc(sizeof(double) * (size_t)(n > 0 ? n : 1));
    b->n = n;
    for (k = 0; k < n; k++) {
        b->re[k] = 0.0;
        b->im[k] = 0.0;
    }
}

static void cbuf_free(cbuf_t *b)
{
    free(b->re);
    free(b->im);
    b->re = 0;
    b->im = 0;
}

/* One OFDM symbol: N-point inverse DFT of random QPSK on subcarriers
 * +-1 .. +-band, scaled to unit mean power, written at out[pos .. pos+N-1]. */
static void ofdm_symbol(vsm_rng_t *rng, int n_pt, int band, double *out_re, double *out_im)
{
    double xr[2 * GEN_LONG_BAND];
    double xi[2 * GEN_LONG_BAND];
    int bins[2 * GEN_LONG_BAND];
    int n_car = 0;
    int k, t;
    const double scale = 1.0 / sqrt((double)(2 * band));
    for (k = -band; k <= band; k++) {
        uint64_t bits;
        if (k == 0)
            continue;
        bits = vsm_rng_next(rng) >> 62;
        xr[n_car] = (bits & 1u) ? -gen_sqrt1_2 : gen_sqrt1_2;
        xi[n_car] = (bits & 2u) ? -gen_sqrt1_2 : gen_sqrt1_2;
        bins[n_car] = (k + n_pt) % n_pt;
        n_car++;
    }
    for (t = 0; t < n_pt; t++) {
        double sr = 0.0, si = 0.0;
        for (k = 0; k < n_car; k++) {
            int m = (bins[k] * t) % n_pt;
            double c = cos(2.0 * gen_pi * m / n_pt);
            double s = sin(2.0 * gen_pi * m / n_pt);
            sr += xr[k] * c - xi[k] * s;
            si += xr[k] * s + xi[k] * c;
        }
        out_re[t] = sr * scale;
        out_im[t] = si * scale;
    }
}

/* Channel taps: tap 0 at delay 0, the others at distinct random delays 1..7
 * with amplitude 0.5^k and random phase; normalized to unit power. */
static void make_taps(vsm_rng_t *rng, int n_taps, double *h_re, double *h_im)
{
    int used[GEN_MAX_DELAY + 1];
    int k;
    double pw = 0.0, amp = 1.0, norm;
    for (k = 0; k <= GEN_MAX_DELAY; k++) {
        used[k] = 0;
        h_re[k] = 0.0;
        h_im[k] = 0.0;
    }
    used[0] = 1;
    for (k = 0; k < n_taps; k++) {
        int d = 0;
        double ph;
        if (k > 0) {
            do {
                d = 1 + (int)(vsm_rng_next(rng) % GEN_MAX_DELAY);
            } while (used[d]);
            used[d] = 1;
        }
        ph = 2.0 * gen_pi * vsm_rng_uniform(rng);
        h_re[d] = amp * cos(ph);
        h_im[d] = amp * sin(ph);
        pw += amp * amp;
        amp *= 0.5;
    }
    norm = 1.0 / sqrt(pw);
    for (k = 0; k <= GEN_MAX_DELAY; k++) {
        h_re[k] *= norm;
        h_im[k] *= norm;
    }
}

static int32_t quantize(double v)
{
    double r = floor(v + 0.5);
    if (r > GEN_FULL_POS)
        r = GEN_FULL_POS;
    if (r < GEN_FULL_NEG)
        r = GEN_FULL_NEG;
    return (int32_t)r;
}

/* Channel and front end: multipath h on the clean signal, the carrier offset
 * exp(j 2 pi f k), complex AWGN of the given rms per component over the whole
 * stream, rounding and clipping. The signal amplitude is sqrt(2) * rms. */
static void channel_out(vsm_rng_t *rng, const cbuf_t *sig, const double *h_re, const double *h_im,
                        double cfo_spacings, double rms, double noise_rms)
{
    const double f = cfo_spacings / GEN_LONG_N;
    const double amp = rms * gen_sqrt2;
    int k, d;
    gen_alloc(sig->n);
    for (k = 0; k < gen_len; k++) {
        double yr = 0.0, yi = 0.0, c, s, ph, fr;
        for (d = 0; d <= GEN_MAX_DELAY && d <= k; d++) {
            double sr = sig->re[k - d], si = sig->im[k - d];
            yr += h_re[d] * sr - h_im[d] * si;
            yi += h_re[d] * si + h_im[d] * sr;
        }
        /* the phase of sample k, kept in [0, 1) cycles before the cosine */
        fr = f * (double)k;
        fr -= floor(fr);
        ph = 2.0 * gen_pi * fr;
        c = cos(ph);
        s = sin(ph);
        yr *= amp;
        yi *= amp;
        {
            double zr = yr * c - yi * s;
            double zi = yr * s + yi * c;
            double nr = noise_rms * vsm_rng_gauss(rng);
            double ni = noise_rms * vsm_rng_gauss(rng);
            gen_i[k] = quantize(zr + nr);
            gen_q[k] = quantize(zi + ni);
        }
    }
}

static double noise_rms_of(double rms, double snr_db)
{
    return rms / sqrt(pow(10.0, snr_db / 10.0));
}

int vsm_gen_frame(unsigned int seed, double snr_db, double cfo_spacings, double rms, int lead_in,
                  int n_payload, int n_taps)
{
    vsm_rng_t rng;
    cbuf_t sig;
    double h_re[GEN_MAX_DELAY + 1], h_im[GEN_MAX_DELAY + 1];
    double sym_re[GEN_LONG_N], sym_im[GEN_LONG_N];
    int total, pos, k, c, m;
    if (lead_in < 0)
        lead_in = 0;
    if (n_payload < 0)
        n_payload = 0;
    if (n_taps < 1)
        n_taps = 1;
    if (n_taps > GEN_MAX_TAPS)
        n_taps = GEN_MAX_TAPS;
    total = lead_in + GEN_N_SHORT * GEN_SHORT_N + GEN_N_C * GEN_LONG_N +
            n_payload * (GEN_LONG_N + VSM_CP_LEN) + GEN_TAIL;
    vsm_rng_seed(&rng, (uint64_t)seed);
    cbuf_init(&sig, total);
    pos = lead_in;
    ofdm_symbol(&rng, GEN_SHORT_N, GEN_SHORT_BAND, sym_re, sym_im);
    for (c = 0; c < GEN_N_SHORT; c++)
        for (k = 0; k < GEN_SHORT_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    ofdm_symbol(&rng, GEN_LONG_N, GEN_LONG_BAND, sym_re, sym_im);
    for (c = 0; c < GEN_N_C; c++)
        for (k = 0; k < GEN_LONG_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    for (m = 0; m < n_payload; m++) {
        ofdm_symbol(&rng, GEN_LONG_N, GEN_LONG_BAND, sym_re, sym_im);
        for (k = GEN_LONG_N - VSM_CP_LEN; k < GEN_LONG_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
        for (k = 0; k < GEN_LONG_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    }
    make_taps(&rng, n_taps, h_re, h_im);
    channel_out(&rng, &sig, h_re, h_im, cfo_spacings, rms, noise_rms_of(rms, snr_db));
    cbuf_free(&sig);
    gen_truth_boundary = lead_in + GEN_N_SHORT * GEN_SHORT_N + GEN_N_C * GEN_LONG_N;
    gen_truth_cfo = cfo_spacings;
    return gen_len;
}

int vsm_gen_noise(unsigned int seed, double rms, int n)
{
    vsm_rng_t rng;
    int k;
    vsm_rng_seed(&rng, (uint64_t)seed);
    gen_alloc(n > 0 ? n : 0);
    for (k = 0; k < gen_len; k++) {
        double nr = rms * vsm_rng_gauss(&rng);
        double ni = rms * vsm_rng_gauss(&rng);
        gen_i[k] = quantize(nr);
        gen_q[k] = quantize(ni);
    }
    gen_truth_boundary = -1;
    gen_truth_cfo = 0.0;
    return gen_len;
}

int vsm_gen_tone(double cfo_spacings, double rms, int n)
{
    const double f = cfo_spacings / GEN_LONG_N;
    const double amp = rms * gen_sqrt2;
    int k;
    gen_alloc(n > 0 ? n : 0);
    for (k = 0; k < gen_len; k++) {
        double fr = f * (double)k;
        fr -= floor(fr);
        gen_i[k] = quantize(amp * cos(2.0 * gen_pi * fr));
        gen_q[k] = quantize(amp * sin(2.0 * gen_pi * fr));
    }
    gen_truth_boundary = -1;
    gen_truth_cfo = cfo_spacings;
    return gen_len;
}

int vsm_gen_short_only(unsigned int seed, double snr_db, double cfo_spacings, double rms, int lead_in,
                       int tail)
{
    vsm_rng_t rng;
    cbuf_t sig;
    double h_re[GEN_MAX_DELAY + 1], h_im[GEN_MAX_DELAY + 1];
    double sym_re[GEN_SHORT_N], sym_im[GEN_SHORT_N];
    int total, pos, k, c;
    if (lead_in < 0)
        lead_in = 0;
    if (tail < 0)
        tail = 0;
    total = lead_in + GEN_N_SHORT * GEN_SHORT_N + tail;
    vsm_rng_seed(&rng, (uint64_t)seed);
    cbuf_init(&sig, total);
    pos = lead_in;
    ofdm_symbol(&rng, GEN_SHORT_N, GEN_SHORT_BAND, sym_re, sym_im);
    for (c = 0; c < GEN_N_SHORT; c++)
        for (k = 0; k < GEN_SHORT_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    make_taps(&rng, 1, h_re, h_im);
    channel_out(&rng, &sig, h_re, h_im, cfo_spacings, rms, noise_rms_of(rms, snr_db));
    cbuf_free(&sig);
    gen_truth_boundary = -1;
    gen_truth_cfo = cfo_spacings;
    return gen_len;
}

int vsm_gen_sample(int k)
{
    if (k < 0 || k >= gen_len)
        return 0;
    return (int)((((uint32_t)gen_q[k] & 0xFFFu) << 12) | ((uint32_t)gen_i[k] & 0xFFFu));
}

int vsm_gen_boundary(void)
{
    return gen_truth_boundary;
}

double vsm_gen_cfo(void)
{
    return gen_truth_cfo;
}

int vsm_gen_length(void)
{
    return gen_len;
}

const int32_t *vsm_gen_stream_i(void)
{
    return gen_i;
}

const int32_t *vsm_gen_stream_q(void)
{
    return gen_q;
}

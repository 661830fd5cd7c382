/* volley-sync reference model: frame and channel generator (specification,
 * "Reference model", Generator and Mains switching transients). Our own
 * pseudorandom preamble: four short symbols, element C (three copies), payload
 * symbols with a cyclic prefix; impulses, ringing and bursts on the noise floor.
 * Optionally a fixed preamble, the same for every frame, and the frame's truth. */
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

/* Fixed preamble (off by default, so that every existing stream is unchanged): the
 * short symbol and element C come from a generator of their own seed, the same for
 * every frame; payload, taps and noise from the frame's seed. */
static int gen_fixed_on;
static unsigned int gen_fixed_seed;

/* Truth of the latest frame: QPSK symbols by bin of element C (part 0) and of each
 * payload symbol (part m >= 1), 0xFF off the used subcarriers, and the taps. */
#define GEN_SYM_OFF 0xFFu
static unsigned char *gen_sym;
static int gen_sym_parts;
static int gen_sym_cap;
static double gen_tap_re[GEN_MAX_DELAY + 1];
static double gen_tap_im[GEN_MAX_DELAY + 1];

/* The truth of the transients of the current stream. */
typedef struct {
    int cls, start, len;
    double level_db, tau, freq, phi;
} gen_tr_t;

static gen_tr_t *gen_tr;
static int gen_tr_n;
static int gen_tr_cap;

/* A new stream: the truth of the previous one is gone. */
static void tr_clear(void)
{
    gen_tr_n = 0;
    gen_sym_parts = 0;
}

static gen_tr_t *tr_add(void)
{
    if (gen_tr_n >= gen_tr_cap) {
        int cap = gen_tr_cap ? 2 * gen_tr_cap : 64;
        gen_tr_t *p = (gen_tr_t *)realloc(gen_tr, sizeof(gen_tr_t) * (size_t)cap);
        if (!p)
            return 0;
        gen_tr = p;
        gen_tr_cap = cap;
    }
    return &gen_tr[gen_tr_n++];
}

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
 * +-1 .. +-band, scaled to unit mean power, written at out[pos .. pos+N-1]. With
 * syms non-null, syms[bin] keeps the two sign bits of each used bin (N entries,
 * GEN_SYM_OFF elsewhere); the draws are the same either way. */
static void ofdm_symbol(vsm_rng_t *rng, int n_pt, int band, double *out_re, double *out_im,
                        unsigned char *syms)
{
    double xr[2 * GEN_LONG_BAND];
    double xi[2 * GEN_LONG_BAND];
    int bins[2 * GEN_LONG_BAND];
    int n_car = 0;
    int k, t;
    const double scale = 1.0 / sqrt((double)(2 * band));
    if (syms)
        for (k = 0; k < n_pt; k++)
            syms[k] = GEN_SYM_OFF;
    for (k = -band; k <= band; k++) {
        uint64_t bits;
        if (k == 0)
            continue;
        bits = vsm_rng_next(rng) >> 62;
        xr[n_car] = (bits & 1u) ? -gen_sqrt1_2 : gen_sqrt1_2;
        xi[n_car] = (bits & 2u) ? -gen_sqrt1_2 : gen_sqrt1_2;
        bins[n_car] = (k + n_pt) % n_pt;
        if (syms)
            syms[bins[n_car]] = (unsigned char)bits;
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
        gen_tap_re[k] = h_re[k];
        gen_tap_im[k] = h_im[k];
    }
}

/* Room for the truth of element C and n_payload symbols; on failure no truth is
 * kept (the stream is unaffected). */
static unsigned char *sym_alloc(int n_payload)
{
    int parts = 1 + n_payload;
    if (parts > gen_sym_cap) {
        unsigned char *p = (unsigned char *)realloc(gen_sym, (size_t)parts * GEN_LONG_N);
        if (!p) {
            gen_sym_parts = 0;
            return 0;
        }
        gen_sym = p;
        gen_sym_cap = parts;
    }
    gen_sym_parts = parts;
    return gen_sym;
}

static unsigned char *sym_part(int part)
{
    return (gen_sym && part < gen_sym_parts) ? gen_sym + (size_t)part * GEN_LONG_N : 0;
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
 * exp(j 2 pi f k), then the transients (extra, in LSB, if any), complex AWGN of
 * the given rms per component over the whole stream, rounding and clipping. The
 * signal amplitude is sqrt(2) * rms. */
static void channel_out(vsm_rng_t *rng, const cbuf_t *sig, const double *h_re, const double *h_im,
                        double cfo_spacings, double rms, double noise_rms, const cbuf_t *extra)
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
            if (extra) {
                zr += extra->re[k];
                zi += extra->im[k];
            }
            gen_i[k] = quantize(zr + nr);
            gen_q[k] = quantize(zi + ni);
        }
    }
}

static double noise_rms_of(double rms, double snr_db)
{
    return rms / sqrt(pow(10.0, snr_db / 10.0));
}

/* A frame from an already seeded generator, with the transients in extra
 * (NULL: none) added before the noise. */
static int gen_frame_core(vsm_rng_t *rng, double snr_db, double cfo_spacings, double rms, int lead_in,
                          int n_payload, int n_taps, const cbuf_t *extra)
{
    cbuf_t sig;
    double h_re[GEN_MAX_DELAY + 1], h_im[GEN_MAX_DELAY + 1];
    double sym_re[GEN_LONG_N], sym_im[GEN_LONG_N];
    vsm_rng_t pre_rng;
    vsm_rng_t *pre = gen_fixed_on ? &pre_rng : rng;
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
    cbuf_init(&sig, total);
    pos = lead_in;
    sym_alloc(n_payload);
    if (gen_fixed_on)
        vsm_rng_seed(&pre_rng, (uint64_t)gen_fixed_seed);
    ofdm_symbol(pre, GEN_SHORT_N, GEN_SHORT_BAND, sym_re, sym_im, 0);
    for (c = 0; c < GEN_N_SHORT; c++)
        for (k = 0; k < GEN_SHORT_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    ofdm_symbol(pre, GEN_LONG_N, GEN_LONG_BAND, sym_re, sym_im, sym_part(0));
    for (c = 0; c < GEN_N_C; c++)
        for (k = 0; k < GEN_LONG_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    for (m = 0; m < n_payload; m++) {
        ofdm_symbol(rng, GEN_LONG_N, GEN_LONG_BAND, sym_re, sym_im, sym_part(1 + m));
        for (k = GEN_LONG_N - VSM_CP_LEN; k < GEN_LONG_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
        for (k = 0; k < GEN_LONG_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    }
    make_taps(rng, n_taps, h_re, h_im);
    channel_out(rng, &sig, h_re, h_im, cfo_spacings, rms, noise_rms_of(rms, snr_db),
                extra && extra->n == total ? extra : 0);
    cbuf_free(&sig);
    gen_truth_boundary = lead_in + GEN_N_SHORT * GEN_SHORT_N + GEN_N_C * GEN_LONG_N;
    gen_truth_cfo = cfo_spacings;
    return gen_len;
}

static int frame_length(int lead_in, int n_payload)
{
    return lead_in + GEN_N_SHORT * GEN_SHORT_N + GEN_N_C * GEN_LONG_N +
           n_payload * (GEN_LONG_N + VSM_CP_LEN) + GEN_TAIL;
}

int vsm_gen_frame(unsigned int seed, double snr_db, double cfo_spacings, double rms, int lead_in,
                  int n_payload, int n_taps)
{
    vsm_rng_t rng;
    tr_clear();
    vsm_rng_seed(&rng, (uint64_t)seed);
    return gen_frame_core(&rng, snr_db, cfo_spacings, rms, lead_in, n_payload, n_taps, 0);
}

/* ------------------------------------------------------------ transients */

/* The class parameters and the phase of one transient, drawn in the order level,
 * length or tau, f, phase; the length of a ringing follows from tau and level. */
static void tr_draw(vsm_rng_t *rng, int cls, gen_tr_t *t)
{
    double u;
    t->cls = cls;
    t->tau = 0.0;
    t->freq = 0.0;
    t->phi = 0.0;
    switch (cls) {
    case VSM_TR_IMPULSE:
        t->level_db = 20.0 + 30.0 * vsm_rng_uniform(rng);
        t->len = 1 + (int)(vsm_rng_next(rng) % 8);
        t->phi = 2.0 * gen_pi * vsm_rng_uniform(rng);
        break;
    case VSM_TR_RINGING:
        t->level_db = 10.0 + 30.0 * vsm_rng_uniform(rng);
        u = vsm_rng_uniform(rng);
        t->tau = 4.0 * exp(u * log(256.0 / 4.0));
        t->freq = -0.4 + 0.8 * vsm_rng_uniform(rng);
        t->phi = 2.0 * gen_pi * vsm_rng_uniform(rng);
        /* where the envelope A e^(-k/tau) meets the noise floor sigma */
        t->len = (int)ceil(t->tau * log(pow(10.0, t->level_db / 20.0)));
        break;
    case VSM_TR_BURST:
        t->level_db = 10.0 + 30.0 * vsm_rng_uniform(rng);
        u = vsm_rng_uniform(rng);
        t->len = (int)floor(16.0 * exp(u * log(1000.0 / 16.0)) + 0.5);
        break;
    default:
        t->level_db = 0.0;
        t->len = 0;
        break;
    }
}

int vsm_gen_test_wave(int cls, double level_db, double tau, double freq, double phi, int len,
                      vsm_rng_t *rng, double *re, double *im, int n)
{
    const double amp = pow(10.0, level_db / 20.0);
    int k;
    if (len > n)
        len = n;
    for (k = 0; k < len; k++) {
        switch (cls) {
        case VSM_TR_IMPULSE:
            re[k] = amp * cos(phi);
            im[k] = amp * sin(phi);
            break;
        case VSM_TR_RINGING: {
            double env = amp * exp(-(double)k / tau);
            double ph = 2.0 * gen_pi * freq * (double)k + phi;
            re[k] = env * cos(ph);
            im[k] = env * sin(ph);
            break;
        }
        case VSM_TR_BURST:
            re[k] = amp * gen_sqrt1_2 * vsm_rng_gauss(rng);
            im[k] = amp * gen_sqrt1_2 * vsm_rng_gauss(rng);
            break;
        default:
            re[k] = 0.0;
            im[k] = 0.0;
            break;
        }
    }
    return len < 0 ? 0 : len;
}

/* Add transient t (its waveform noise drawn now) to buf, scaled to the noise
 * floor sigma. */
static void tr_place(vsm_rng_t *rng, const gen_tr_t *t, double sigma, cbuf_t *buf)
{
    double *re, *im;
    int k, len;
    if (t->len <= 0 || t->start < 0)
        return;
    re = (double *)malloc(sizeof(double) * (size_t)t->len);
    im = (double *)malloc(sizeof(double) * (size_t)t->len);
    if (!re || !im) {
        free(re);
        free(im);
        return;
    }
    len = vsm_gen_test_wave(t->cls, t->level_db, t->tau, t->freq, t->phi, t->len, rng, re, im, t->len);
    for (k = 0; k < len && t->start + k < buf->n; k++) {
        buf->re[t->start + k] += sigma * re[k];
        buf->im[t->start + k] += sigma * im[k];
    }
    free(re);
    free(im);
}

int vsm_gen_transients(unsigned int seed, int cls, int count, double rms, int lead_in)
{
    vsm_rng_t rng;
    cbuf_t sig;
    int *start;
    int k, total;
    const double sigma = rms * gen_sqrt2;
    tr_clear();
    if (cls < VSM_TR_IMPULSE || cls > VSM_TR_NONE || rms < 0.0) {
        gen_alloc(0);
        gen_truth_boundary = -1;
        gen_truth_cfo = 0.0;
        return 0;
    }
    if (count < 0)
        count = 0;
    if (lead_in < 0)
        lead_in = 0;
    vsm_rng_seed(&rng, (uint64_t)seed);
    /* the spacings first, so that every class (and plain noise) of one seed and
     * count has the same length */
    start = (int *)malloc(sizeof(int) * (size_t)(count > 0 ? count : 1));
    if (!start) {
        gen_alloc(0);
        return 0;
    }
    for (k = 0; k < count; k++)
        start[k] = k == 0 ? lead_in
                          : start[k - 1] + VSM_TRAIN_PERIOD +
                                (int)(vsm_rng_next(&rng) % (2 * VSM_TRAIN_JITTER + 1)) - VSM_TRAIN_JITTER;
    total = (count > 0 ? start[count - 1] + VSM_TRAIN_PERIOD : lead_in) + GEN_TAIL;
    cbuf_init(&sig, total);
    if (cls != VSM_TR_NONE)
        for (k = 0; k < count; k++) {
            gen_tr_t *t = tr_add();
            gen_tr_t tmp;
            if (!t)
                t = &tmp;
            tr_draw(&rng, cls, t);
            t->start = start[k];
            tr_place(&rng, t, sigma, &sig);
        }
    gen_alloc(total);
    for (k = 0; k < gen_len; k++) {
        double nr = rms * vsm_rng_gauss(&rng);
        double ni = rms * vsm_rng_gauss(&rng);
        gen_i[k] = quantize(sig.re[k] + nr);
        gen_q[k] = quantize(sig.im[k] + ni);
    }
    cbuf_free(&sig);
    free(start);
    gen_truth_boundary = -1;
    gen_truth_cfo = 0.0;
    return gen_len;
}

int vsm_gen_frame_after(unsigned int seed, double snr_db, double cfo_spacings, double rms, int lead_in,
                        int n_payload, int n_taps, int cls, int gap)
{
    vsm_rng_t rng;
    cbuf_t extra;
    gen_tr_t t;
    int len;
    tr_clear();
    if (lead_in < 0)
        lead_in = 0;
    if (n_payload < 0)
        n_payload = 0;
    if (gap < 0)
        gap = 0;
    vsm_rng_seed(&rng, (uint64_t)seed);
    if (cls < VSM_TR_IMPULSE || cls >= VSM_TR_NONE)
        return gen_frame_core(&rng, snr_db, cfo_spacings, rms, lead_in, n_payload, n_taps, 0);
    tr_draw(&rng, cls, &t);
    /* the transient's last sample lies gap samples before the short section at
     * index lead_in: lengthen the lead-in until it fits from index 0 */
    if (lead_in < gap + t.len - 1)
        lead_in = gap + t.len - 1;
    t.start = lead_in - gap - t.len + 1;
    cbuf_init(&extra, frame_length(lead_in, n_payload));
    tr_place(&rng, &t, noise_rms_of(rms, snr_db) * gen_sqrt2, &extra);
    len = gen_frame_core(&rng, snr_db, cfo_spacings, rms, lead_in, n_payload, n_taps, &extra);
    cbuf_free(&extra);
    {
        gen_tr_t *slot = tr_add();
        if (slot)
            *slot = t;
    }
    return len;
}

int vsm_gen_transient_info(int k, int *start, int *len, double *level_db, double *tau, double *freq)
{
    const gen_tr_t *t = (k >= 0 && k < gen_tr_n) ? &gen_tr[k] : 0;
    if (start)
        *start = t ? t->start : 0;
    if (len)
        *len = t ? t->len : 0;
    if (level_db)
        *level_db = t ? t->level_db : 0.0;
    if (tau)
        *tau = t ? t->tau : 0.0;
    if (freq)
        *freq = t ? t->freq : 0.0;
    return t ? t->cls : -1;
}

int vsm_gen_noise(unsigned int seed, double rms, int n)
{
    vsm_rng_t rng;
    int k;
    tr_clear();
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
    tr_clear();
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
    tr_clear();
    vsm_rng_seed(&rng, (uint64_t)seed);
    cbuf_init(&sig, total);
    pos = lead_in;
    ofdm_symbol(&rng, GEN_SHORT_N, GEN_SHORT_BAND, sym_re, sym_im, 0);
    for (c = 0; c < GEN_N_SHORT; c++)
        for (k = 0; k < GEN_SHORT_N; k++, pos++) {
            sig.re[pos] = sym_re[k];
            sig.im[pos] = sym_im[k];
        }
    make_taps(&rng, 1, h_re, h_im);
    channel_out(&rng, &sig, h_re, h_im, cfo_spacings, rms, noise_rms_of(rms, snr_db), 0);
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

void vsm_gen_fixed_preamble(int on, unsigned int preamble_seed)
{
    gen_fixed_on = on != 0;
    gen_fixed_seed = preamble_seed;
}

int vsm_gen_symbol(int part, int bin)
{
    const unsigned char *p = (part >= 0 && bin >= 0 && bin < GEN_LONG_N) ? sym_part(part) : 0;
    if (!p || p[bin] == GEN_SYM_OFF)
        return -1;
    return (int)p[bin];
}

void vsm_gen_tap(int d, double *re, double *im)
{
    int in = d >= 0 && d <= GEN_MAX_DELAY;
    if (re)
        *re = in ? gen_tap_re[d] : 0.0;
    if (im)
        *im = in ? gen_tap_im[d] : 0.0;
}

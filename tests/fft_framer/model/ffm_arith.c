/* fft_framer reference model: bit-true arithmetic (fft_framer specification,
 * "Bit-true arithmetic"): quarter-wave table, derotation phase and rotator, the
 * radix-2 decimation-in-frequency transform with block floating point, and the
 * double-precision DFT of the same loaded values that scores it. */
#include <math.h>
#include <string.h>

#include "ffm.h"
#include "ffm_internal.h"

#define QS_ONE (1 << 14)

typedef struct {
    int in_i[FFM_N], in_q[FFM_N];   /* loaded values y, before the inverse swap */
    int out_i[FFM_N], out_q[FFM_N]; /* bins in natural order, after the output swap */
    double ref_re[FFM_N], ref_im[FFM_N];
    int sh[FFM_LOG2];
    int exponent;
    int max_norm;
    int max_store;
    int inverse;
} ffm_slot_t;

static ffm_slot_t slots[FFM_SLOTS + 1]; /* the last one is the block model's */
static int qtab[FFM_QTAB_LEN];
static int qtab_done;

/* floor(x / 2^sh), the specification's >>> */
static int64_t asr(int64_t x, int sh)
{
    return x >= 0 ? (x >> sh) : ~((~x) >> sh);
}

static int imax(int a, int b)
{
    return a > b ? a : b;
}

static int iabs(int a)
{
    return a < 0 ? -a : a;
}

static void qtab_init(void)
{
    int m;
    if (qtab_done)
        return;
    for (m = 0; m < FFM_QTAB_LEN; m++)
        qtab[m] = (int)floor(QS_ONE * sin(2.0 * FFM_PI * (double)m / FFM_N) + 0.5);
    qtab_done = 1;
}

int ffm_qs(int m)
{
    qtab_init();
    if (m < 0 || m >= FFM_QTAB_LEN)
        return 0;
    return qtab[m];
}

void ffm_coef(int k, int *c, int *s)
{
    int q, r;
    qtab_init();
    k &= FFM_N - 1;
    q = k >> 7;
    r = k & 127;
    switch (q) {
    case 0:
        *c = qtab[128 - r];
        *s = qtab[r];
        break;
    case 1:
        *c = -qtab[r];
        *s = qtab[128 - r];
        break;
    case 2:
        *c = -qtab[128 - r];
        *s = -qtab[r];
        break;
    default:
        *c = qtab[r];
        *s = -qtab[128 - r];
        break;
    }
}

int ffm_phase(int cfo, long long d)
{
    int64_t dm = (int64_t)(d % FFM_PH_MOD);
    int64_t p = (-(int64_t)cfo * dm) % FFM_PH_MOD;
    if (p < 0)
        p += FFM_PH_MOD;
    return (int)p;
}

int ffm_phase_next(int phi, int cfo)
{
    int64_t p = ((int64_t)phi - (int64_t)cfo) % FFM_PH_MOD;
    if (p < 0)
        p += FFM_PH_MOD;
    return (int)p;
}

int ffm_rot_index(int phi)
{
    return (int)((((int64_t)phi + (1 << 15)) >> 16) & (FFM_N - 1));
}

void ffm_rotate(int i, int q, int phi, int *yi, int *yq)
{
    int c, s;
    ffm_coef(ffm_rot_index(phi), &c, &s);
    *yi = (int)asr((int64_t)i * c - (int64_t)q * s + (1 << 10), 11);
    *yq = (int)asr((int64_t)i * s + (int64_t)q * c + (1 << 10), 11);
}

double ffm_rot_err(int i, int q, int phi)
{
    int yi, yq;
    double ang = 2.0 * FFM_PI * (double)phi / FFM_PH_MOD;
    double ei = 8.0 * ((double)i * cos(ang) - (double)q * sin(ang));
    double eq = 8.0 * ((double)i * sin(ang) + (double)q * cos(ang));
    ffm_rotate(i, q, phi, &yi, &yq);
    return hypot((double)yi - ei, (double)yq - eq);
}

int ffm_cls(int v)
{
    if (v < -(1 << 14) || v > (1 << 14) - 1)
        return 2;
    if (v < -(1 << 13) || v > (1 << 13) - 1)
        return 1;
    return 0;
}

int ffm_bitrev(int x)
{
    int y = 0, b;
    for (b = 0; b < FFM_LOG2; b++)
        if (x & (1 << b))
            y |= 1 << (FFM_LOG2 - 1 - b);
    return y;
}

static int cls_set(const int *vi, const int *vq)
{
    int n, c = 0;
    for (n = 0; n < FFM_N; n++)
        c = imax(c, imax(ffm_cls(vi[n]), ffm_cls(vq[n])));
    return c;
}

static int nrm(int u, int sh)
{
    if (sh == 0)
        return u;
    return (int)asr((int64_t)u + (1 << (sh - 1)), sh);
}

static ffm_slot_t *slot_of(int slot)
{
    if (slot < 0 || slot > FFM_SLOT_BLK)
        slot = 0;
    return &slots[slot];
}

void ffm_fft_put(int slot, int n, int yi, int yq)
{
    ffm_slot_t *sl = slot_of(slot);
    if (n < 0 || n >= FFM_N)
        return;
    sl->in_i[n] = yi;
    sl->in_q[n] = yq;
}

void ffm_fft_in(int slot, int n, int *yi, int *yq)
{
    ffm_slot_t *sl = slot_of(slot);
    n &= FFM_N - 1;
    *yi = sl->in_i[n];
    *yq = sl->in_q[n];
}

static void dft_ref(ffm_slot_t *sl)
{
    static double cs[FFM_N], sn[FFM_N];
    static int init;
    int n, k;
    double sign = sl->inverse ? 1.0 : -1.0;
    if (!init) {
        for (n = 0; n < FFM_N; n++) {
            cs[n] = cos(2.0 * FFM_PI * n / FFM_N);
            sn[n] = sin(2.0 * FFM_PI * n / FFM_N);
        }
        init = 1;
    }
    for (k = 0; k < FFM_N; k++) {
        double re = 0.0, im = 0.0;
        for (n = 0; n < FFM_N; n++) {
            int m = (n * k) & (FFM_N - 1);
            double c = cs[m], s = sign * sn[m];
            re += sl->in_i[n] * c - sl->in_q[n] * s;
            im += sl->in_i[n] * s + sl->in_q[n] * c;
        }
        sl->ref_re[k] = re;
        sl->ref_im[k] = im;
    }
}

int ffm_fft_run(int slot, int inverse)
{
    ffm_slot_t *sl = slot_of(slot);
    int vi[FFM_N], vq[FFM_N];
    int n, s, j, k, e_sum = 0, sh;
    qtab_init();
    sl->inverse = inverse ? 1 : 0;
    sl->max_norm = 0;
    sl->max_store = 0;
    for (n = 0; n < FFM_N; n++) {
        vi[n] = sl->inverse ? sl->in_q[n] : sl->in_i[n];
        vq[n] = sl->inverse ? sl->in_i[n] : sl->in_q[n];
        sl->max_store = imax(sl->max_store, imax(iabs(vi[n]), iabs(vq[n])));
    }
    sh = cls_set(vi, vq);
    for (s = 0; s < FFM_LOG2; s++) {
        int h = 256 >> s;
        sl->sh[s] = sh;
        e_sum += sh;
        for (j = 0; j < FFM_N / 2; j++) {
            int g = j >> (8 - s), p = j % h;
            int a = 2 * h * g + p, b = a + h, e = p << s;
            int ar = nrm(vi[a], sh), ai = nrm(vq[a], sh);
            int br = nrm(vi[b], sh), bi = nrm(vq[b], sh);
            int dr = ar - br, di = ai - bi, c, sn;
            sl->max_norm = imax(sl->max_norm, imax(imax(iabs(ar), iabs(ai)), imax(iabs(br), iabs(bi))));
            ffm_coef(e, &c, &sn);
            vi[a] = ar + br;
            vq[a] = ai + bi;
            vi[b] = (int)asr((int64_t)dr * c + (int64_t)di * sn + (1 << 13), 14);
            vq[b] = (int)asr((int64_t)di * c - (int64_t)dr * sn + (1 << 13), 14);
            sl->max_store = imax(sl->max_store, imax(imax(iabs(vi[a]), iabs(vq[a])),
                                                     imax(iabs(vi[b]), iabs(vq[b]))));
        }
        sh = cls_set(vi, vq);
    }
    sl->exponent = e_sum;
    for (k = 0; k < FFM_N; k++) {
        int x = ffm_bitrev(k);
        sl->out_i[k] = sl->inverse ? vq[x] : vi[x];
        sl->out_q[k] = sl->inverse ? vi[x] : vq[x];
    }
    dft_ref(sl);
    return e_sum;
}

void ffm_fft_get(int slot, int k, int *oi, int *oq)
{
    ffm_slot_t *sl = slot_of(slot);
    k &= FFM_N - 1;
    *oi = sl->out_i[k];
    *oq = sl->out_q[k];
}

int ffm_fft_exp(int slot)
{
    return slot_of(slot)->exponent;
}

int ffm_fft_shift(int slot, int s)
{
    if (s < 0 || s >= FFM_LOG2)
        return -1;
    return slot_of(slot)->sh[s];
}

int ffm_fft_max_norm(int slot)
{
    return slot_of(slot)->max_norm;
}

int ffm_fft_max_store(int slot)
{
    return slot_of(slot)->max_store;
}

void ffm_fft_ref(int slot, int k, double *re, double *im)
{
    ffm_slot_t *sl = slot_of(slot);
    k &= FFM_N - 1;
    *re = sl->ref_re[k];
    *im = sl->ref_im[k];
}

double ffm_fft_sqnr(int slot)
{
    ffm_slot_t *sl = slot_of(slot);
    double sig = 0.0, err = 0.0, scale = ldexp(1.0, sl->exponent);
    int k;
    for (k = 0; k < FFM_N; k++) {
        double er = sl->out_i[k] * scale - sl->ref_re[k];
        double ei = sl->out_q[k] * scale - sl->ref_im[k];
        sig += sl->ref_re[k] * sl->ref_re[k] + sl->ref_im[k] * sl->ref_im[k];
        err += er * er + ei * ei;
    }
    if (err <= 0.0)
        return 999.0;
    if (sig <= 0.0)
        return -999.0;
    return 10.0 * log10(sig / err);
}

int ffm_fft_copy(int dst, int src)
{
    if (dst < 0 || dst > FFM_SLOT_BLK || src < 0 || src > FFM_SLOT_BLK)
        return -1;
    memcpy(&slots[dst], &slots[src], sizeof(slots[0]));
    return 0;
}

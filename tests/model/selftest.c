/* volley-sync reference model: the model's own checks (specification, "Reference
 * model", Checks of the model itself): sliding against direct sums with restarts,
 * the CORDIC against double precision, and generated frames through the estimator. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "vsm.h"
#include "vsm_internal.h"

#define CASES_DEFAULT "tests/cases/model_self.txt"
#define MAX_CASES 64
#define NAME_LEN 64
#define SUMS_SAMPLES 240000
#define FREE_SAMPLES 120000
#define MIN_SUM_CHECKS 200000
#define CORDIC_VECTORS 120000
#define SELF_HIST 65536
#define SNR_DB 30.0
static const double SHORT_ONLY_SNR_DB[3] = {20.0, 30.0, 40.0};
#define RMS_LSB 300.0
#define THRESH 128
#define TIMING_TOL 8
#define CFO_TOL 0.02

static const double self_pi = 3.14159265358979323846;

typedef struct {
    char kind[16];
    char name[NAME_LEN];
    int has_cfo;
    double cfo;
    int taps;
} self_case_t;

static self_case_t cases[MAX_CASES];
static int n_cases;
static int n_failed;

static void fail(const char *fmt, const char *detail)
{
    printf("check failed: ");
    printf(fmt, detail);
    printf("\n");
    n_failed++;
}

static int sx12(int v)
{
    return (v & 0x800) ? (v & 0xFFF) - 4096 : (v & 0xFFF);
}

static int read_cases(const char *path)
{
    FILE *f = fopen(path, "r");
    char line[256];
    if (!f)
        return 0;
    while (fgets(line, sizeof line, f) && n_cases < MAX_CASES) {
        self_case_t *c = &cases[n_cases];
        int got;
        char *hash = strchr(line, '#');
        if (hash)
            *hash = '\0';
        memset(c, 0, sizeof *c);
        got = sscanf(line, "%15s %63s %lf %d", c->kind, c->name, &c->cfo, &c->taps);
        if (got < 2)
            continue;
        if (strcmp(c->kind, "sums") != 0 && strcmp(c->kind, "cordic") != 0 &&
            strcmp(c->kind, "shortonly") != 0 && strcmp(c->kind, "clean") != 0 &&
            strcmp(c->kind, "frame") != 0 && strcmp(c->kind, "transients") != 0 &&
            strcmp(c->kind, "edge") != 0 && strcmp(c->kind, "edgeframe") != 0) {
            printf("check failed: unknown case kind '%s' in %s\n", c->kind, path);
            n_failed++;
            continue;
        }
        c->has_cfo = got >= 3;
        if (got < 4)
            c->taps = 0;
        n_cases++;
    }
    fclose(f);
    return n_cases;
}

static const self_case_t *case_of_kind(const char *kind, int nth)
{
    int k;
    for (k = 0; k < n_cases; k++)
        if (strcmp(cases[k].kind, kind) == 0 && nth-- == 0)
            return &cases[k];
    return 0;
}

/* ------------------------------------------------------------------ sums */

/* The bench's own record of the samples and of each restart, for a direct sum
 * written here independently of the estimator. */
static int32_t self_i[SELF_HIST], self_q[SELF_HIST];

static void self_direct(int n, int t0, int fine, long long *p_re, long long *p_im, long long *r)
{
    const int lag = fine ? VSM_FINE_LAG : VSM_SHORT_LEN;
    const int win = fine ? VSM_FINE_WIN : VSM_SHORT_LEN;
    /* R spans L + W = 128 samples coarse, the window W fine */
    const int wr = fine ? VSM_FINE_WIN : 2 * VSM_SHORT_LEN;
    long long a = 0, b = 0, e = 0;
    int k;
    for (k = (n - win + 1 > t0 ? n - win + 1 : t0); k <= n; k++) {
        long long xi = self_i[k % SELF_HIST], xq = self_q[k % SELF_HIST], yi = 0, yq = 0;
        if (k >= lag) {
            yi = self_i[(k - lag) % SELF_HIST];
            yq = self_q[(k - lag) % SELF_HIST];
        }
        a += xi * yi + xq * yq;
        b += xq * yi - xi * yq;
    }
    for (k = (n - wr + 1 > t0 ? n - wr + 1 : t0); k <= n; k++) {
        long long xi = self_i[k % SELF_HIST], xq = self_q[k % SELF_HIST];
        e += xi * xi + xq * xq;
    }
    *p_re = a;
    *p_im = b;
    *r = e;
}

/* A random sample in one of several modes, chosen to reach the extremes of the
 * sums (full-scale constants, exact repetitions at both lags) as well as noise. */
static void mode_sample(vsm_rng_t *rng, int mode, int n, int *i, int *q)
{
    switch (mode) {
    case 0: /* uniform over the full range */
        *i = (int)(vsm_rng_next(rng) % 4096) - 2048;
        *q = (int)(vsm_rng_next(rng) % 4096) - 2048;
        break;
    case 1: /* full-scale rails */
        *i = (vsm_rng_next(rng) & 1u) ? 2047 : -2048;
        *q = (vsm_rng_next(rng) & 1u) ? 2047 : -2048;
        break;
    case 2: /* the largest energy and correlation */
        *i = -2048;
        *q = -2048;
        break;
    case 3: /* small values */
        *i = (int)(vsm_rng_next(rng) % 7) - 3;
        *q = (int)(vsm_rng_next(rng) % 7) - 3;
        break;
    case 4: /* zeros */
        *i = 0;
        *q = 0;
        break;
    case 5: /* repetition at the coarse lag */
    case 6: /* repetition at the fine lag */
    {
        int lag = mode == 5 ? VSM_SHORT_LEN : VSM_FINE_LAG;
        if (n >= lag && (vsm_rng_next(rng) % 8) != 0) {
            *i = self_i[(n - lag) % SELF_HIST];
            *q = self_q[(n - lag) % SELF_HIST];
        } else {
            *i = (int)(vsm_rng_next(rng) % 4096) - 2048;
            *q = (int)(vsm_rng_next(rng) % 4096) - 2048;
        }
        break;
    }
    default: /* Gaussian noise */
        *i = (int)floor(400.0 * vsm_rng_gauss(rng) + 0.5);
        *q = (int)floor(400.0 * vsm_rng_gauss(rng) + 0.5);
        if (*i > 2047)
            *i = 2047;
        if (*i < -2048)
            *i = -2048;
        if (*q > 2047)
            *q = 2047;
        if (*q < -2048)
            *q = -2048;
        break;
    }
}

/* The engine alone (detector decisions held): random samples, random restarts
 * in both configurations, random re-arms over stale ring contents. */
static void check_sums_engine(const char *name)
{
    vsm_rng_t rng;
    int k, mode = 0, mode_left = 0, t0 = 0, fine = 0, pend = 0, pend_t0 = 0, pend_fine = 0;
    int next_idx = 0, n_restarts = 0, n_fine = 0, n_arms = 0, n_mismatch = 0, n_cmp_bad = 0, n_cmp = 0;
    int thresh;
    long long checks0 = vsm_est_check_count();
    vsm_rng_seed(&rng, vsm_seed(name));
    vsm_est_reset();
    vsm_est_test_hold(1);
    thresh = (int)(vsm_rng_next(&rng) & 0xFF);
    vsm_est_arm(thresh);
    for (k = 0; k < SUMS_SAMPLES; k++) {
        int i, q, n;
        long long a_re, a_im, a_r, b_re, b_im, b_r, c_re, c_im, c_r;
        uint64_t dice = vsm_rng_next(&rng);
        if (mode_left-- <= 0) {
            mode = (int)(vsm_rng_next(&rng) % 8);
            mode_left = 50 + (int)(vsm_rng_next(&rng) % 3000);
        }
        if (dice % 40000 == 0) {
            /* a re-arm: index 0 again, the ring keeps the old capture */
            thresh = (int)(vsm_rng_next(&rng) & 0xFF);
            vsm_est_arm(thresh);
            n_arms++;
            next_idx = 0;
            t0 = 0;
            fine = 0;
            pend = 0;
        } else if (!pend && (dice >> 20) % 1500 == 0) {
            /* a restart at the next index or up to three later */
            pend = 1;
            pend_fine = (int)((dice >> 40) & 1u);
            pend_t0 = next_idx + (int)((dice >> 50) % 4);
            vsm_est_test_restart(pend_t0, pend_fine);
        }
        mode_sample(&rng, mode, next_idx, &i, &q);
        self_i[next_idx % SELF_HIST] = i;
        self_q[next_idx % SELF_HIST] = q;
        n = vsm_est_push(i, q);
        if (n != next_idx) {
            fail("%s: push index out of step", name);
            return;
        }
        next_idx++;
        if (pend && n == pend_t0) {
            t0 = n;
            fine = pend_fine;
            pend = 0;
            n_restarts++;
        }
        if (fine)
            n_fine++;
        if ((((unsigned)vsm_est_events(n) & VSM_EV_RESTART) != 0u) != (n == t0)) {
            fail("%s: restart event differs from the bench's restarts", name);
            return;
        }
        if (!vsm_est_sums(n, &a_re, &a_im, &a_r) || !vsm_est_sliding(n, &b_re, &b_im, &b_r)) {
            fail("%s: a frame did not run in SEARCH", name);
            return;
        }
        self_direct(n, t0, fine, &c_re, &c_im, &c_r);
        if (a_re != c_re || a_im != c_im || a_r != c_r || b_re != c_re || b_im != c_im || b_r != c_r)
            n_mismatch++;
        if (vsm_est_fine_of(n) != fine)
            n_mismatch++;
        /* the compare from the bench's sums: |P| against thK * R_scaled with the
         * coarse halving in the shift, the energy floor, the hold-off over WR */
        {
            long long ps_re = fine ? c_re >> VSM_FINE_SHIFT : c_re, ps_im = fine ? c_im >> VSM_FINE_SHIFT : c_im;
            long long rs = fine ? c_r >> VSM_FINE_SHIFT : c_r, mag, yres, m_mag, m_thr, m_rsc;
            int ang, m_ang, m_cmp, cmp;
            vsm_cordic_vec(ps_re, ps_im, &mag, &yres, &ang);
            cmp = mag * (fine ? 1024 : 2048) > (long long)vsm_thk(thresh) * rs && rs >= 4096 &&
                  n - t0 >= (fine ? 1024 : 128);
            vsm_est_result(n, &m_mag, &m_ang, &m_thr, &m_rsc, &m_cmp);
            if (m_mag != mag || m_ang != ang || m_rsc != rs || m_thr != (long long)vsm_thk(thresh) * rs ||
                m_cmp != cmp)
                n_cmp_bad++;
            n_cmp += cmp;
        }
    }
    vsm_est_test_hold(0);
    printf("sums (engine): %d samples, %d restarts, %d arms, %d fine frames, %lld model checks, "
           "%d mismatches against the bench's direct sums; compare true %d times, %d results differ "
           "from the bench's compare\n",
           SUMS_SAMPLES, n_restarts, n_arms, n_fine, vsm_est_check_count() - checks0, n_mismatch, n_cmp,
           n_cmp_bad);
    if (n_mismatch)
        fail("%s: the model's sums differ from the bench's direct sums", name);
    if (n_cmp_bad || n_cmp < 1000)
        fail("%s: the model's compare differs from the bench's (or it never held)", name);
    if (n_restarts < 50 || n_arms < 2 || n_fine < SUMS_SAMPLES / 5)
        fail("%s: too few restarts, arms or fine frames to cover both configurations", name);
}

/* The detector free-running over generated frames, tones and noise with random
 * thresholds: its own restarts; the model's internal check runs every frame. */
static void check_sums_free(const char *name)
{
    vsm_rng_t rng;
    long long checks0 = vsm_est_check_count();
    int pushed = 0, restarts = 0, fine_frames = 0;
    vsm_rng_seed(&rng, vsm_seed(name));
    vsm_est_reset();
    while (pushed < FREE_SAMPLES) {
        int kind = (int)(vsm_rng_next(&rng) % 4), len, k;
        unsigned int seed = (unsigned int)(vsm_rng_next(&rng) & 0xFFFFFFFFu);
        double cfo = -3.5 + 7.0 * vsm_rng_uniform(&rng);
        if (kind == 0)
            len = vsm_gen_tone(cfo, 50.0 + 400.0 * vsm_rng_uniform(&rng), 2000);
        else if (kind == 1)
            len = vsm_gen_short_only(seed, 10.0 + 20.0 * vsm_rng_uniform(&rng), cfo, RMS_LSB, 300, 2500);
        else
            len = vsm_gen_frame(seed, 5.0 + 30.0 * vsm_rng_uniform(&rng), cfo, RMS_LSB,
                                (int)(vsm_rng_next(&rng) % 1500), 1, 1 + (int)(vsm_rng_next(&rng) % 4));
        vsm_est_arm(64 + (int)(vsm_rng_next(&rng) % 160));
        for (k = 0; k < len; k++) {
            int w = vsm_gen_sample(k);
            int n = vsm_est_push(sx12(w), sx12(w >> 12));
            unsigned int ev = (unsigned int)vsm_est_events(n);
            if (ev & VSM_EV_RESTART)
                restarts++;
            if ((ev & VSM_EV_RAN) && vsm_est_fine_of(n))
                fine_frames++;
        }
        pushed += len;
    }
    printf("sums (detector): %d samples, %d restarts, %d fine frames, %lld model checks\n", pushed,
           restarts, fine_frames, vsm_est_check_count() - checks0);
    if (fine_frames == 0 || restarts == 0)
        fail("%s: the detector never restarted or never ran the fine configuration", name);
}

/* ------------------------------------------------------------------ CORDIC */

static double cordic_gain(void)
{
    double k = 1.0;
    int i;
    for (i = 0; i < VSM_ITERS; i++)
        k *= sqrt(1.0 + ldexp(1.0, -2 * i));
    return k;
}

typedef struct {
    long n_vec, n_rot, n_ang14, n_ang10, fails;
    double worst_ang14, worst_ang10, worst_mag, worst_rot; /* error over bound */
} cordic_stats_t;

static void cordic_one(cordic_stats_t *st, long long x, long long y, int a)
{
    const double gain = cordic_gain();
    double v = sqrt((double)x * (double)x + (double)y * (double)y);
    long long mag, yres, xo, yo;
    int ang, zres;
    double ref, d, err, bound, th, ex, ey;
    vsm_cordic_vec(x, y, &mag, &yres, &ang);
    st->n_vec++;
    ref = ldexp(atan2((double)y, (double)x) / (2.0 * self_pi), 16);
    d = (double)ang - ref;
    d = fmod(d, 65536.0);
    if (d >= 32768.0)
        d -= 65536.0;
    if (d < -32768.0)
        d += 65536.0;
    err = fabs(d);
    if (v >= 16384.0) {
        st->n_ang14++;
        if (err / 1.5 > st->worst_ang14)
            st->worst_ang14 = err / 1.5;
        if (err > 1.5)
            st->fails++;
    } else if (v >= 1024.0) {
        st->n_ang10++;
        if (err / 8.0 > st->worst_ang10)
            st->worst_ang10 = err / 8.0;
        if (err > 8.0)
            st->fails++;
    }
    bound = gain * v * ldexp(1.0, -14) + 2.0;
    err = fabs((double)mag - gain * v);
    if (err / bound > st->worst_mag)
        st->worst_mag = err / bound;
    if (err > bound)
        st->fails++;

    vsm_cordic_rot(x, y, a, &xo, &yo, &zres);
    st->n_rot++;
    th = 2.0 * self_pi * (double)(a & 0xFFFF) / 65536.0;
    ex = gain * ((double)x * cos(th) - (double)y * sin(th));
    ey = gain * ((double)x * sin(th) + (double)y * cos(th));
    bound = gain * v * ldexp(1.0, -13) + 2.0;
    err = sqrt(((double)xo - ex) * ((double)xo - ex) + ((double)yo - ey) * ((double)yo - ey));
    if (err / bound > st->worst_rot)
        st->worst_rot = err / bound;
    if (err > bound)
        st->fails++;
}

static long long clamp32(double v)
{
    if (v > 2147483647.0)
        return 2147483647LL;
    if (v < -2147483648.0)
        return -2147483648LL;
    return (long long)floor(v + 0.5);
}

static void check_cordic(const char *name)
{
    static const long long edge[] = {0, 1, -1, 2, -2, 1023, 1024, 16384, -16384, 65535, 1000000,
                                     -1000000, 1073741824LL, -1073741824LL, 2147483647LL,
                                     -2147483647LL, -2147483648LL};
    static const int edge_ang[] = {0, 1, 16383, 16384, 16385, 32767, 32768, 32769, 49151, 49152, 49153, 65535};
    const int n_edge = (int)(sizeof edge / sizeof edge[0]);
    const int n_edge_ang = (int)(sizeof edge_ang / sizeof edge_ang[0]);
    cordic_stats_t st;
    vsm_rng_t rng;
    int k, j, m;
    memset(&st, 0, sizeof st);
    vsm_rng_seed(&rng, vsm_seed(name));
    /* axes, +-pi, the corners of the 32-bit input range */
    for (k = 0; k < n_edge; k++)
        for (j = 0; j < n_edge; j++)
            for (m = 0; m < n_edge_ang; m++)
                cordic_one(&st, edge[k], edge[j], edge_ang[m]);
    /* random vectors: all quadrants, magnitudes from 1 to the full range */
    for (k = 0; k < CORDIC_VECTORS; k++) {
        double lm = 31.5 * vsm_rng_uniform(&rng);
        double ph = 2.0 * self_pi * vsm_rng_uniform(&rng);
        double r = pow(2.0, lm);
        long long x = clamp32(r * cos(ph)), y = clamp32(r * sin(ph));
        int a = (int)(vsm_rng_next(&rng) & 0xFFFF);
        if (k % 16 == 0) { /* near +-pi: x negative, y small of either sign */
            y = (long long)(vsm_rng_next(&rng) % 64) - 32;
            x = x == 0 ? -1 : -llabs(x);
        }
        cordic_one(&st, x, y, a);
    }
    printf("cordic: %ld vectorings (%ld with |v| >= 2^14, %ld with 2^10 <= |v| < 2^14), %ld rotations\n",
           st.n_vec, st.n_ang14, st.n_ang10, st.n_rot);
    printf("cordic: worst error over its bound: angle(2^14) %.3f, angle(2^10) %.3f, magnitude %.3f, "
           "rotation %.3f; %ld outside\n",
           st.worst_ang14, st.worst_ang10, st.worst_mag, st.worst_rot, st.fails);
    if (st.fails)
        fail("%s: CORDIC outside the error bounds of the specification", name);
    if (st.n_vec < 100000 || st.n_ang14 < 50000 || st.n_ang10 < 1000)
        fail("%s: too few CORDIC vectors", name);
    if (vsm_thk(255) != (255 * VSM_K_Q) >> 8 || vsm_thk(0) != 0 || vsm_thk(128) != 843)
        fail("%s: thK", name);
}

/* ------------------------------------------------------------------ frames */

typedef struct {
    int detected, b_err, n_cap;
    double cfo_err;
    int score_found;
    double score_b_err, score_cfo_err;
} frame_res_t;

/* One generated frame through the bit-true estimator; structural checks of
 * the events and the readout stream against the generator's own samples. */
static frame_res_t run_frame(const char *name, double snr, double cfo, int taps, int lead_in)
{
    frame_res_t res;
    int len = vsm_gen_frame(vsm_seed(name), snr, cfo, RMS_LSB, lead_in, 2, taps);
    int truth = vsm_gen_boundary(), k, b, p, f, e, first, ncap, nbytes;
    unsigned char chk = 0;
    memset(&res, 0, sizeof res);
    vsm_est_reset();
    vsm_est_arm(THRESH);
    for (k = 0; k < len; k++) {
        int w = vsm_gen_sample(k);
        vsm_est_push(sx12(w), sx12(w >> 12));
    }
    b = vsm_est_boundary();
    res.detected = b >= 0;
    res.b_err = b - truth;
    res.cfo_err = (double)vsm_est_cfo() / 65536.0 - cfo;
    {
        double bs, cs;
        res.score_found = vsm_score(THRESH, &bs, &cs);
        res.score_b_err = bs - truth;
        res.score_cfo_err = cs - cfo;
    }
    if (!res.detected)
        return res;
    p = vsm_est_peak();
    f = vsm_est_last();
    e = f - VSM_POST_EXTRA;
    if (vsm_est_state() != VSM_ST_FROZEN) {
        fail("%s: not frozen after the frame", name);
        return res;
    }
    if (e != p + VSM_FINE_CAND_START + VSM_FINE_CAND_LEN - 1)
        fail("%s: window end is not p + fine_cand_start + fine_cand_len - 1", name);
    if (!(vsm_est_events(e) & VSM_EV_CFO) || !(vsm_est_events(f) & VSM_EV_FREEZE) ||
        !(vsm_est_events(b + VSM_SYM_PERIOD) & VSM_EV_SYM))
        fail("%s: CFO, FREEZE or SYM event missing", name);
    if (vsm_est_events(f + 1) & VSM_EV_RAN)
        fail("%s: a frame ran after F", name);
    ncap = f + 1 < VSM_DEPTH ? f + 1 : VSM_DEPTH;
    res.n_cap = ncap;
    first = f - ncap + 1;
    nbytes = vsm_est_nbytes();
    if (nbytes != VSM_HDR_LEN + 3 * ncap) {
        fail("%s: readout length", name);
        return res;
    }
    for (k = 0; k < VSM_HDR_LEN - 1; k++)
        chk ^= (unsigned char)vsm_est_byte(k);
    if (VSM_HDR_LEN != 33 || vsm_est_byte(0) != 0x02 || chk != vsm_est_byte(32) ||
        vsm_est_byte(31) != vsm_est_edge_count() || ((vsm_est_byte(1) >> 2) & 1) != (vsm_est_edge_count() > 0) ||
        (vsm_est_byte(2) | (vsm_est_byte(3) << 8)) != ncap ||
        (vsm_est_byte(4) | (vsm_est_byte(5) << 8)) != b - first ||
        (vsm_est_byte(6) | (vsm_est_byte(7) << 8)) != p - first)
        fail("%s: header fields", name);
    {
        int cfo_hdr = vsm_est_byte(14) | (vsm_est_byte(15) << 8) | (vsm_est_byte(16) << 16);
        if (cfo_hdr & 0x800000)
            cfo_hdr -= 0x1000000;
        if (cfo_hdr != vsm_est_cfo())
            fail("%s: header offset", name);
    }
    for (k = 0; k < ncap; k++) {
        int w = vsm_gen_sample(first + k);
        int got = vsm_est_byte(VSM_HDR_LEN + 3 * k) | (vsm_est_byte(VSM_HDR_LEN + 3 * k + 1) << 8) |
                  (vsm_est_byte(VSM_HDR_LEN + 3 * k + 2) << 16);
        if (got != w) {
            fail("%s: a captured sample differs from the generated one", name);
            break;
        }
    }
    return res;
}

static void check_frames(void)
{
    int k, n_frames = 0, n_ok = 0, n_score_ok = 0, have_clean = 0;
    double worst_b = 0, worst_cfo = 0;
    for (k = 0; k < n_cases; k++) {
        const self_case_t *c = &cases[k];
        vsm_rng_t rng;
        double cfo, snr;
        int taps, lead, clean, ok, sok;
        frame_res_t r;
        clean = strcmp(c->kind, "clean") == 0;
        if (!clean && strcmp(c->kind, "frame") != 0)
            continue;
        vsm_rng_seed(&rng, (uint64_t)vsm_seed(c->name) ^ 0x9a7a11e7ull);
        cfo = -3.5 + 7.0 * vsm_rng_uniform(&rng);
        taps = 1 + (int)(vsm_rng_next(&rng) % 4);
        lead = 200 + (int)(vsm_rng_next(&rng) % 1800);
        if (c->has_cfo)
            cfo = c->cfo;
        if (c->taps > 0)
            taps = c->taps;
        snr = clean ? 60.0 : SNR_DB;
        r = run_frame(c->name, snr, cfo, taps, lead);
        ok = r.detected && abs(r.b_err) <= TIMING_TOL && fabs(r.cfo_err) <= CFO_TOL;
        sok = r.score_found && fabs(r.score_b_err) <= TIMING_TOL && fabs(r.score_cfo_err) <= CFO_TOL;
        printf("frame %-24s %2.0f dB cfo %+7.4f taps %d | bit-true: %s B-truth %+d cfo err %+.5f | "
               "scorer: %s B-truth %+.0f cfo err %+.5f\n",
               c->name, snr, cfo, taps, r.detected ? "found" : "MISSED", r.b_err, r.cfo_err,
               r.score_found ? "found" : "MISSED", r.score_b_err, r.score_cfo_err);
        n_frames++;
        n_ok += ok;
        n_score_ok += sok;
        if (r.detected && abs(r.b_err) > worst_b)
            worst_b = abs(r.b_err);
        if (r.detected && fabs(r.cfo_err) > worst_cfo)
            worst_cfo = fabs(r.cfo_err);
        if (clean) {
            have_clean = 1;
            if (!ok || !sok)
                fail("%s: the clean frame is not found within 8 samples and 0.02 spacings", c->name);
        }
    }
    printf("frames: %d run, bit-true within target %d, scorer within target %d; "
           "worst bit-true timing error %.0f samples, offset error %.5f spacings\n",
           n_frames, n_ok, n_score_ok, worst_b, worst_cfo);
    if (!have_clean)
        fail("%s", "no clean frame in the case list");
}

/* Behaviour the specification fixes for input without a frame. */
static void check_no_frame(const char *short_name)
{
    int k, len, snr_i;
    int n_to = 0, n_rj = 0;
    /* all-zero input never triggers */
    len = vsm_gen_noise(1u, 0.0, 20000);
    vsm_est_reset();
    vsm_est_arm(1);
    for (k = 0; k < len; k++) {
        int n = vsm_est_push(0, 0);
        if (vsm_est_events(n) & (VSM_EV_DET_RISE | VSM_EV_TIMEOUT))
            break;
    }
    if (k < len || vsm_est_state() != VSM_ST_SEARCH)
        fail("%s", "all-zero input triggered");
    /* a tone holds the compare: search time-outs, never a detection */
    len = vsm_gen_tone(1.3, RMS_LSB, 5000);
    vsm_est_reset();
    vsm_est_arm(THRESH);
    for (k = 0; k < len; k++) {
        int w = vsm_gen_sample(k);
        int n = vsm_est_push(sx12(w), sx12(w >> 12));
        if (vsm_est_events(n) & VSM_EV_DET_RISE)
            break;
    }
    vsm_est_counts(&n_to, &n_rj);
    printf("tone: %d search time-outs in %d samples\n", n_to, len);
    if (k < len || n_to < 10)
        fail("%s", "a tone did not time out");
    /* the short section alone: the coarse stage fires, the fine check fails, at
     * every SNR (the fine maximum there has the burst in its lagged half and only
     * noise in R; the energy condition fr >= cr rejects it). */
    for (snr_i = 0; snr_i < 3; snr_i++) {
        const double snr_db = SHORT_ONLY_SNR_DB[snr_i];
        len = vsm_gen_short_only(vsm_seed(short_name), snr_db, 0.7, RMS_LSB, 1000, 4000);
        vsm_est_reset();
        vsm_est_arm(THRESH);
        for (k = 0; k < len; k++) {
            int w = vsm_gen_sample(k);
            vsm_est_push(sx12(w), sx12(w >> 12));
        }
        vsm_est_counts(&n_to, &n_rj);
        printf("short only (%.0f dB): %d fine rejections, state %d\n", snr_db, n_rj, vsm_est_state());
        if (n_rj < 1 || vsm_est_boundary() >= 0)
            fail("%s", "the short section alone was not rejected by the fine check");
    }
}

/* ------------------------------------------------------------------ edge rejection */

#define EDGE_MAX_LEN 16384

static int32_t edge_stream[EDGE_MAX_LEN];

/* Append the generator's current stream to edge_stream at *at. */
static int append_stream(int len, int *at)
{
    int k;
    if (*at + len > EDGE_MAX_LEN)
        return 0;
    for (k = 0; k < len; k++)
        edge_stream[*at + k] = vsm_gen_sample(k);
    *at += len;
    return 1;
}

/* The short section alone, then a frame whose element C peaks after the fine
 * window of that false coarse maximum (the window ends on the rising flank of the
 * real fine peak: its maximum is the window's last sample), then a second frame
 * (the edgeframe case: offset and taps of a frame the estimator captures alone).
 * The first must give one edge rejection (DET_FALL with EDGE, no REJECT, back to
 * SEARCH), the second a capture whose header carries the edge flag and count. */
static void check_edge_rejection(const char *name, const self_case_t *second)
{
    char key[NAME_LEN + 8];
    int at = 0, len, k, b_truth, n_edge_ev = 0, bad = 0, e_idx = -1, p;
    unsigned char chk = 0;
    len = vsm_gen_short_only(vsm_seed(name), 30.0, 0.4, RMS_LSB, 1000, 0);
    append_stream(len, &at);
    /* the false coarse maximum lies near 1000 + 200; the frame's short section
     * about 600 samples after it puts the window end 1200 samples into the rise */
    snprintf(key, sizeof key, "%s/a", name);
    len = vsm_gen_frame(vsm_seed(key), 30.0, -1.3, RMS_LSB, 1800 - at, 1, 2);
    append_stream(len, &at);
    len = vsm_gen_frame(vsm_seed(second->name), 30.0, second->cfo, RMS_LSB, 600, 2,
                        second->taps > 0 ? second->taps : 1);
    b_truth = at + vsm_gen_boundary();
    if (!append_stream(len, &at)) {
        fail("%s: edge rejection stream too long", name);
        return;
    }
    vsm_est_reset();
    vsm_est_arm(THRESH);
    for (k = 0; k < at; k++) {
        int n = vsm_est_push(sx12(edge_stream[k]), sx12(edge_stream[k] >> 12));
        unsigned int ev = (unsigned int)vsm_est_events(n);
        if (ev & VSM_EV_EDGE) {
            n_edge_ev++;
            e_idx = n;
            if (!(ev & VSM_EV_DET_FALL) || (ev & VSM_EV_REJECT) || vsm_est_state() != VSM_ST_SEARCH)
                bad++;
        }
        if (vsm_est_state() == VSM_ST_FROZEN)
            break;
    }
    p = vsm_est_peak();
    printf("edge rejection: %d edge rejections (window end %d), capture boundary %d (truth %d), "
           "header flags 0x%02x, edge count byte %d\n",
           n_edge_ev, e_idx, vsm_est_boundary(), b_truth, vsm_est_byte(1), vsm_est_byte(31));
    if (n_edge_ev != 1 || bad || vsm_est_edge_count() != 1) {
        fail("%s: the fine maximum on the window's last sample was not one edge rejection", name);
        return;
    }
    if (vsm_est_state() != VSM_ST_FROZEN || abs(vsm_est_boundary() - b_truth) > TIMING_TOL || p <= e_idx) {
        fail("%s: no capture of the frame after the edge rejection", name);
        return;
    }
    for (k = 0; k < VSM_HDR_LEN - 1; k++)
        chk ^= (unsigned char)vsm_est_byte(k);
    if (!((vsm_est_byte(1) >> 2) & 1) || vsm_est_byte(31) != 1 || vsm_est_byte(32) != chk)
        fail("%s: header edge flag, edge count or check byte", name);
}

/* ------------------------------------------------------------------ transients */

#define TR_COUNT 200
#define TR_RMS 4.0 /* rms per component of the noise floor: no transient clips */
#define TR_LEAD_IN 500
#define TR_WAVE_LEN 1024

static const char *const tr_class_name[4] = {"impulse", "ringing", "burst", "none"};

/* The level a transient shows in the stream: its power over the noise floor,
 * the floor's own power subtracted (peak power A^2, the ringing's from its
 * decay). */
static double measured_level(int cls, int start, int len, double tau, double sigma2)
{
    double e = 0.0, ref;
    int k;
    for (k = 0; k < len; k++) {
        int w = vsm_gen_sample(start + k);
        double xi = sx12(w), xq = sx12(w >> 12);
        e += xi * xi + xq * xq;
    }
    e -= (double)len * sigma2;
    ref = (double)len;
    if (cls == VSM_TR_RINGING)
        for (ref = 0.0, k = 0; k < len; k++)
            ref += exp(-2.0 * k / tau);
    return 10.0 * log10((e > 0.0 ? e : 1e-9) / (ref * sigma2));
}

/* A train of each class: the truth against the ranges of the specification,
 * the spacing, the lengths, and the levels measured in the samples. */
static void check_transient_train(const char *name, int cls)
{
    const double sigma2 = 2.0 * TR_RMS * TR_RMS;
    static const double lvl_lo[3] = {20.0, 10.0, 10.0}, lvl_hi[3] = {50.0, 40.0, 40.0};
    int len = vsm_gen_transients(vsm_seed(name), cls, TR_COUNT, TR_RMS, TR_LEAD_IN);
    int k, start, tlen, prev = -1, bad = 0, n_short_tau = 0, len_min = 1 << 30, len_max = 0;
    double level, tau, freq, d, sum_d = 0.0, worst_d = 0.0, tau_min = 1e9, tau_max = 0.0;
    double f_min = 1.0, f_max = -1.0;
    char what[160];
    for (k = 0; k < TR_COUNT; k++) {
        int c = vsm_gen_transient_info(k, &start, &tlen, &level, &tau, &freq);
        if (c != cls) {
            bad++;
            continue;
        }
        if (k == 0 ? start != TR_LEAD_IN
                   : abs(start - prev - VSM_TRAIN_PERIOD) > VSM_TRAIN_JITTER)
            bad++;
        prev = start;
        if (start + tlen > len || level < lvl_lo[cls] || level > lvl_hi[cls])
            bad++;
        switch (cls) {
        case VSM_TR_IMPULSE:
            if (tlen < 1 || tlen > 8 || tau != 0.0 || freq != 0.0)
                bad++;
            break;
        case VSM_TR_RINGING:
            if (tau < 4.0 || tau > 256.0 || fabs(freq) > 0.4 ||
                tlen != (int)ceil(tau * log(pow(10.0, level / 20.0))))
                bad++;
            n_short_tau += tau <= 32.0;
            break;
        default:
            if (tlen < 16 || tlen > 1000 || tau != 0.0 || freq != 0.0)
                bad++;
            break;
        }
        len_min = tlen < len_min ? tlen : len_min;
        len_max = tlen > len_max ? tlen : len_max;
        tau_min = tau < tau_min ? tau : tau_min;
        tau_max = tau > tau_max ? tau : tau_max;
        f_min = freq < f_min ? freq : f_min;
        f_max = freq > f_max ? freq : f_max;
        d = measured_level(cls, start, tlen, tau, sigma2) - level;
        sum_d += d;
        if (fabs(d) > fabs(worst_d))
            worst_d = d;
    }
    if (vsm_gen_transient_info(TR_COUNT, &start, &tlen, &level, &tau, &freq) != -1)
        bad++;
    if (vsm_gen_boundary() != -1 || len != vsm_gen_transients(vsm_seed(name), VSM_TR_NONE, TR_COUNT, TR_RMS,
                                                               TR_LEAD_IN) ||
        vsm_gen_transient_info(0, &start, &tlen, &level, &tau, &freq) != -1)
        bad++;
    printf("transients %s: %d in %d samples, len %d .. %d, tau %.1f .. %.1f, f %+.3f .. %+.3f; "
           "measured level minus stated: mean %+.3f dB, worst %+.3f dB; %d out of range\n",
           tr_class_name[cls], TR_COUNT, len, len_min, len_max, cls == VSM_TR_RINGING ? tau_min : 0.0,
           tau_max, f_min, f_max, sum_d / TR_COUNT, worst_d, bad);
    snprintf(what, sizeof what, "%s: %s train", name, tr_class_name[cls]);
    if (bad)
        fail("%s: truth outside the specification's ranges, spacing or length", what);
    /* a level off by the per-component/complex factor (3 dB) fails the mean; one
     * transient's measurement is noisy (a 16-sample burst at 10 dB) */
    if (fabs(sum_d / TR_COUNT) > 0.3 || fabs(worst_d) > (cls == VSM_TR_BURST ? 4.0 : 3.0))
        fail("%s: levels in the samples differ from the stated ones", what);
    if (cls == VSM_TR_RINGING && (n_short_tau < TR_COUNT / 4 || n_short_tau > 3 * TR_COUNT / 4))
        fail("%s: tau is not log-uniform over 4 .. 256", what);
}

/* One transient before a frame: its last sample gap samples before the short
 * section, its level over the frame's noise floor, the lead-in lengthened. */
static void check_frame_after(const char *name)
{
    const double snr_db = 30.0, rms = RMS_LSB;
    const double sigma2 = 2.0 * rms * rms / pow(10.0, snr_db / 10.0);
    int cls, bad = 0, start, tlen, len, len0, k;
    double level, tau, freq, d, worst = 0.0;
    for (cls = 0; cls < 3; cls++) {
        static const int gaps[2] = {64, 2000};
        int g;
        for (g = 0; g < 2; g++) {
            int lead_in = 100 + 700 * g;
            len = vsm_gen_frame_after(vsm_seed(name) + (unsigned)cls, snr_db, 1.1, rms, lead_in, 1, 2, cls,
                                      gaps[g]);
            if (vsm_gen_transient_info(0, &start, &tlen, &level, &tau, &freq) != cls ||
                vsm_gen_transient_info(1, &start, &tlen, &level, &tau, &freq) != -1) {
                bad++;
                continue;
            }
            vsm_gen_transient_info(0, &start, &tlen, &level, &tau, &freq);
            /* the short section starts at B - 1792 */
            if (start + tlen - 1 != vsm_gen_boundary() - 1792 - gaps[g] || start < 0 ||
                (vsm_gen_boundary() - 1792 > lead_in && start != 0) ||
                (vsm_gen_boundary() - 1792 < lead_in))
                bad++;
            if (len != vsm_gen_boundary() + 640 + 2048)
                bad++;
            d = measured_level(cls, start, tlen, tau, sigma2) - level;
            if (fabs(d) > fabs(worst))
                worst = d;
        }
    }
    /* class 3: no transient, the plain frame of the same seed */
    len = vsm_gen_frame_after(vsm_seed(name), snr_db, 1.1, rms, 300, 1, 2, VSM_TR_NONE, 64);
    {
        static int32_t saved[8192];
        int n = len < 8192 ? len : 8192;
        for (k = 0; k < n; k++)
            saved[k] = vsm_gen_sample(k);
        len0 = vsm_gen_frame(vsm_seed(name), snr_db, 1.1, rms, 300, 1, 2);
        for (k = 0; k < n; k++)
            if (saved[k] != vsm_gen_sample(k))
                break;
        if (len0 != len || k < n || vsm_gen_transient_info(0, &start, &tlen, &level, &tau, &freq) != -1)
            bad++;
    }
    printf("frame after a transient: 6 frames, gaps 64 and 2000; worst level error %+.3f dB over the "
           "frame's noise floor; %d wrong\n",
           worst, bad);
    if (bad || fabs(worst) > 4.0)
        fail("%s: frame after a transient", name);
}

/* The coarse metric 2|P|/R of a clean ringing a^k e^(j w k), a = e^(-1/tau), in
 * double precision on the generator's own waveform: 1/cosh(64/tau) wherever the
 * 128 samples of R lie inside the ringing, never more anywhere. */
static void check_ringing_ratio(void)
{
    static const double taus[] = {4.0, 8.0, 16.0, 32.0, 48.0, 64.0, 128.0, 256.0};
    static double re[TR_WAVE_LEN + 256], im[TR_WAVE_LEN + 256];
    const int n_tau = (int)(sizeof taus / sizeof taus[0]);
    const int lead = 128, total = TR_WAVE_LEN + 256;
    int t, n, k;
    for (t = 0; t < n_tau; t++) {
        const double expect = 1.0 / cosh(64.0 / taus[t]);
        double worst_in = 0.0, peak = 0.0, mid = -1.0;
        for (k = 0; k < total; k++)
            re[k] = im[k] = 0.0;
        vsm_gen_test_wave(VSM_TR_RINGING, 40.0, taus[t], 0.137, 0.7, TR_WAVE_LEN, 0, re + lead, im + lead,
                          TR_WAVE_LEN);
        for (n = 2 * VSM_SHORT_LEN - 1; n < total; n++) {
            double p_re = 0.0, p_im = 0.0, r = 0.0, m;
            for (k = n - VSM_SHORT_LEN + 1; k <= n; k++) {
                p_re += re[k] * re[k - VSM_SHORT_LEN] + im[k] * im[k - VSM_SHORT_LEN];
                p_im += im[k] * re[k - VSM_SHORT_LEN] - re[k] * im[k - VSM_SHORT_LEN];
            }
            for (k = n - 2 * VSM_SHORT_LEN + 1; k <= n; k++)
                r += re[k] * re[k] + im[k] * im[k];
            if (r <= 0.0)
                continue;
            m = 2.0 * hypot(p_re, p_im) / r;
            if (m > peak)
                peak = m;
            if (n == lead + TR_WAVE_LEN / 2)
                mid = m;
            if (n - 2 * VSM_SHORT_LEN + 1 >= lead && n < lead + TR_WAVE_LEN &&
                fabs(m - expect) > worst_in)
                worst_in = fabs(m - expect);
        }
        printf("ringing tau %5.1f: coarse 2|P|/R %.6g inside (1/cosh(64/tau) = %.6g, worst deviation "
               "%.1e), peak anywhere %.6g\n",
               taus[t], mid, expect, worst_in, peak);
        if (worst_in > 1e-9 * (1.0 + expect) || peak > expect * (1.0 + 1e-9))
            fail("%s", "the coarse ratio of a clean ringing is not 1/cosh(64/tau)");
    }
}

static void check_transients(const char *name)
{
    int cls;
    for (cls = 0; cls < 3; cls++)
        check_transient_train(name, cls);
    check_frame_after(name);
    check_ringing_ratio();
}

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : CASES_DEFAULT;
    const self_case_t *sums, *sums_free, *cordic, *short_only, *transients, *edge, *edge_frame;
    long long checks;
    if (!read_cases(path)) {
        printf("TEST FAILED: cannot read the case list %s\n", path);
        return 1;
    }
    sums = case_of_kind("sums", 0);
    sums_free = case_of_kind("sums", 1);
    cordic = case_of_kind("cordic", 0);
    short_only = case_of_kind("shortonly", 0);
    transients = case_of_kind("transients", 0);
    edge = case_of_kind("edge", 0);
    edge_frame = case_of_kind("edgeframe", 0);
    if (!sums || !sums_free || !cordic || !short_only || !transients || !edge || !edge_frame ||
        !edge_frame->has_cfo) {
        printf("TEST FAILED: the case list lacks two sums names, a cordic, a shortonly, a transients, "
               "an edge or an edgeframe case\n");
        return 1;
    }
    check_cordic(cordic->name);
    check_sums_engine(sums->name);
    check_sums_free(sums_free->name);
    check_no_frame(short_only->name);
    check_transients(transients->name);
    check_edge_rejection(edge->name, edge_frame);
    check_frames();
    checks = vsm_est_check_count();
    printf("model: %lld sliding-against-direct checks in all\n", checks);
    if (checks < MIN_SUM_CHECKS)
        fail("%s", "fewer sliding-against-direct checks than required");
    if (n_failed) {
        printf("TEST FAILED: %d checks failed\n", n_failed);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}

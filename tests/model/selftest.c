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
            strcmp(c->kind, "frame") != 0) {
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
    int next_idx = 0, n_restarts = 0, n_fine = 0, n_arms = 0, n_mismatch = 0;
    long long checks0 = vsm_est_check_count();
    vsm_rng_seed(&rng, vsm_seed(name));
    vsm_est_reset();
    vsm_est_test_hold(1);
    vsm_est_arm((int)(vsm_rng_next(&rng) & 0xFF));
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
            vsm_est_arm((int)(vsm_rng_next(&rng) & 0xFF));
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
    }
    vsm_est_test_hold(0);
    printf("sums (engine): %d samples, %d restarts, %d arms, %d fine frames, %lld model checks, "
           "%d mismatches against the bench's direct sums\n",
           SUMS_SAMPLES, n_restarts, n_arms, n_fine, vsm_est_check_count() - checks0, n_mismatch);
    if (n_mismatch)
        fail("%s: the model's sums differ from the bench's direct sums", name);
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
    if (vsm_est_byte(0) != VSM_FORMAT_ID || chk != vsm_est_byte(31) ||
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

int main(int argc, char **argv)
{
    const char *path = argc > 1 ? argv[1] : CASES_DEFAULT;
    const self_case_t *sums, *sums_free, *cordic, *short_only;
    long long checks;
    if (!read_cases(path)) {
        printf("TEST FAILED: cannot read the case list %s\n", path);
        return 1;
    }
    sums = case_of_kind("sums", 0);
    sums_free = case_of_kind("sums", 1);
    cordic = case_of_kind("cordic", 0);
    short_only = case_of_kind("shortonly", 0);
    if (!sums || !sums_free || !cordic || !short_only) {
        printf("TEST FAILED: the case list lacks two sums names, a cordic or a shortonly name\n");
        return 1;
    }
    check_cordic(cordic->name);
    check_sums_engine(sums->name);
    check_sums_free(sums_free->name);
    check_no_frame(short_only->name);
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

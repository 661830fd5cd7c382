/* fft_framer reference model self test (fft_framer specification, "Verification",
 * ff_model_self): table, phase closed form against the incremental form, rotator error
 * bound, BFP bounds on corner inputs, inverse after forward, SQNR on 100 windows at full
 * scale and 100 at 30 dB back-off against the targets, and the clock-level model against
 * the latencies the specification derives (pulses into idle, a load, an unload). */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "ffm.h"

#define SQNR_WINDOWS 100
#define SQNR_FS_DB 58.0
#define SQNR_BO_DB 50.0
#define BACKOFF_FS 12.0
#define BACKOFF_BO 42.0
#define CFO_LIM 524287

static int failures;

static void check(int ok, const char *what)
{
    if (!ok) {
        failures++;
        if (failures <= 30)
            printf("FAIL: %s\n", what);
    }
}

static void test_table(void)
{
    static const int first[8] = {0, 201, 402, 603, 804, 1005, 1205, 1406};
    static const int last[7] = {16340, 16353, 16364, 16373, 16379, 16383, 16384};
    double min_tie = 1.0;
    int m, k, ok = 1;
    for (m = 0; m < 8; m++)
        check(ffm_qs(m) == first[m], "QS first entries");
    for (m = 0; m < 7; m++)
        check(ffm_qs(122 + m) == last[m], "QS last entries");
    for (m = 0; m < FFM_QTAB_LEN; m++) {
        double v = 16384.0 * sin(2.0 * FFM_PI * m / FFM_N);
        double f = v - floor(v);
        if (m != 0 && m != 128 && fabs(f - 0.5) < min_tie)
            min_tie = fabs(f - 0.5);
    }
    check(min_tie > 0.0004, "no QS entry within 0.0004 of a rounding tie");
    for (k = 0; k < FFM_N; k++) {
        int c, s;
        ffm_coef(k, &c, &s);
        if (c != (int)floor(16384.0 * cos(2.0 * FFM_PI * k / FFM_N) + 0.5) ||
            s != (int)floor(16384.0 * sin(2.0 * FFM_PI * k / FFM_N) + 0.5))
            ok = 0;
    }
    check(ok, "C_k, S_k = round(2^14 cos, sin) for every k");
    printf("table: QS[1] %d, QS[128] %d, closest tie %.4f\n", ffm_qs(1), ffm_qs(128), min_tie);
}

static void test_phase(void)
{
    int run, m, bad = 0;
    ffm_rng_seed(ffm_seed("ff-model-self-phase"));
    for (run = 0; run < 400; run++) {
        int cfo = run < 4 ? (run == 0 ? -CFO_LIM - 1 : run == 1 ? CFO_LIM : run == 2 ? 0 : 1)
                          : ffm_rng_range(-CFO_LIM - 1, CFO_LIM);
        long long d = run & 1 ? ffm_rng_range(-1024, 1024)
                              : (long long)ffm_rng_range(0, 1 << 30) * ffm_rng_range(1, 200);
        int phi = ffm_phase(cfo, d);
        for (m = 0; m < 2000; m++) {
            long long exact = ((-(long long)cfo * ((d + m) % (1 << 25))) % (1 << 25) + (1 << 25)) %
                              (1 << 25);
            if (phi != ffm_phase(cfo, d + m) || phi != (int)exact)
                bad++;
            phi = ffm_phase_next(phi, cfo);
        }
    }
    check(bad == 0, "phase: incremental form equals the closed form");
    check(ffm_phase(1, 0) == 0 && ffm_phase(1, 1) == (1 << 25) - 1, "phase of d = 0 and 1");
    printf("phase: 800,000 steps, %d mismatches\n", bad);
}

static void test_rotator(void)
{
    double worst = -1e9, rms = 0.0;
    int run, bad = 0, maxc = 0, n = 0;
    ffm_rng_seed(ffm_seed("ff-model-self-rotator"));
    for (run = 0; run < 400000; run++) {
        int i, q, phi, yi, yq;
        double err, mag;
        if (run < 4096) { /* both rails, every table index */
            i = (run & 1) ? 2047 : -2048;
            q = (run & 2) ? 2047 : -2048;
            phi = (run >> 2) << 15;
        } else {
            i = ffm_rng_range(-2048, 2047);
            q = ffm_rng_range(-2048, 2047);
            phi = ffm_rng_range(0, (1 << 25) - 1);
        }
        ffm_rotate(i, q, phi, &yi, &yq);
        err = ffm_rot_err(i, q, phi);
        mag = 8.0 * hypot(i, q);
        if (err > 0.0062 * mag + 1.0)
            bad++;
        if (mag > 0.0 && (err - 1.0) / mag > worst)
            worst = (err - 1.0) / mag;
        if (abs(yi) > maxc)
            maxc = abs(yi);
        if (abs(yq) > maxc)
            maxc = abs(yq);
        if (mag > 0.0) {
            rms += (err / mag) * (err / mag);
            n++;
        }
    }
    check(bad == 0, "rotator error within 0.0062 |8x| + 1.0");
    check(maxc <= 23171, "rotator output within 23171");
    printf("rotator: 400,000 samples, %d beyond the bound, worst (err-1)/|8x| %.5f, rms "
           "relative error %.5f (%.1f dB), largest component %d\n",
           bad, worst, sqrt(rms / n), 20.0 * log10(sqrt(rms / n)), maxc);
}

static int load_gen(int slot)
{
    int n;
    for (n = 0; n < FFM_N; n++)
        ffm_fft_put(slot, n, ffm_gen_i(n), ffm_gen_q(n));
    return 0;
}

/* derotate the 12-bit generator buffer with a random offset into slot */
static int loaded_i[FFM_N], loaded_q[FFM_N];

static void load_derotated(int slot)
{
    int cfo = ffm_rng_range(-CFO_LIM - 1, CFO_LIM);
    long long d0 = ffm_rng_range(-1024, 40000);
    int n;
    for (n = 0; n < FFM_N; n++) {
        int yi, yq;
        ffm_rotate(ffm_gen_i(n), ffm_gen_q(n), ffm_phase(cfo, d0 + n), &yi, &yq);
        ffm_fft_put(slot, n, yi, yq);
        loaded_i[n] = yi;
        loaded_q[n] = yq;
    }
}

static int max_e_seen, max_store_seen, max_norm_seen;

static void bounds(int slot, const char *what)
{
    int ms = ffm_fft_max_store(slot), mn = ffm_fft_max_norm(slot), e = ffm_fft_exp(slot);
    char msg[160];
    snprintf(msg, sizeof msg, "BFP bounds (%s): store %d norm %d E %d", what, ms, mn, e);
    check(ms <= FFM_STORE_MAX && mn <= FFM_NORM_LIM && e >= 0 && e <= 18, msg);
    if (ms > max_store_seen)
        max_store_seen = ms;
    if (mn > max_norm_seen)
        max_norm_seen = mn;
    if (e > max_e_seen)
        max_e_seen = e;
}

static void test_bfp(void)
{
    static const int ext[] = {23171, -23171, 23170, -23170, 16384, -16385, 16383, -16384,
                              8192, -8193, 8191, -8192, 1, -1, 0};
    const int next = (int)(sizeof ext / sizeof ext[0]);
    int a, b, k, inv, run, minsq_slot = 0;
    double minsq = 999.0;
    ffm_rng_seed(ffm_seed("ff-model-self-bfp"));
    for (inv = 0; inv < 2; inv++) {
        for (a = 0; a < next; a++)
            for (b = 0; b < next; b++) {
                ffm_gen_const16(ext[a], ext[b]);
                load_gen(0);
                ffm_fft_run(0, inv);
                bounds(0, "DC");
                ffm_gen_alt16(ext[a], ext[b]);
                load_gen(0);
                ffm_fft_run(0, inv);
                bounds(0, "alternating");
                ffm_gen_impulse16(ffm_rng_range(0, FFM_N - 1), ext[a], ext[b]);
                load_gen(0);
                ffm_fft_run(0, inv);
                bounds(0, "impulse");
            }
        for (k = 0; k < FFM_N; k++) {
            ffm_gen_tone16(k, 23171.0, ffm_rng_uniform() * 2.0 * FFM_PI);
            load_gen(0);
            ffm_fft_run(0, inv);
            bounds(0, "single bin");
            if (ffm_fft_sqnr(0) < minsq) {
                minsq = ffm_fft_sqnr(0);
                minsq_slot = k;
            }
            ffm_gen_impulse16(k, ffm_rng_range(-23171, 23171), ffm_rng_range(-23171, 23171));
            load_gen(0);
            ffm_fft_run(0, inv);
            bounds(0, "impulse at every position");
        }
        for (run = 0; run < 2000; run++) {
            int lim = run < 1000 ? 23171 : ffm_rng_range(1, 23171);
            ffm_gen_random16(lim);
            load_gen(0);
            ffm_fft_run(0, inv);
            bounds(0, "random");
        }
    }
    /* corner inputs: values on the rails with the signs of a full-scale chirp, the
     * growth of a butterfly on the diagonal */
    for (run = 0; run < 512; run++) {
        int n;
        for (n = 0; n < FFM_N; n++) {
            double ang = FFM_PI * (double)n * (double)n * (double)run / FFM_N / FFM_N;
            ffm_fft_put(0, n, cos(ang) >= 0 ? 23171 : -23171, sin(ang) >= 0 ? 23171 : -23171);
        }
        ffm_fft_run(0, run & 1);
        bounds(0, "rail chirp");
    }
    printf("bfp: largest stored component %d (bound 23172), largest normalized input %d "
           "(bound 8192), largest exponent %d; tone of amplitude 23171: worst SQNR %.1f dB at "
           "bin %d\n",
           max_store_seen, max_norm_seen, max_e_seen, minsq, minsq_slot);
}

static void test_inverse(void)
{
    int run, n, bad = 0;
    double worst = 999.0;
    ffm_rng_seed(ffm_seed("ff-model-self-inverse"));
    for (run = 0; run < 40; run++) {
        int yi[FFM_N], yq[FFM_N], e1, e2;
        double sig = 0.0, err = 0.0, sc, q;
        ffm_gen_ofdm12(BACKOFF_FS);
        load_derotated(0);
        e1 = ffm_fft_run(0, 0);
        for (n = 0; n < FFM_N; n++) {
            int oi, oq;
            ffm_fft_get(0, n, &oi, &oq);
            ffm_fft_put(1, n, oi, oq);
        }
        e2 = ffm_fft_run(1, 1);
        for (n = 0; n < FFM_N; n++) {
            yi[n] = loaded_i[n];
            yq[n] = loaded_q[n];
        }
        sc = ldexp(1.0, e1 + e2) / FFM_N;
        for (n = 0; n < FFM_N; n++) {
            int oi, oq;
            ffm_fft_get(1, n, &oi, &oq);
            sig += (double)yi[n] * yi[n] + (double)yq[n] * yq[n];
            err += (oi * sc - yi[n]) * (oi * sc - yi[n]) + (oq * sc - yq[n]) * (oq * sc - yq[n]);
        }
        q = 10.0 * log10(sig / err);
        if (q < 50.0)
            bad++;
        if (q < worst)
            worst = q;
    }
    check(bad == 0, "inverse of a forward output: 512 y within 50 dB");
    printf("inverse after forward: 40 windows (rms 12 dB below full scale), worst SQNR of "
           "2^(E1+E2) inverse(forward(y)) / 512 against y %.1f dB\n",
           worst);
}

static void test_sqnr(const char *name, double backoff, double target)
{
    double minv = 999.0, sum = 0.0;
    int run, below = 0, clips = 0;
    ffm_rng_seed(ffm_seed(name));
    for (run = 0; run < SQNR_WINDOWS; run++) {
        double q;
        clips += ffm_gen_ofdm12(backoff);
        load_derotated(0);
        ffm_fft_run(0, run & 1);
        q = ffm_fft_sqnr(0);
        bounds(0, name);
        sum += q;
        if (q < minv)
            minv = q;
        if (q < target)
            below++;
    }
    check(below == 0, name);
    printf("sqnr %s: rms %.0f dB below full scale, %d windows (half inverse), min %.2f dB, mean "
           "%.2f dB, target %.0f dB each window, %d below, %d clipped components\n",
           name, backoff, SQNR_WINDOWS, minv, sum / SQNR_WINDOWS, target, below, clips);
}

/* block model: window list and starts of a generated frame (every window b =
 * min(cp_backoff, cp_len) samples before its symbol), 8x for cfo = 0, start phases from
 * the closed form, restart, a window too old after reset, readiness of a real-time
 * payload window at its last sample, and the back-off's rule over cp_len and cp_backoff */
static void test_blk(void)
{
    const int cp = 128, bo = FFM_CP_BACKOFF, bk = bo < cp ? bo : cp;
    int len = ffm_gen_frame(ffm_seed("ff-model-self-blk"), 30.0, 0.0, 12.0, 700, 3, 2, cp);
    int b = ffm_gen_boundary(), s0 = b + FFM_N + cp, n, w, bad = 0, r;
    long long exp_start[5];
    int kind, index, inv, start, phase, e, list, old;
    /* the specification's table, start - s0: -1536 - cp - b, -1024 - cp - b,
     * -512 + (k-1)(512 + cp) - b */
    exp_start[0] = s0 - 1536 - cp - bk;
    exp_start[1] = s0 - 1024 - cp - bk;
    for (w = 0; w < 3; w++)
        exp_start[2 + w] = s0 - 512 + (long long)w * (FFM_N + cp) - bk;
    ffm_blk_config(16, cp, bo);
    for (n = 0; n <= s0; n++)
        ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    r = ffm_blk_pulse(1, 0, 1, 2, 3, 0);
    check(r == 1 && ffm_blk_windows() == 3, "block model: backlog of three windows at the pulse");
    /* payload 2 is ready when its last sample, s0 + cp - b + 511, is written */
    for (; n < s0 + cp - bk + FFM_N - 1; n++)
        ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    check(ffm_blk_windows() == 3, "block model: payload 2 not ready before its last sample");
    ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    n++;
    check(ffm_blk_windows() == 4, "block model: payload 2 ready with its last sample");
    for (; n < len; n++)
        ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    check(ffm_blk_windows() == 5 && !ffm_blk_active(), "block model: five windows, list ended");
    for (w = 0; w < 5 && ffm_blk_win(w, &kind, &index, &inv, &start, &phase, &e, &list, &old); w++) {
        int yi, yq;
        if (start != (int)(exp_start[w] & 0xffff) || old || phase != 0 ||
            kind != (w < 2 ? FFM_KIND_REF : FFM_KIND_PAY) || index != (w < 2 ? w : w - 1))
            bad++;
        if (ffm_win_offset(kind, w < 2 ? w : w - 1, cp, bo) != exp_start[w] - b)
            bad++;
        for (n = 0; n < FFM_N; n++) {
            ffm_blk_loaded(w, n, &yi, &yq);
            if (yi != 8 * ffm_gen_i((int)exp_start[w] + n) || yq != 8 * ffm_gen_q((int)exp_start[w] + n))
                bad++;
        }
    }
    check(bad == 0, "block model: window starts, kinds, indices, loaded values 8x");
    /* with an offset: start phases from the closed form (d = o = start - B, b included);
     * a restart by a second pulse */
    ffm_blk_reset();
    for (n = 0; n <= s0; n++)
        ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    ffm_blk_pulse(1, 12345, 1, 1, 0, 1);
    for (; n < s0 + 700; n++)
        ffm_blk_sample(ffm_gen_i(n), ffm_gen_q(n));
    r = ffm_blk_pulse(1, -777, 1, 0, 2, 0);
    check(r == 2, "block model: a pulse with windows to come restarts");
    for (w = 0; w < ffm_blk_windows(); w++) {
        long long o;
        ffm_blk_win(w, &kind, &index, &inv, &start, &phase, &e, &list, &old);
        o = kind == FFM_KIND_REF ? (index == 0 ? -1024 : -512) - bk
                                 : cp + (long long)(index - 1) * (FFM_N + cp) - bk;
        if (list == 0 && phase != ffm_phase(12345, o))
            bad++;
        if (list == 0 && !inv)
            bad++;
    }
    check(bad == 0, "block model: start phases, inverse bit");
    /* right after reset reference 0 is not present: too old */
    ffm_blk_reset();
    for (n = 0; n < 1200; n++)
        ffm_blk_sample(1, 1);
    ffm_blk_pulse(1, 0, 0, 2, 1, 0);
    ffm_blk_win(0, &kind, &index, &inv, &start, &phase, &e, &list, &old);
    check(ffm_blk_windows() >= 1 && old == 1, "block model: a window not present is too old");
    /* the back-off: b = min(cp_backoff, cp_len) over the legal ranges */
    {
        int c, k, berr = 0;
        for (c = 0; c <= 496; c++)
            for (k = 0; k <= FFM_CP_BACKOFF_MAX; k++) {
                int bb = k < c ? k : c;
                if (ffm_backoff(c, k) != bb ||
                    ffm_win_offset(FFM_KIND_REF, 0, c, k) != -1024 - bb ||
                    ffm_win_offset(FFM_KIND_REF, 1, c, k) != -512 - bb ||
                    ffm_win_offset(FFM_KIND_PAY, 1, c, k) != c - bb ||
                    ffm_win_offset(FFM_KIND_PAY, 3, c, k) != c + 2LL * (FFM_N + c) - bb ||
                    ffm_win_start(600, FFM_KIND_PAY, 1, c, k) != ((600 - FFM_N - bb) & 0xffff))
                    berr++;
            }
        check(berr == 0, "block model: back-off b = min(cp_backoff, cp_len), every offset b early");
        check(ffm_backoff(0, FFM_CP_BACKOFF) == 0 && ffm_backoff(128, FFM_CP_BACKOFF) == 8 &&
                  ffm_backoff(496, FFM_CP_BACKOFF) == 8 && ffm_backoff(5, 16) == 5,
              "block model: b at cp_len 0, 128, 496 and a cyclic prefix shorter than cp_backoff");
    }
    /* the ring's deadline on the new first sample: at the pulse reference 0 is
     * D = 1536 + cp_len + b old; kept up to D = 2032, too old beyond */
    {
        int cps[3] = {488, 489, 496}, j;
        for (j = 0; j < 3; j++) {
            ffm_blk_config(16, cps[j], bo);
            for (n = 0; n < 2500; n++)
                ffm_blk_sample(n & 255, -(n & 127));
            ffm_blk_pulse(1, 0, 1, 2, 1, 0);
            ffm_blk_win(0, &kind, &index, &inv, &start, &phase, &e, &list, &old);
            check(ffm_blk_windows() == 3 && kind == FFM_KIND_REF && index == 0 &&
                      ffm_win_d(ffm_blk_wr_idx(), start) == 1536 + cps[j] + bo &&
                      old == (1536 + cps[j] + bo > FFM_D_MAX),
                  "block model: reference 0 too old exactly when 1536 + cp_len + b > 2032");
            ffm_blk_win(1, &kind, &index, &inv, &start, &phase, &e, &list, &old);
            check(old == 0, "block model: reference 1 kept at every legal cp_len");
        }
        ffm_blk_config(16, cp, bo);
    }
    printf("block model: frame of %d samples, boundary %d, %d windows checked, back-off %d "
           "(cp_len %d)\n", len, b, 5, bk, cp);
}

/* ------------------------------------------------------------------ clock by clock
 * The clock-level model against the figures the specification derives from its rules
 * ("Framing", latencies of a pulse and both reference windows in every state;
 * "Performance budget"): samples every 16 clocks, consumer ready. */
static long long ctl_clock;
static long long ctl_win_clock[8];
static int ctl_wins;
static long long ctl_first_read;
static long long ctl_last_bin[8];
static int ctl_last_bins;
static int ctl_out_list[8], ctl_out_kind[8], ctl_out_index[8], ctl_outs;

static void ctl_tick(int pulse, int refs, int count)
{
    int l, k, i, inv, bin, st, mf, ns;
    if (ffm_ctl_win_o(&l, &k, &i, &st, &mf) && ctl_wins < 8)
        ctl_win_clock[ctl_wins++] = ctl_clock;
    if (ctl_first_read < 0 && ffm_ctl_ring_read(&st, &mf, &ns))
        ctl_first_read = ctl_clock;
    if (ffm_ctl_out(&l, &k, &i, &inv, &bin)) {
        if (bin == 0 && ctl_outs < 8) {
            ctl_out_list[ctl_outs] = l;
            ctl_out_kind[ctl_outs] = k;
            ctl_out_index[ctl_outs++] = i;
        }
        if (bin == FFM_N - 1 && ctl_last_bins < 8)
            ctl_last_bin[ctl_last_bins++] = ctl_clock;
    }
    ffm_ctl_step(ctl_clock % 16 == 0, pulse, 1, 12345, 1, refs, count, 0, 1, 0);
    ctl_clock++;
}

static void ctl_marks(void)
{
    ctl_wins = 0;
    ctl_first_read = -1;
    ctl_last_bins = 0;
    ctl_outs = 0;
}

/* clocks until the frame cycle 1 of a sample (strobe in clock % 16 == 0) */
static void ctl_to_cycle1(void)
{
    while (ctl_clock % 16 != 2)
        ctl_tick(0, 2, 1);
}

static void test_ctl(void)
{
    long long t;
    int n, b_unl = -1, taken0 = 0;
    ffm_ctl_config(16, 128, FFM_CP_BACKOFF);
    ctl_clock = 0;
    for (n = 0; n < 2200 * 16; n++)
        ctl_tick(0, 2, 1);
    /* a pulse into the idle block: the latency table and the backlog */
    ctl_to_cycle1();
    ctl_marks();
    t = ctl_clock;
    ctl_tick(1, 2, 1);
    for (n = 0; n < 20000; n++)
        ctl_tick(0, 2, 1);
    check(ctl_wins == 3 && ctl_win_clock[0] == t + 3, "clock model: win_o of the first window at t + 3");
    check(ctl_first_read == t + 5, "clock model: first ring read at t + 5");
    check(ctl_last_bins == 3 && ctl_last_bin[0] - t <= 5737 && ctl_last_bin[1] - t <= 10399 &&
              ctl_last_bin[2] - t <= 15061,
          "clock model: backlog out by pulse + 5,737, + 10,399, + 15,061");
    printf("clock model: idle pulse: win_o at t + %lld, first read t + %lld, bin 511 of the "
           "backlog at t + %lld, %lld, %lld (spec: 5,737, 10,399, 15,061)\n",
           ctl_win_clock[0] - t, ctl_first_read - t, ctl_last_bin[0] - t, ctl_last_bin[1] - t,
           ctl_last_bin[2] - t);
    /* a pulse finding a load and a transform: both abandoned, references on time */
    ctl_to_cycle1();
    ctl_tick(1, 2, 3);
    while (!((ffm_ctl_phase(0) == FFM_PH_XFORM && ffm_ctl_phase(1) == FFM_PH_LOAD) ||
             (ffm_ctl_phase(1) == FFM_PH_XFORM && ffm_ctl_phase(0) == FFM_PH_LOAD)))
        ctl_tick(0, 2, 3);
    ctl_marks();
    t = ctl_clock;
    n = ffm_ctl_count(FFM_FL_ABANDON);
    ctl_tick(1, 2, 1);
    ctl_tick(0, 2, 1);
    ctl_tick(0, 2, 1);
    check(ffm_ctl_count(FFM_FL_ABANDON) == n + 2 && ffm_ctl_flag(FFM_FL_ABANDON),
          "clock model: a pulse finding a load and a transform abandons 2, flag at t + 2");
    for (n = 0; n < 1000; n++)
        ctl_tick(0, 2, 1);
    check(ctl_wins >= 2 && ctl_win_clock[0] == t + 3 && ctl_win_clock[1] <= t + 566,
          "clock model: after an abandon reference 0 sent at t + 3, reference 1 by t + 566");
    printf("clock model: pulse in a load with a transform: abandoned 2, references sent at "
           "t + %lld and t + %lld (spec: 3 and at most 566)\n",
           ctl_win_clock[0] - t, ctl_win_clock[1] - t);
    /* a pulse while a window unloads: it completes, then the new list's reference 0 */
    while (1) {
        for (n = 0; n < 2; n++)
            if (ffm_ctl_phase(n) == FFM_PH_UNLOAD && ffm_ctl_taken(n) >= 100)
                b_unl = n;
        if (b_unl >= 0)
            break;
        ctl_tick(0, 2, 1);
    }
    taken0 = ffm_ctl_taken(b_unl);
    ctl_marks();
    ctl_tick(1, 2, 1);
    for (n = 0; n < 8000; n++)
        ctl_tick(0, 2, 1);
    check(ctl_last_bins >= 2 && ctl_outs >= 1 && ctl_out_list[0] == ffm_ctl_list() &&
              ctl_out_kind[0] == FFM_KIND_REF && ctl_out_index[0] == 0,
          "clock model: a window unloading completes, then the new reference 0");
    printf("clock model: a pulse with bin %d of a window taken: it completes, next out: list %d "
           "kind %d index %d\n",
           taken0, ctl_out_list[0], ctl_out_kind[0], ctl_out_index[0]);
    check(ffm_ctl_errors() == 0, "clock model: its own state consistent");
}

int main(void)
{
    test_table();
    test_phase();
    test_rotator();
    test_bfp();
    test_inverse();
    test_blk();
    test_ctl();
    test_sqnr("ff-model-self-full-scale", BACKOFF_FS, SQNR_FS_DB);
    test_sqnr("ff-model-self-backed-off", BACKOFF_BO, SQNR_BO_DB);
    if (failures) {
        printf("%d checks failed\n", failures);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}

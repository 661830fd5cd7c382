/* chan_est reference model: self test (chan_est specification, "Verification",
 * ce_model_self). The log tables against the values the specification lists, the
 * converter's error bound, the closed-form reciprocal against the non-restoring
 * iteration, the bounds of the arithmetic, and the block model's latencies against
 * the figures of sections "Schedule" and "Targets". Prints TEST PASSED on success. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cem.h"

#define CASES_DEFAULT "tests/cases/ce_model_self.txt"

/* The seed name of a kind in the case list: lines "kind name", '#' starts a comment. */
static int case_name(const char *path, const char *kind, char *name, int size)
{
    char line[256], k[64], n[128];
    FILE *f = fopen(path, "r");
    int found = 0;
    if (!f)
        return 0;
    while (!found && fgets(line, sizeof line, f)) {
        char *hash = strchr(line, '#');
        if (hash)
            *hash = 0;
        if (sscanf(line, "%63s %127s", k, n) == 2 && strcmp(k, kind) == 0) {
            snprintf(name, (size_t)size, "%s", n);
            found = 1;
        }
    }
    fclose(f);
    return found;
}

static char seed_recip[128], seed_hbound[128], seed_ram[128];

static int n_fail;
static long long n_check;

static void check(int ok, const char *what, long long a, long long b)
{
    n_check++;
    if (!ok) {
        n_fail++;
        if (n_fail <= 30)
            printf("FAIL: %s (%lld, %lld)\n", what, a, b);
    }
}

/* ------------------------------------------------------------ log converter */
static const int dbp_spec[42] = {0,    48,   96,   144,  193,  241,  289,  337,  385,  433,  482,
                                 530,  578,  626,  674,  722,  771,  819,  867,  915,  963,  1011,
                                 1060, 1108, 1156, 1204, 1252, 1300, 1349, 1397, 1445, 1493, 1541,
                                 1589, 1638, 1686, 1734, 1782, 1830, 1878, 1927, 1975};
static const int dbm_spec[64] = {1,  2,  3,  4,  5,  6,  7,  8,  9,  10, 11, 11, 12, 13, 14, 15,
                                 16, 17, 18, 18, 19, 20, 21, 22, 23, 23, 24, 25, 26, 26, 27, 28,
                                 29, 29, 30, 31, 31, 32, 33, 33, 34, 35, 35, 36, 37, 37, 38, 39,
                                 39, 40, 40, 41, 42, 42, 43, 43, 44, 45, 45, 46, 46, 47, 47, 48};

static void test_log(void)
{
    int p, m;
    double worst = 0.0;
    long long prev_x = 0;
    int prev_lg = -1;
    for (p = 0; p < 42; p++)
        check(cem_dbp(p) == dbp_spec[p], "DBP entry", p, cem_dbp(p));
    for (m = 0; m < 64; m++)
        check(cem_dbm(m) == dbm_spec[m], "DBM entry", m, cem_dbm(m));
    /* the tables' distance from a rounding tie */
    for (p = 0; p < 42; p++) {
        double v = 160.0 * log10(2.0) * p;
        check(fabs(v - floor(v) - 0.5) > 0.005, "DBP tie", p, 0);
    }
    for (m = 0; m < 64; m++) {
        double v = 80.0 * (log10(1.0 + m / 64.0) + log10(1.0 + (m + 1) / 64.0));
        check(fabs(v - floor(v) - 0.5) > 0.005, "DBM tie", m, 0);
    }
    /* error at every cell edge (the lowest and the highest x of each cell) */
    for (p = 0; p < 42; p++)
        for (m = 0; m < 64; m++) {
            long long lo, hi;
            double e1, e2;
            if (p >= 6) {
                lo = (64LL + m) << (p - 6);
                hi = ((64LL + m + 1) << (p - 6)) - 1;
            } else {
                /* cells below bit 6: only x with x * 2^(6-p) mod 64 = m exist */
                long long x = (1LL << p) + (((long long)m) >> (6 - p));
                if ((((x << (6 - p)) & 63)) != m)
                    continue;
                lo = hi = x;
            }
            e1 = fabs(cem_lg(lo) / 16.0 - 10.0 * log10((double)lo));
            e2 = fabs(cem_lg(hi) / 16.0 - 10.0 * log10((double)hi));
            if (e1 > worst)
                worst = e1;
            if (e2 > worst)
                worst = e2;
        }
    printf("log converter: worst error %.4f dB at the cell edges (bound 0.090)\n", worst);
    check(worst <= 0.090, "LG error bound x1e4", (long long)(worst * 1e4), 900);
    /* monotone on a dense sweep */
    for (prev_x = 1; prev_x < 200000; prev_x++) {
        int lg = cem_lg(prev_x);
        check(lg >= prev_lg, "LG monotone", prev_x, lg);
        prev_lg = lg;
    }
    check(cem_lg(1) == 1, "LG(1)", cem_lg(1), 1);
    check(cem_lg((1LL << 42) - 1) <= 2023, "LG of the largest sum", cem_lg((1LL << 42) - 1), 2023);
}

/* ------------------------------------------------------------ reciprocal */
static void one_recip(int a, int b, double *worst_rel)
{
    int qi, qq, f, qi2, qq2, f2, ti, tq, bad;
    int w1 = cem_recip(a, b, &qi, &qq, &f);
    int w2 = cem_div_nr(a, b, &qi2, &qq2, &f2, &ti, &tq, &bad);
    check(w1 == w2 && qi == qi2 && qq == qq2 && f == f2, "recip closed form = iteration",
          ((long long)a << 20) ^ b, ((long long)qi2 << 16) ^ qq2);
    check(bad == 0, "partial remainder within [-D, D)", a, b);
    check(qi >= -4096 && qi <= 4096 && qq >= -4096 && qq <= 4096, "quotient range", qi, qq);
    if (a != 0 || b != 0) {
        long long n = (long long)a * a + (long long)b * b;
        double s = ldexp(1.0, CEM_RQ_FRAC + f);
        double er = qi - a * s / (double)n, eq = qq + b * s / (double)n;
        double mag = sqrt((double)a * a + (double)b * b) * s / (double)n;
        double rel = sqrt(er * er + eq * eq) / mag;
        check(fabs(er) <= 0.5 && fabs(eq) <= 0.5, "rounding within 1/2", qi, qq);
        check(qi != 0 || qq != 0, "active entry has a non-zero quotient", a, b);
        check(f == ((int)floor(log2((double)n)) >> 1), "f = floor(log2 N) >> 1", f, n);
        check(mag * sqrt(2.0) > ldexp(1.0, 11) - 1e-9, "largest quotient above 2^10.5 (x sqrt2)", a, b);
        if (rel > *worst_rel)
            *worst_rel = rel;
        check(cem_ent_code(w1) == CEM_ENT_ACTIVE, "active code", a, b);
    } else {
        check(cem_ent_code(w1) == CEM_ENT_ZERO, "zero code", a, b);
    }
}

static void test_recip(void)
{
    const int ext[] = {1, -1, 2, -2, 3, -3, 181, -181, 32767, -32767, -32768, 16384, -16384, 23170, -23171};
    double worst_rel = 0.0;
    long long k;
    int i, j, e, sa, sb;
    cem_rng_seed(cem_seed(seed_recip));
    for (i = 0; i < (int)(sizeof ext / sizeof ext[0]); i++)
        for (j = 0; j < (int)(sizeof ext / sizeof ext[0]); j++) {
            one_recip(ext[i], ext[j], &worst_rel);
            one_recip(ext[i], 0, &worst_rel);
            one_recip(0, ext[j], &worst_rel);
        }
    one_recip(0, 0, &worst_rel);
    /* powers of two and their neighbours, every sign combination */
    for (e = 0; e <= 15; e++)
        for (sa = -1; sa <= 1; sa += 2)
            for (sb = -1; sb <= 1; sb += 2) {
                int p2 = e == 15 ? 32768 : 1 << e;
                int a = sa * p2, b = sb * p2;
                if (a > 32767 || b > 32767) {
                    if (a == 32768)
                        a = 32767;
                    if (b == 32768)
                        b = 32767;
                }
                one_recip(a, b, &worst_rel);
                one_recip(a, 0, &worst_rel);
                one_recip(0, b, &worst_rel);
                one_recip(a, sb, &worst_rel);
            }
    /* every pair of small magnitudes */
    for (i = -64; i <= 64; i++)
        for (j = -64; j <= 64; j++)
            one_recip(i, j, &worst_rel);
    /* random, uniform and log-uniform magnitudes */
    for (k = 0; k < 400000; k++) {
        int a, b;
        if (k & 1) {
            a = cem_rng_range(-32768, 32767);
            b = cem_rng_range(-32768, 32767);
        } else {
            int ea = cem_rng_range(0, 15), eb = cem_rng_range(0, 15);
            a = cem_rng_range(-(1 << ea), (1 << ea) - 1);
            b = cem_rng_range(-(1 << eb), (1 << eb) - 1);
        }
        one_recip(a, b, &worst_rel);
    }
    printf("reciprocal: worst relative error %.3g (%.1f dB; bound 2^-11 = -66.2 dB)\n", worst_rel,
           20.0 * log10(worst_rel));
    check(worst_rel < ldexp(1.0, -11), "relative error of R below 2^-11", (long long)(worst_rel * 1e9), 0);
    /* exactly 4096 for a power of two on one axis */
    {
        int qi, qq, f;
        cem_recip(1024, 0, &qi, &qq, &f);
        check(qi == 4096 && qq == 0, "R of 1024 is 4096 2^-(12+5)", qi, f);
        cem_recip(0, -256, &qi, &qq, &f);
        check(qi == 0 && qq == 4096, "R of -256j", qq, f);
    }
}

/* ------------------------------------------------------------ estimate arithmetic */
static void test_est(void)
{
    int worst = 0;
    long long k;
    int s, v, sh;
    /* nrm against the definition by division */
    for (v = -70000; v <= 70000; v += 7)
        for (sh = 0; sh <= 18; sh++) {
            long long want = sh == 0 ? v : (long long)floor(((double)v + ldexp(1.0, sh - 1)) / ldexp(1.0, sh));
            check(cem_nrm(v, sh) == want, "nrm", v, sh);
        }
    /* Ĥ bound at the corners: C_O = +-46344 per component, q within the table's range */
    cem_rng_seed(cem_seed(seed_hbound));
    for (k = 0; k < 400000; k++) {
        int a = cem_rng_range(-32768, 32767), b = cem_rng_range(-32768, 32767);
        int qi, qq, f, hr, hi;
        int cr = (k & 3) ? cem_rng_range(-46344, 46344) : ((k & 4) ? 46344 : -46344);
        int ci = (k & 3) ? cem_rng_range(-46344, 46344) : ((k & 8) ? 46344 : -46344);
        if ((k & 15) == 3) {
            a = (k & 16) ? 1 << cem_rng_range(0, 14) : 0;
            b = a == 0 ? 1 << cem_rng_range(0, 14) : 0;
        }
        cem_recip(a, b, &qi, &qq, &f);
        for (s = 0; s <= 15; s += 15) {
            cem_hest(cr, ci, qi, qq, s, &hr, &hi);
            if (abs(hr) > worst)
                worst = abs(hr);
            if (abs(hi) > worst)
                worst = abs(hi);
        }
    }
    printf("estimate: largest component %d (bound %d)\n", worst, CEM_H_BOUND);
    check(worst <= CEM_H_BOUND, "H bound", worst, CEM_H_BOUND);
    /* levels: special cases */
    {
        int sg, no, sn;
        cem_qual_levels(0, 0, 0, 0, &sg, &no, &sn);
        check(sg == -4096 && no == -4096 && sn == -4096, "levels with n = 0", sg, sn);
        cem_qual_levels(1000, 0, 10, 0, &sg, &no, &sn);
        check(sn == 4095 && no == -4096, "SNR with SN = 0", sn, no);
        cem_qual_levels(-5, 100, 10, 0, &sg, &no, &sn);
        check(sg == -4096 && sn == -4096, "SX <= 0", sg, sn);
        cem_qual_levels((1LL << 41) - 1, (1LL << 42) - 1, 1, 18, &sg, &no, &sn);
        check(sg <= 4095 && no <= 4095 && sg >= -4096, "levels in 13 bits", sg, no);
        /* SN_c: SN less SX >> 15, clamped at 0, only for SX > 0 */
        check(cem_sn_corr(1LL << 20, 100) == 68, "SN_c = SN - (SX >> 15)", cem_sn_corr(1LL << 20, 100), 68);
        check(cem_sn_corr(1LL << 30, 100) == 0, "SN_c clamped at 0", cem_sn_corr(1LL << 30, 100), 0);
        check(cem_sn_corr(-(1LL << 30), 100) == 100, "SN_c = SN for SX <= 0", 0, 0);
        check(cem_sn_corr((1LL << 15) - 1, 7) == 7, "SX >> 15 floors", 0, 0);
        cem_qual_levels(1LL << 30, 100, 10, 0, &sg, &no, &sn);
        check(sn == 4095 && no == -4096, "SN_c = 0: SNR +4095, noise -4096", sn, no);
    }
}

/* ------------------------------------------------------------ block model latencies */
typedef struct {
    int valid, i, q, bin, last, kind, index, exp, mask;
} obs_t;

static obs_t obs;
static int q_valid_seen;

static void clk(int in_valid, int i, int q, int bin, int last, int kind, int index, int exp, int nref,
                int ld_valid, int ld_clear, int ld_bin, int a, int b)
{
    int qv, sg, no, sn, nb;
    cem_blk_out(&obs.valid, &obs.i, &obs.q, &obs.bin, &obs.last, &obs.kind, &obs.index, &obs.exp,
                &obs.mask);
    cem_blk_q(&qv, &sg, &no, &sn, &nb);
    q_valid_seen = qv;
    cem_blk_step(in_valid, i, q, bin, last, kind, index, exp, nref, ld_valid, ld_clear, ld_bin, a, b, 1, 0);
}

static void idle(int n)
{
    while (n-- > 0)
        clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0, 0);
}

static void test_block(void)
{
    int in_ready, ld_ready, complete, count, busy;
    long long t0, t;
    int k;
    cem_blk_scramble(cem_seed(seed_ram));
    cem_blk_reset();
    /* the sweep after reset: ld_ready high 512 clocks after release */
    t0 = cem_blk_clock();
    for (;;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready || cem_blk_clock() - t0 > 2000)
            break;
        idle(1);
    }
    check(cem_blk_clock() - t0 == 512, "sweep after reset: ld_ready in clock 512", cem_blk_clock() - t0, 512);
    /* a non-zero entry: the next transfer 35 clocks later; a zero entry: 5 */
    t0 = cem_blk_clock();
    clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 1, 0, 7, 1000, -300);
    for (;;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready || cem_blk_clock() - t0 > 2000)
            break;
        idle(1);
    }
    check(cem_blk_clock() - t0 == CEM_LD_CLKS, "non-zero entry: LD_CLKS", cem_blk_clock() - t0, CEM_LD_CLKS);
    check(count == 1, "count after one entry", count, 1);
    t0 = cem_blk_clock();
    clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 1, 0, 8, 0, 0);
    for (;;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready || cem_blk_clock() - t0 > 2000)
            break;
        idle(1);
    }
    check(cem_blk_clock() - t0 == CEM_LD_ZERO_CLKS, "zero entry: LD_ZERO_CLKS", cem_blk_clock() - t0,
          CEM_LD_ZERO_CLKS);
    /* a full table: 512 non-zero entries, each offered when ld_ready is high */
    t0 = cem_blk_clock();
    for (k = 0; k < CEM_N;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready) {
            clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 1, 0, k, 3000 + k, -2000 + 3 * k);
            k++;
        } else {
            idle(1);
        }
    }
    for (;;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready || cem_blk_clock() - t0 > 40000)
            break;
        idle(1);
    }
    check(cem_blk_clock() - t0 == 512 * CEM_LD_CLKS, "full table in 17,920 clocks", cem_blk_clock() - t0,
          512 * CEM_LD_CLKS);
    check(complete && count == 512, "table complete", complete, count);
    /* a clear: ld_ready high 513 clocks after the transfer */
    t0 = cem_blk_clock();
    clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 1, 1, 0, 0, 0);
    for (;;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready || cem_blk_clock() - t0 > 2000)
            break;
        idle(1);
    }
    check(cem_blk_clock() - t0 == 513, "clear: ld_ready 513 clocks after", cem_blk_clock() - t0, 513);
    check(count == 0 && !complete, "clear empties the table", count, complete);
    /* reload a constant-magnitude table, then a frame: reference 0, reference 1 (equal):
     * the estimate's bin k 8 clocks after reference 1's bin k, q_valid 12 clocks after
     * its last, SN = 0 hence q_snr = +4095 */
    for (k = 0; k < CEM_N;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready) {
            {
                const int used = k != 0 && k <= 400;
                clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 1, 0, k, used ? 4096 : 0, used ? ((k & 1) ? 4096 : -4096) : 0);
            }
            k++;
        } else {
            idle(1);
        }
    }
    idle(40);
    for (k = 0; k < CEM_N; k++)
        clk(1, 100 + k, -50 - k, k, k == CEM_N - 1, 0, 0, 3, 2, 0, 0, 0, 0, 0);
    idle(10);
    {
        long long taken[CEM_N], seen[CEM_N], last_taken = 0, q_at = -1;
        int est_ok = 1;
        for (k = 0; k < CEM_N; k++)
            seen[k] = -1;
        for (k = 0; k < CEM_N; k++) {
            taken[k] = cem_blk_clock();
            clk(1, 100 + k, -50 - k, k, k == CEM_N - 1, 0, 1, 3, 2, 0, 0, 0, 0, 0);
            if (obs.valid && obs.kind == CEM_KIND_EST)
                seen[obs.bin] = cem_blk_clock() - 1;
        }
        last_taken = taken[CEM_N - 1];
        for (t = 0; t < 40; t++) {
            clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0, 0);
            if (obs.valid && obs.kind == CEM_KIND_EST)
                seen[obs.bin] = cem_blk_clock() - 1;
            if (q_valid_seen && q_at < 0)
                q_at = cem_blk_clock() - 1;
        }
        for (k = 0; k < CEM_N; k++)
            if (seen[k] != taken[k] + CEM_PIPE_LAT)
                est_ok = 0;
        check(est_ok, "estimate bin k at PIPE_LAT after reference 1's bin k", seen[0] - taken[0], CEM_PIPE_LAT);
        check(q_at == last_taken + 12, "q_valid 12 clocks after the last bin", q_at - last_taken, 12);
        {
            int qv, sg, no, sn, nb;
            cem_blk_q(&qv, &sg, &no, &sn, &nb);
            check(sn == CEM_LVL_MAX && nb == 400, "equal copies: SNR +4095, 400 active bins", sn, nb);
        }
    }
}

int main(int argc, char **argv)
{
    const char *cases = argc > 1 ? argv[1] : CASES_DEFAULT;
    if (!case_name(cases, "recip", seed_recip, sizeof seed_recip) ||
        !case_name(cases, "hbound", seed_hbound, sizeof seed_hbound) ||
        !case_name(cases, "ram", seed_ram, sizeof seed_ram)) {
        printf("TEST FAILED: case list %s unreadable or incomplete\n", cases);
        return 1;
    }
    test_log();
    test_recip();
    test_est();
    test_block();
    printf("ce_model_self: %lld checks, %d failed\n", n_check, n_fail);
    if (n_fail == 0) {
        printf("TEST PASSED\n");
        return 0;
    }
    printf("TEST FAILED\n");
    return 1;
}

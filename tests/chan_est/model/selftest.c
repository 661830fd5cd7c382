/* chan_est reference model: self test (chan_est specification, "Verification",
 * ce_model_self). The log tables against the values the specification lists, the
 * converter's error bound, the closed-form reciprocal against the non-restoring
 * iteration, the bounds of the arithmetic, the table of the framer's share near a whole
 * spacing against its definition, h of an offset and SN_c against values worked by
 * hand, the block model's latencies against the figures of sections
 * "Schedule" and "Targets", and the clocks of its frame offset registers. Prints TEST
 * PASSED on success. */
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
        cem_qual_levels(0, 0, 0, 0, 0, &sg, &no, &sn);
        check(sg == -4096 && no == -4096 && sn == -4096, "levels with n = 0", sg, sn);
        cem_qual_levels(1000, 0, 10, 0, 0, &sg, &no, &sn);
        check(sn == 4095 && no == -4096, "SNR with SN = 0", sn, no);
        cem_qual_levels(-5, 100, 10, 0, 0, &sg, &no, &sn);
        check(sg == -4096 && sn == -4096, "SX <= 0", sg, sn);
        cem_qual_levels((1LL << 41) - 1, (1LL << 42) - 1, 1, 18, 0, &sg, &no, &sn);
        check(sg <= 4095 && no <= 4095 && sg >= -4096, "levels in 13 bits", sg, no);
        cem_qual_levels((1LL << 41) - 1, (1LL << 42) - 1, 1, 18, 4096, &sg, &no, &sn);
        check(sg <= 4095 && no <= 4095 && sg >= -4096, "levels in 13 bits, h = 4096", sg, no);
        cem_qual_levels(1000, 0, 10, 0, 4096, &sg, &no, &sn);
        check(sn == 4095 && no == -4096, "SNR with SN = 0, h = 4096", sn, no);
        /* SX <= 0 with h = 4096: SN_c = SN = 100, q_noise = LG(100) - LG(10) - 48 = (289 +
         * 31) - (144 + 16) - 48 = 112 */
        cem_qual_levels(-5, 100, 10, 0, 4096, &sg, &no, &sn);
        check(sg == -4096 && sn == -4096 && no == 112, "SX <= 0 with h: nothing subtracted", sg, no);
    }
}

/* ------------------------------------------------------------ the share near a whole spacing
 * c(m) of the specification's definition (cem_share_c) against the table HW, its symmetry
 * in m, and its closed form while the copies differ by a common phase. */
#define SHARE_TOL_HW 1         /* HW[i] against the rounded c, table units */
#define SHARE_TIE_MIN 1e-6     /* farther from a rounding tie, double precision decides the entry */
#define SHARE_TOL_SYM 2e-7     /* |c(-m) - c(m)| */
#define SHARE_TOL_SMALL 1e-9   /* |c(m) - (2 pi/512)^2 (m/128)^2| for m < 32 */
#define SHARE_TOL_CELL 6.6e-6  /* |c(m) - 2^-27 HW[|m| >> 2]|, the specification's figure */
#define SHARE_COMMON_M 32      /* below it the copies differ by one phase in every sample */
#define HW_MAX 6274            /* the table's largest entry, HW[12] */

static void test_share(void)
{
    double c_pos[CEM_OFS_NEAR_LIM];
    double worst_sym = 0.0, worst_small = 0.0, worst_cell = 0.0, closest_tie = 1.0;
    int i, j, m, worst_diff = 0, n_equal = 0, tie_i = -1, worst_cell_m = -1, top = 0;
    for (m = 0; m < CEM_OFS_NEAR_LIM; m++)
        c_pos[m] = cem_share_c(m);
    /* (a) HW[i] = round(2^27 (max + min) / 2 of c over m = 4i .. 4i + 3) */
    for (i = 0; i < CEM_OFS_NEAR_N; i++) {
        const int cell = 1 << CEM_OFS_NEAR_SHIFT;
        double c_max = c_pos[cell * i], c_min = c_pos[cell * i], v, tie;
        int r, hw = cem_hw_near(i);
        for (j = 1; j < cell; j++) {
            c_max = fmax(c_max, c_pos[cell * i + j]);
            c_min = fmin(c_min, c_pos[cell * i + j]);
        }
        v = ldexp(0.5 * (c_max + c_min), 27);
        r = (int)floor(v + 0.5);
        tie = fabs(v - floor(v) - 0.5);
        check(abs(r - hw) <= SHARE_TOL_HW, "HW[i] = round(2^27 (max + min) / 2 of c)", i, r - hw);
        /* c's rounding errors in double precision are below 1e-8 of a table unit: away from
         * a tie the entry is exactly the rounded value */
        check(tie <= SHARE_TIE_MIN || r == hw, "HW[i] exact away from a rounding tie", i, r - hw);
        if (abs(r - hw) > abs(worst_diff))
            worst_diff = r - hw;
        n_equal += r == hw;
        if (tie < closest_tie) {
            closest_tie = tie;
            tie_i = i;
        }
        for (j = 0; j < cell; j++) {
            const double dev = fabs(c_pos[cell * i + j] - ldexp((double)hw, -27));
            if (dev > worst_cell) {
                worst_cell = dev;
                worst_cell_m = cell * i + j;
            }
        }
        check(hw > 0 && hw <= HW_MAX, "HW entry within 1 .. 6274", i, hw);
        if (hw > top)
            top = hw;
    }
    check(top == HW_MAX && cem_hw_near(12) == HW_MAX, "HW's largest entry is HW[12] = 6274", top, HW_MAX);
    check(cem_hw_near(-1) == -1 && cem_hw_near(CEM_OFS_NEAR_N) == -1, "HW index outside the table",
          cem_hw_near(-1), cem_hw_near(CEM_OFS_NEAR_N));
    printf("share table: HW against c, worst difference %d (%d of %d equal), closest to a rounding tie "
           "HW[%d] at %.6f of a table unit\n",
           worst_diff, n_equal, CEM_OFS_NEAR_N, tie_i, closest_tie);
    check(worst_cell <= SHARE_TOL_CELL, "c within 6.6e-6 of its cell's table value x1e9",
          (long long)(worst_cell * 1e9), worst_cell_m);
    /* (b) c(-m) = c(m) */
    for (m = 0; m < CEM_OFS_NEAR_LIM; m++) {
        const double d = fabs(cem_share_c(-m) - c_pos[m]);
        check(d <= SHARE_TOL_SYM, "c(-m) = c(m) within 2e-7, x1e12", m, (long long)(d * 1e12));
        worst_sym = fmax(worst_sym, d);
    }
    /* (c) below 32 LSB of a whole spacing the copies differ by m/128 steps in every sample:
     * g is one constant, only G_0 is non-zero, w(0) = 400, c = |g|^2 = 4 sin^2(pi m/2^16),
     * (2 pi/512)^2 (m/128)^2 to a relative (pi m/2^16)^2 / 3 < 1e-6 */
    check(c_pos[0] == 0.0, "c(0) = 0: the copies rounded alike", 0, 0);
    for (m = 1; m < SHARE_COMMON_M; m++) {
        const double step = 2.0 * CEM_PI / CEM_N, u = m / 128.0;
        const double d = fabs(c_pos[m] - step * step * u * u);
        check(d <= SHARE_TOL_SMALL, "c(m) = (2 pi/512)^2 (m/128)^2 for m < 32, x1e15", m,
              (long long)(d * 1e15));
        worst_small = fmax(worst_small, d);
    }
    /* a whole number of steps between the copies (m = 128, 256): 512 m = 0 mod 2^16, the
     * two copies' rounding errors are equal sample by sample */
    check(c_pos[128] == 0.0 && c_pos[256] == 0.0, "c = 0 at m = 128 and 256", 0, 0);
    printf("share: c(-m) - c(m) at most %.3g (limit 2e-7); common phase, m < 32: within %.3g of "
           "(2 pi/512)^2 (m/128)^2; c within %.3g of its cell's HW at m = %d (limit 6.6e-6)\n",
           worst_sym, worst_small, worst_cell, worst_cell_m);
}

/* ------------------------------------------------------------ the framer's share of D
 * m = cfo mod 2^16 in -32768 .. 32767; h = HW[|m| >> 2] for |m| < 352, else f (128 - f)
 * with f the low 7 bits of cfo; 0 with cfo_valid low. t = SX >> 14; SN_c = max(0, SN -
 * ((t h) >> 13)) for SX > 0, else SN. Every expected value below is worked by hand from
 * these lines and the table of the specification. */
#define SPACING (1 << CEM_OFS_M_W) /* one spacing of the offset: cfo 2^16 */
#define QUARTER 16384              /* a quarter spacing: far from a whole one */

static void test_corr(void)
{
    int f, sg, no, sn, s, d, cfo, top = 0, n_top = 0;
    /* near a whole spacing, h from the table: m and the entry |m| >> 2 */
    check(cem_corr_h(0, 1) == 6, "h of cfo 0: m = 0, HW[0] = 6", cem_corr_h(0, 1), 6);
    check(cem_corr_h(1, 1) == 6, "h of cfo 1: m = 1, HW[0] = 6", cem_corr_h(1, 1), 6);
    check(cem_corr_h(31, 1) == 1076, "h of cfo 31: HW[7] = 1076", cem_corr_h(31, 1), 1076);
    check(cem_corr_h(32, 1) == 2304, "h of cfo 32: HW[8] = 2304", cem_corr_h(32, 1), 2304);
    check(cem_corr_h(35, 1) == 2304, "h of cfo 35: HW[8] = 2304", cem_corr_h(35, 1), 2304);
    check(cem_corr_h(36, 1) == 4227, "h of cfo 36: HW[9] = 4227", cem_corr_h(36, 1), 4227);
    check(cem_corr_h(351, 1) == 4099, "h of cfo 351: HW[87] = 4099, the last entry", cem_corr_h(351, 1), 4099);
    /* 352 is the first m past the table: f = 352 - 256 = 96, 96 x 32 */
    check(cem_corr_h(352, 1) == 3072, "h of cfo 352: f = 96, 96 x 32", cem_corr_h(352, 1), 3072);
    /* negative m: its magnitude indexes the table */
    check(cem_corr_h(-1, 1) == 6, "h of cfo -1: |m| = 1, HW[0]", cem_corr_h(-1, 1), 6);
    check(cem_corr_h(-351, 1) == 4099, "h of cfo -351: |m| = 351, HW[87]", cem_corr_h(-351, 1), 4099);
    /* -352 = -3 x 128 + 32: f = 32, 32 x 96 */
    check(cem_corr_h(-352, 1) == 3072, "h of cfo -352: f = 32, 32 x 96", cem_corr_h(-352, 1), 3072);
    /* other whole spacings: only the low 16 bits count */
    check(cem_corr_h(SPACING + 40, 1) == 5405, "h of cfo 2^16 + 40: m = 40, HW[10] = 5405",
          cem_corr_h(SPACING + 40, 1), 5405);
    check(cem_corr_h(-SPACING - 40, 1) == 5405, "h of cfo -2^16 - 40: m = -40, HW[10] = 5405",
          cem_corr_h(-SPACING - 40, 1), 5405);
    check(cem_corr_h(3 * SPACING + 351, 1) == 4099, "h of cfo 3 x 2^16 + 351: m = 351, HW[87]",
          cem_corr_h(3 * SPACING + 351, 1), 4099);
    /* half a spacing: m = -32768, |m| = 32768 far from a whole spacing, f = 0 */
    check(cem_corr_h(32768, 1) == 0, "h of cfo 32768: m = -32768, f = 0", cem_corr_h(32768, 1), 0);
    check(cem_corr_h(-32768, 1) == 0, "h of cfo -32768: m = -32768, f = 0", cem_corr_h(-32768, 1), 0);
    /* 32767 = 255 x 128 + 127: f = 127, 127 x 1 */
    check(cem_corr_h(32767, 1) == 127, "h of cfo 32767: f = 127, 127 x 1", cem_corr_h(32767, 1), 127);
    /* far from a whole spacing, f = 64: 16448 = 128 x 128 + 64 and -16448 = -129 x 128 + 64 */
    check(cem_corr_h(QUARTER + 64, 1) == 4096, "h of cfo 16448: f = 64, 64 x 64", cem_corr_h(QUARTER + 64, 1),
          4096);
    check(cem_corr_h(-QUARTER - 64, 1) == 4096, "h of cfo -16448: f = 64", cem_corr_h(-QUARTER - 64, 1), 4096);
    /* the earlier cfo values, now near a whole spacing: the table's entries */
    check(cem_corr_h(128, 1) == 220, "h of cfo 128: HW[32] = 220", cem_corr_h(128, 1), 220);
    check(cem_corr_h(64, 1) == 4825, "h of cfo 64: HW[16] = 4825", cem_corr_h(64, 1), 4825);
    check(cem_corr_h(127, 1) == 363, "h of cfo 127: HW[31] = 363", cem_corr_h(127, 1), 363);
    check(cem_corr_h(63, 1) == 5412, "h of cfo 63: HW[15] = 5412", cem_corr_h(63, 1), 5412);
    check(cem_corr_h(200, 1) == 4600, "h of cfo 200: HW[50] = 4600", cem_corr_h(200, 1), 4600);
    check(cem_corr_h(-3, 1) == 6, "h of cfo -3: HW[0] = 6", cem_corr_h(-3, 1), 6);
    check(cem_corr_h(-64, 1) == 4825, "h of cfo -64: HW[16] = 4825", cem_corr_h(-64, 1), 4825);
    check(cem_corr_h(-128, 1) == 220, "h of cfo -128: HW[32] = 220", cem_corr_h(-128, 1), 220);
    /* f (128 - f) away from a whole spacing: the same fractions a quarter spacing on */
    check(cem_corr_h(QUARTER, 1) == 0, "h of cfo 16384: f = 0, a whole step", cem_corr_h(QUARTER, 1), 0);
    check(cem_corr_h(QUARTER + 128, 1) == 0, "h of cfo 16512: f = 0", cem_corr_h(QUARTER + 128, 1), 0);
    check(cem_corr_h(QUARTER + 1, 1) == 127, "h of f = 1: 1 x 127", cem_corr_h(QUARTER + 1, 1), 127);
    check(cem_corr_h(QUARTER + 127, 1) == 127, "h of f = 127: 127 x 1", cem_corr_h(QUARTER + 127, 1), 127);
    check(cem_corr_h(QUARTER + 63, 1) == 4095, "h of f = 63: 63 x 65", cem_corr_h(QUARTER + 63, 1), 4095);
    check(cem_corr_h(QUARTER + 200, 1) == 4032, "h of cfo 16584: f = 72, 72 x 56", cem_corr_h(QUARTER + 200, 1),
          4032);
    /* negative offsets: the low 7 bits of the two's complement value */
    check(cem_corr_h(-QUARTER - 1, 1) == 127, "h of cfo -16385: f = 127", cem_corr_h(-QUARTER - 1, 1), 127);
    check(cem_corr_h(-QUARTER - 3, 1) == 375, "h of cfo -16387: f = 125, 125 x 3", cem_corr_h(-QUARTER - 3, 1),
          375);
    check(cem_corr_h(-QUARTER - 128, 1) == 0, "h of cfo -16512: f = 0", cem_corr_h(-QUARTER - 128, 1), 0);
    /* the ends of the 20-bit input, sign-extended or as the bare 20-bit pattern: -2^19 has
     * m = 0, 2^19 - 1 and the pattern 0xFFFFF have m = -1 */
    check(cem_corr_h(-(1 << (CEM_CFO_W - 1)), 1) == 6, "h of cfo -2^19: m = 0, HW[0]", 0, 0);
    check(cem_corr_h((1 << (CEM_CFO_W - 1)) - 1, 1) == 6, "h of cfo 2^19 - 1: m = -1, HW[0]", 0, 0);
    check(cem_corr_h((1 << CEM_CFO_W) - 1, 1) == 6, "h of the pattern 0xFFFFF (-1): HW[0]", 0, 0);
    /* -16387 as the bare pattern 2^20 - 16387: the same low 16 bits, f = 125 */
    check(cem_corr_h((1 << CEM_CFO_W) - QUARTER - 3, 1) == 375, "h of the pattern of -16387: 125 x 3", 0, 0);
    /* no offset taken */
    check(cem_corr_h(64, 0) == 0, "h with cfo_valid low is 0", cem_corr_h(64, 0), 0);
    check(cem_corr_h(-3, 0) == 0, "h with cfo_valid low is 0 (cfo -3)", cem_corr_h(-3, 0), 0);
    check(cem_corr_h(31, 0) == 0, "h with cfo_valid low is 0 (cfo 31, near)", cem_corr_h(31, 0), 0);
    check(cem_corr_h(QUARTER + 64, 0) == 0, "h with cfo_valid low is 0 (f = 64, far)",
          cem_corr_h(QUARTER + 64, 0), 0);
    /* away from whole spacings: h(f) = h(128 - f), within 0 .. 4096, largest at f = 64 only */
    for (f = 0; f < 128; f++) {
        const int hv = cem_corr_h(QUARTER + f, 1);
        check(hv == f * (128 - f), "h = f (128 - f) a quarter spacing on", f, hv);
        check(hv == cem_corr_h(QUARTER + 128 - f, 1), "h symmetric in f and 128 - f", f, hv);
        check(hv == cem_corr_h(QUARTER + f - 128 * 37, 1), "h depends on cfo mod 128 only", f, hv);
        check(hv >= 0 && hv <= 4096, "h within 0 .. 4096", f, hv);
        check((hv == 4096) == (f == 64), "h = 4096 at f = 64 only", f, hv);
    }
    /* around whole spacings, the table's edges: cfo = s 2^16 + d, d = -400 .. 400; the
     * table below |d| = 352, f (128 - f) from 352 on, f = d mod 128 */
    for (s = -(1 << (CEM_CFO_W - CEM_OFS_M_W - 1)); s <= (1 << (CEM_CFO_W - CEM_OFS_M_W - 1)); s++)
        for (d = -400; d <= 400; d++) {
            const int dist = d < 0 ? -d : d, frac = ((d % 128) + 128) % 128;
            const int want = dist < 352 ? cem_hw_near(dist / 4) : frac * (128 - frac);
            cfo = s * SPACING + d;
            if (cfo < -(1 << (CEM_CFO_W - 1)) || cfo >= (1 << (CEM_CFO_W - 1)))
                continue;
            check(cem_corr_h(cfo, 1) == want, "h around a whole spacing", cfo, cem_corr_h(cfo, 1));
        }
    /* every 20-bit offset: h within 0 .. 6274 and OFS_H_W bits, 6274 at |m| = 48 .. 51 only */
    for (cfo = -(1 << (CEM_CFO_W - 1)); cfo < (1 << (CEM_CFO_W - 1)); cfo++) {
        const int hv = cem_corr_h(cfo, 1);
        const int low = cfo & (SPACING - 1), m = low >= SPACING / 2 ? low - SPACING : low;
        check(hv >= 0 && hv <= HW_MAX && hv < (1 << CEM_OFS_H_W), "h within 0 .. 6274", cfo, hv);
        if (hv == HW_MAX) {
            n_top++;
            check(abs(m) >= 48 && abs(m) <= 51, "h = 6274 at |m| = 48 .. 51 only", cfo, m);
        }
        top = hv > top ? hv : top;
    }
    /* 8 m (+-48 .. +-51) a spacing, 2^20 / 2^16 = 16 spacings (half of one at either end) */
    check(top == HW_MAX && n_top == 8 * 16, "h = 6274 at 128 offsets of the 20-bit range", top, n_top);
    /* SX <= 0: SN unchanged whatever h */
    check(cem_sn_corr(0, 500, 4096) == 500, "SN_c = SN for SX = 0", cem_sn_corr(0, 500, 4096), 500);
    check(cem_sn_corr(-(1LL << 30), 100, 4096) == 100, "SN_c = SN for SX < 0", 0, 0);
    /* h = 0: nothing subtracted */
    check(cem_sn_corr(1LL << 30, 1000, 0) == 1000, "SN_c = SN for h = 0", cem_sn_corr(1LL << 30, 1000, 0),
          1000);
    /* t truncation: SX = 16383 gives t = 0; SX = 16384, h = 4096: t h = 4096, >> 13 = 0 */
    check(cem_sn_corr(16383, 1000, 4096) == 1000, "t = SX >> 14 = 0", cem_sn_corr(16383, 1000, 4096), 1000);
    check(cem_sn_corr(16384, 1000, 4096) == 1000, "t = 1, h = 4096: 4096 >> 13 = 0",
          cem_sn_corr(16384, 1000, 4096), 1000);
    check(cem_sn_corr(32768, 1000, 4096) == 999, "t = 2, h = 4096: 8192 >> 13 = 1",
          cem_sn_corr(32768, 1000, 4096), 999);
    /* truncation before the product: SX = 65 x 2^14 - 1 = 1064959, h = 127: t = 64,
     * t h = 8128 < 8192, nothing subtracted (SX h / 2^27 would be 1.008); one more SX:
     * t = 65, t h = 8255, subtract 1 */
    check(cem_sn_corr(1064959, 1000, 127) == 1000, "t truncated before t h", cem_sn_corr(1064959, 1000, 127),
          1000);
    check(cem_sn_corr(1064960, 1000, 127) == 999, "t = 65, h = 127: 8255 >> 13 = 1",
          cem_sn_corr(1064960, 1000, 127), 999);
    /* the >> 13 floors: t = 2, h = 4095: 8190 -> 0; t = 3: 12285 -> 1 (1.4996); t = 7,
     * h = 3072: 21504 -> 2 (2.625, not 3) */
    check(cem_sn_corr(2 << 14, 1000, 4095) == 1000, ">> 13 of 8190 is 0", cem_sn_corr(2 << 14, 1000, 4095),
          1000);
    check(cem_sn_corr(3 << 14, 1000, 4095) == 999, ">> 13 of 12285 is 1", cem_sn_corr(3 << 14, 1000, 4095),
          999);
    check(cem_sn_corr(7 << 14, 1000, 3072) == 998, ">> 13 of 21504 is 2", cem_sn_corr(7 << 14, 1000, 3072),
          998);
    /* SX = 10^9: t = 61035 (61035 x 16384 = 999,997,440); h = 4096: t h >> 13 = 30517
     * (30517.5 floored); h = 375: 22,888,125 >> 13 = 2793 (8192 x 2793 = 22,880,256) */
    check(cem_sn_corr(1000000000, 50000, 4096) == 19483, "SN_c = 50000 - 30517",
          cem_sn_corr(1000000000, 50000, 4096), 19483);
    check(cem_sn_corr(1000000000, 10000, 375) == 7207, "SN_c = 10000 - 2793",
          cem_sn_corr(1000000000, 10000, 375), 7207);
    /* clamping at 0 */
    check(cem_sn_corr(1000000000, 30518, 4096) == 1, "SN_c = 30518 - 30517 = 1",
          cem_sn_corr(1000000000, 30518, 4096), 1);
    check(cem_sn_corr(1000000000, 30517, 4096) == 0, "SN_c = 30517 - 30517 = 0",
          cem_sn_corr(1000000000, 30517, 4096), 0);
    check(cem_sn_corr(1000000000, 100, 4096) == 0, "SN_c clamped at 0", cem_sn_corr(1000000000, 100, 4096),
          0);
    /* the largest sums: SX = 2^41 - 1, t = 2^27 - 1, h = 4096: (2^39 - 2^12) >> 13 =
     * 2^26 - 1 = 67,108,863; SN = 2^42 - 1 = 4,398,046,511,103 less it */
    check(cem_sn_corr((1LL << 41) - 1, (1LL << 42) - 1, 4096) == 4397979402240LL, "SN_c of the largest sums",
          cem_sn_corr((1LL << 41) - 1, (1LL << 42) - 1, 4096), 4397979402240LL);
    /* the levels with the correction, n = 400, Ec = 0. LG(10^9): p = 29, m = 119 - 64 =
     * 55, 1397 + 43 = 1440. LG(400): p = 8, m = 100 - 64 = 36, 385 + 31 = 416.
     * SN = 50000, h = 4096: SN_c = 19483, LG: p = 14, m = 76 - 64 = 12, 674 + 12 = 686;
     * q_signal = 1440 - 416 = 1024, q_noise = 686 - 416 - 48 = 222, q_snr = 1440 - 686
     * + 48 = 802 (10 log10(2e9 / 19483) = 50.11 dB). Uncorrected (h = 0), LG(50000): p =
     * 15, m = 97 - 64 = 33, 722 + 29 = 751: q_noise = 287, q_snr = 737. */
    cem_qual_levels(1000000000, 50000, 400, 0, 4096, &sg, &no, &sn);
    check(sg == 1024 && no == 222 && sn == 802, "levels of SX 1e9, SN 50000, h 4096", no, sn);
    cem_qual_levels(1000000000, 50000, 400, 0, 0, &sg, &no, &sn);
    check(sg == 1024 && no == 287 && sn == 737, "levels of SX 1e9, SN 50000, h 0", no, sn);
    /* SN_c = 0 with SN > 0: SNR +4095, noise -4096 */
    cem_qual_levels(1000000000, 30517, 400, 0, 4096, &sg, &no, &sn);
    check(sg == 1024 && sn == 4095 && no == -4096, "SN_c = 0: SNR +4095, noise -4096", sn, no);
}

/* ------------------------------------------------------------ block model latencies */
typedef struct {
    int valid, i, q, bin, last, kind, index, exp, mask;
} obs_t;

static obs_t obs;
static int q_valid_seen;
static int out_ready_cfg = 1; /* the consumer: 0 holds the output, adv goes low */

/* One clock with the framer's pulse inputs. */
static void clk_ofs(int in_valid, int i, int q, int bin, int last, int kind, int index, int exp, int nref,
                    int ld_valid, int ld_clear, int ld_bin, int a, int b, int sym_start, int cfo,
                    int cfo_valid, int enable)
{
    int qv, sg, no, sn, nb;
    cem_blk_out(&obs.valid, &obs.i, &obs.q, &obs.bin, &obs.last, &obs.kind, &obs.index, &obs.exp,
                &obs.mask);
    cem_blk_q(&qv, &sg, &no, &sn, &nb);
    q_valid_seen = qv;
    cem_blk_step(in_valid, i, q, bin, last, kind, index, exp, nref, ld_valid, ld_clear, ld_bin, a, b,
                 out_ready_cfg, 0, sym_start, cfo, cfo_valid, enable);
}

/* One clock without a pulse. */
static void clk(int in_valid, int i, int q, int bin, int last, int kind, int index, int exp, int nref,
                int ld_valid, int ld_clear, int ld_bin, int a, int b)
{
    clk_ofs(in_valid, i, q, bin, last, kind, index, exp, nref, ld_valid, ld_clear, ld_bin, a, b, 0, 0, 0, 1);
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

/* ------------------------------------------------------------ frame offset registers */
#define FRAME_REF0 1 /* cem_blk_frame_state(): a reference window 0 stored */

/* The copies of the offset test: copy 1 is copy 0 plus a small difference, so that the
 * correction moves the noise level by several converter steps. */
static int ofs_x0_i(int k)
{
    return 2000 + k;
}

static int ofs_x0_q(int k)
{
    return -1000 + 3 * k;
}

static int ofs_x1_i(int k)
{
    return ofs_x0_i(k) + 10 + k % 5;
}

static int ofs_x1_q(int k)
{
    return ofs_x0_q(k) - 20 + k % 3;
}

/* A clock with no value and a pulse. */
static void pulse(int cfo, int cfo_valid, int enable)
{
    clk_ofs(0, 0, 0, 0, 0, 0, 0, 0, 2, 0, 0, 0, 0, 0, 1, cfo, cfo_valid, enable);
}

static int levels_equal(const int *a, const int *b)
{
    return a[0] == b[0] && a[1] == b[1] && a[2] == b[2];
}

/* The three registers of section "Frame offset" against the clocks of section
 * "Schedule": a value taken at the input in clock t is in S0 in t + 1 and in S5 in
 * t + 6; the quality strobe 12 clocks after the last bin is taken. */
static void test_ofs(void)
{
    const int exp = 3;
    int in_ready, ld_ready, complete, count, busy;
    int k, fs_before, frame_before = 0, est_before[8], est_after[8];
    int want[4][3], got[3], got2[3], qv, nb, sum_n, sum_ec, n_act = 0, frame_at_q = -1, est_at_q = -1;
    long long t0, c_last = 0, q_at = -1, sx = 0, sn = 0, sum_sx, sum_sn, adv_low;
    /* h of the test's offsets, each within 352 of a whole spacing: the table's entries,
     * cfo +-64 HW[16], 96 HW[24], 130 HW[32], 1 and -3 HW[0] */
    const int h_cfo64 = 4825, h_cfo96 = 4402, h_cfo130 = 220, h_hw0 = 6;
    const int hs[4] = {h_cfo64, h_cfo96, h_cfo130, 0};
    cem_blk_cover_clear();
    cem_blk_reset();
    check(cem_blk_pending_h() == 0 && cem_blk_frame_h() == 0 && cem_blk_est_h() == 0,
          "h registers 0 after reset", cem_blk_pending_h(), cem_blk_frame_h());
    /* a table of one magnitude on bins 1 .. 400 */
    t0 = cem_blk_clock();
    for (k = 1; k <= 400 && cem_blk_clock() - t0 < 40000;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (ld_ready) {
            clk(0, 0, 0, 0, 0, 0, 0, 0, 2, 1, 0, k, 4096, (k & 1) ? 4096 : -4096);
            k++;
        } else {
            idle(1);
        }
    }
    idle(40);
    cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
    check(ld_ready && count == 400, "offset test: 400 bins loaded", ld_ready, count);

    /* pulses outside a frame: the pending h from the next clock on */
    pulse(64, 1, 1);
    check(cem_blk_pending_h() == h_cfo64, "pulse, cfo 64: pending h HW[16]", cem_blk_pending_h(), h_cfo64);
    pulse(64, 0, 1);
    check(cem_blk_pending_h() == 0, "pulse with cfo_valid low: pending h 0", cem_blk_pending_h(), 0);
    pulse(-64, 1, 1);
    check(cem_blk_pending_h() == h_cfo64, "pulse, cfo -64: pending h HW[16]", cem_blk_pending_h(), h_cfo64);
    pulse(1, 1, 0);
    check(cem_blk_pending_h() == h_cfo64, "sym_start with enable low is ignored", cem_blk_pending_h(),
          h_cfo64);
    check(cem_blk_frame_h() == 0 && cem_blk_est_h() == 0, "no window yet: frame and estimate h 0",
          cem_blk_frame_h(), cem_blk_est_h());

    /* frame 1, reference window 0: bin 0 taken at the input in clock c opens in c + 1, the
     * clock of a second pulse (cfo 1, h 6), which waits for the next opening; a third
     * (cfo 130, h 220) inside the window */
    clk(1, ofs_x0_i(0), ofs_x0_q(0), 0, 0, 0, 0, exp, 2, 0, 0, 0, 0, 0);
    fs_before = cem_blk_frame_state();
    frame_before = cem_blk_frame_h();
    clk_ofs(1, ofs_x0_i(1), ofs_x0_q(1), 1, 0, 0, 0, exp, 2, 0, 0, 0, 0, 0, 1, 1, 1, 1);
    check(fs_before != FRAME_REF0 && cem_blk_frame_state() == FRAME_REF0,
          "reference window 0 opens in the clock after its bin 0 is taken", fs_before, cem_blk_frame_state());
    check(frame_before == 0 && cem_blk_frame_h() == h_cfo64,
          "frame h: the pending h standing in the opening clock", frame_before, cem_blk_frame_h());
    check(cem_blk_pending_h() == h_hw0, "a pulse in the opening clock is pending for the next opening",
          cem_blk_pending_h(), h_hw0);
    for (k = 2; k < CEM_N; k++)
        clk_ofs(1, ofs_x0_i(k), ofs_x0_q(k), k, k == CEM_N - 1, 0, 0, exp, 2, 0, 0, 0, 0, 0, k == 200,
                130, 1, 1);
    check(cem_blk_frame_h() == h_cfo64 && cem_blk_pending_h() == h_cfo130,
          "a pulse inside reference window 0: frame h held", cem_blk_frame_h(), cem_blk_pending_h());

    /* reference window 1: bin 0 taken in clock c0 is in S5 in c0 + 6, where the estimate h
     * loads; a fourth pulse (cfo 96, h 4402) with the last bin */
    for (k = 0; k < CEM_N; k++) {
        const int last = k == CEM_N - 1;
        const int before = cem_blk_est_h();
        if (last)
            c_last = cem_blk_clock();
        clk_ofs(1, ofs_x1_i(k), ofs_x1_q(k), k, last, 0, 1, exp, 2, 0, 0, 0, 0, 0, last, 96, 1, 1);
        if (k < 8) {
            est_before[k] = before;
            est_after[k] = cem_blk_est_h();
        }
        if (k >= 1 && k <= 400) {
            /* an independent sum over the active bins: equal exponents, no alignment */
            const long long di = ofs_x1_i(k) - ofs_x0_i(k), dq = ofs_x1_q(k) - ofs_x0_q(k);
            sx += (long long)ofs_x1_i(k) * ofs_x0_i(k) + (long long)ofs_x1_q(k) * ofs_x0_q(k);
            sn += di * di + dq * dq;
            n_act++;
        }
    }
    check(est_after[5] == 0 && est_before[6] == 0 && est_after[6] == h_cfo64,
          "estimate h loads at the end of the clock bin 0 is in S5", est_after[5], est_after[6]);
    check(cem_blk_pending_h() == h_cfo96 && cem_blk_frame_h() == h_cfo64,
          "a pulse with reference window 1's last bin", cem_blk_pending_h(), cem_blk_frame_h());
    for (k = 0; k < 4; k++)
        cem_qual_levels(sx, sn, n_act, exp, hs[k], &want[k][0], &want[k][1], &want[k][2]);
    check(!levels_equal(want[0], want[1]) && !levels_equal(want[0], want[2]) &&
              !levels_equal(want[0], want[3]) && !levels_equal(want[1], want[3]),
          "the offset test's levels tell h 4825, 4402, 220, 0 apart", want[0][2], want[3][2]);

    /* frame 2's reference window 0 right behind: it opens in c_last + 2, inside frame 1's
     * quality sequence, and takes the fourth pulse; frame 1's quality keeps h 4825 */
    for (k = 0; k < CEM_N; k++) {
        clk(1, ofs_x0_i(k), ofs_x0_q(k), k, k == CEM_N - 1, 0, 0, exp, 2, 0, 0, 0, 0, 0);
        if (k == 0)
            check(cem_blk_frame_h() == h_cfo64, "frame h held until frame 2 opens", cem_blk_frame_h(),
                  h_cfo64);
        if (k == 1)
            check(cem_blk_frame_h() == h_cfo96, "frame 2's opening takes the pulse of the last bin",
                  cem_blk_frame_h(), h_cfo96);
        if (q_valid_seen && q_at < 0) {
            q_at = cem_blk_clock() - 1;
            frame_at_q = cem_blk_frame_h();
            est_at_q = cem_blk_est_h();
            cem_blk_q(&qv, &got[0], &got[1], &got[2], &nb);
        }
    }
    check(q_at == c_last + 12, "offset test: q_valid 12 clocks after the last bin", q_at - c_last, 12);
    check(frame_at_q == h_cfo96 && est_at_q == h_cfo64, "estimate h held through the quality sequence",
          frame_at_q,
          est_at_q);
    cem_blk_sums(&sum_sx, &sum_sn, &sum_n, &sum_ec);
    check(sum_sx == sx && sum_sn == sn && sum_n == n_act && sum_ec == exp, "sums of the offset test",
          sum_sx - sx, sum_sn - sn);
    check(levels_equal(got, want[0]) && nb == 400, "frame 1's levels with h 4825", got[2], want[0][2]);
    printf("offset test: SX %lld SN %lld; q_snr %d with h 4825, %d uncorrected\n", sx, sn, got[2],
           want[3][2]);

    /* frame 2's reference window 1: its estimate takes h 4402 */
    q_at = -1;
    for (k = 0; k < CEM_N + 20; k++) {
        if (k < CEM_N)
            clk(1, ofs_x1_i(k), ofs_x1_q(k), k, k == CEM_N - 1, 0, 1, exp, 2, 0, 0, 0, 0, 0);
        else
            idle(1);
        if (q_valid_seen && q_at < 0) {
            q_at = cem_blk_clock() - 1;
            cem_blk_q(&qv, &got2[0], &got2[1], &got2[2], &nb);
        }
    }
    check(q_at >= 0 && cem_blk_est_h() == h_cfo96, "frame 2's estimate h", q_at, cem_blk_est_h());
    check(levels_equal(got2, want[1]), "frame 2's levels with h 4402", got2[2], want[1][2]);

    /* the cover points of the sequence: six pulses taken, one ignored, one without an
     * offset, three inside frame 1, two estimates whose correction moved LG(SN) */
    check(cem_blk_cover(CEM_CV_PULSE) == 6, "cover: pulses taken", cem_blk_cover(CEM_CV_PULSE), 6);
    check(cem_blk_cover(CEM_CV_PULSE_IGNORED) == 1, "cover: pulse ignored",
          cem_blk_cover(CEM_CV_PULSE_IGNORED), 1);
    check(cem_blk_cover(CEM_CV_PULSE_NOCFO) == 1, "cover: pulse without offset",
          cem_blk_cover(CEM_CV_PULSE_NOCFO), 1);
    check(cem_blk_cover(CEM_CV_PULSE_IN_FRAME) == 3, "cover: pulses in a frame",
          cem_blk_cover(CEM_CV_PULSE_IN_FRAME), 3);
    check(cem_blk_cover(CEM_CV_CORR) == 2, "cover: correction changes LG(SN)", cem_blk_cover(CEM_CV_CORR), 2);

    /* a pulse while the consumer holds the output (adv low) loads all the same: a payload
     * window into a held output until adv is low, then a pulse in a clock with adv low */
    out_ready_cfg = 0;
    adv_low = cem_blk_cover(CEM_CV_ADV_LOW);
    for (k = 0; k < 40 && cem_blk_cover(CEM_CV_ADV_LOW) == adv_low;) {
        cem_blk_ctl(&in_ready, &ld_ready, &complete, &count, &busy);
        if (in_ready) {
            clk(1, 5 * k, -k, k, 0, 1, 1, exp, 2, 0, 0, 0, 0, 0);
            k++;
        } else {
            idle(1);
        }
    }
    adv_low = cem_blk_cover(CEM_CV_ADV_LOW);
    pulse(-3, 1, 1);
    out_ready_cfg = 1;
    check(adv_low > 0 && cem_blk_cover(CEM_CV_ADV_LOW) == adv_low + 1, "the pulse clock has adv low", adv_low,
          cem_blk_cover(CEM_CV_ADV_LOW));
    /* reset clears all three */
    check(cem_blk_pending_h() == h_hw0 && cem_blk_frame_h() == h_cfo96 && cem_blk_est_h() == h_cfo96,
          "h registers before reset", cem_blk_pending_h(), cem_blk_est_h());
    cem_blk_reset();
    check(cem_blk_pending_h() == 0 && cem_blk_frame_h() == 0 && cem_blk_est_h() == 0,
          "reset clears the h registers", cem_blk_pending_h(), cem_blk_frame_h() + cem_blk_est_h());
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
    test_share();
    test_corr();
    test_block();
    test_ofs();
    printf("ce_model_self: %lld checks, %d failed\n", n_check, n_fail);
    if (n_fail == 0) {
        printf("TEST PASSED\n");
        return 0;
    }
    printf("TEST FAILED\n");
    return 1;
}

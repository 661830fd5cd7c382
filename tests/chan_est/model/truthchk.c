/* chan_est reference model: the double-precision estimator and the framer's share of D
 * against fft_framer's bit-true model on noise-free frames of volley_sync's generator
 * (chan_est specification, "Verification", ce_model_truth; "Bit-true arithmetic", The
 * framer's share of D; "Targets", Accuracy of the SNR estimate). Prints TEST PASSED
 * when every window and frame was framed and measured within its limits. */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cem.h"
#include "ffm.h"
#include "vsm.h"

#define RMS 300.0
#define CP_LEN 128
#define BACKOFF 8
#define ANALYTIC_DB (-44.0)
#define DFT_DB (-46.0)
#define CASES_DEFAULT "tests/cases/ce_model_truth.txt"

/* The framer's share of D (specification, "Targets", Accuracy of the SNR estimate) */
#define SHARE_SNR_DB 300.0      /* the generator's SNR: noise-free but for the ADC's rounding */
#define SHARE_FRAMES 240
#define SHARE_NEAR 32           /* of them near multiples of 1/4 spacing */
#define SHARE_NEAR_SP 0.01      /* within this many spacings of the multiple */
#define SHARE_QUARTERS 29       /* multiples of 1/4 spacing from -3.5 to +3.5 */
#define SHARE_OFS_SP 3.5        /* offsets over +-3.5 spacings */
#define SHARE_LEVELS 11         /* 150, 175, ... 400 LSB rms per component in turn */
#define SHARE_LVL_LO 150.0
#define SHARE_LVL_STEP 25.0
#define SHARE_BAND 16           /* then frames 40 to 60 cfo_i from a whole spacing, just */
#define SHARE_BAND_LO 40        /* past the common-phase cells, where the runs of alike */
#define SHARE_BAND_SPAN 20      /* rounding begin; at the lowest level and four taps */
#define SHARE_HALF 16           /* then frames 8 to 40 cfo_i from half a spacing, where */
#define SHARE_HALF_LO 8         /* the largest departure from f (128 - f) is left; */
#define SHARE_HALF_SPAN 33      /* levels and taps in turn */
#define SHARE_WHOLE_LO (-4)     /* k + 1/2 spacings, k drawn over -4 .. 3 */
#define SHARE_WHOLE_SPAN 8
#define SHARE_FAR_SP 0.011      /* the residue is printed apart nearer a multiple of 1/4 sp */
#define SHARE_RESID 1.6e-5      /* |r| limit of every frame, a fraction of SX */
#define ADC_SHARE 0.13          /* the ADC's rounding in SN: 0.13 / rms^2 of SX */
#define SHARE_SNR_BIN_DB 41.0   /* where the residue's move of an estimate is quoted */
#define CLIP_FRAMES 32
#define CLIP_LEVELS 5           /* 480, 485, ... 500 LSB rms per component in turn */
#define CLIP_LVL_LO 480.0
#define CLIP_LVL_STEP 5.0
#define LEAD_LO 300             /* lead-in samples drawn over 300 .. 1299 */
#define LEAD_SPAN 1000
#define CFO_PER_SP 65536.0      /* cfo_i units (2^-25 cycles a sample) per spacing */
#define STEP_FRAC_MOD 128       /* cfo_i mod 128: the step fraction between the copies */
#define SPACING_MOD 65536       /* cfo_i mod 2^16: the fraction of a spacing */
#define HW_NEAR_M 352           /* |m| below this takes h from the table HW */
#define HW_CELL_SHIFT 2         /* four m a table cell */
#define SN_CORR_T_SHIFT 14      /* t = SX >> 14 */
#define SN_CORR_H_SHIFT 13      /* SN_c = SN - ((t h) >> 13) */
#define ADC_MAX 2047
#define ADC_MIN (-2048)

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

/* SX and SN of the two aligned reference copies over element C's used bins, as the
 * block forms them (specification, "Bit-true arithmetic"). */
static void copy_sums(int xi[2][CEM_N], int xq[2][CEM_N], const int e[2], long long *sx,
                      long long *sn)
{
    const int ec = e[0] > e[1] ? e[0] : e[1];
    int k;
    *sx = 0;
    *sn = 0;
    for (k = 0; k < CEM_N; k++) {
        int a0i, a0q, a1i, a1q, di, dq;
        if (vsm_gen_symbol(0, k) < 0)
            continue;
        a0i = cem_nrm(xi[0][k], ec - e[0]);
        a0q = cem_nrm(xq[0][k], ec - e[0]);
        a1i = cem_nrm(xi[1][k], ec - e[1]);
        a1q = cem_nrm(xq[1][k], ec - e[1]);
        di = a1i - a0i;
        dq = a1q - a0q;
        *sx += (long long)a1i * a0i + (long long)a1q * a0q;
        *sn += (long long)di * di + (long long)dq * dq;
    }
}

/* The 24-frame check: frames pulsed at boundaries up to 8 samples early or late and with
 * offset estimates off by up to 80 LSB (0.0012 spacings, twice volley_sync's worst
 * measured error); both reference windows against cem_truth_ref (analytic, the residual
 * offset as a phase) and cem_truth_ref_dft (numerical), within the framer's own error
 * (its rotator, about 49 dB below the signal). Also prints 10 log10(2 SX / SN) of the
 * two aligned copies of the frames with an exact offset estimate. Returns the failures. */
static int window_check(const char *seed_frames, int *n_win_out)
{
    static double dre[CEM_N], dim[CEM_N];
    int f, n_fail = 0, n_win = 0;
    double worst_a = -999.0, worst_d = -999.0, floor_lo = 999.0, floor_hi = -999.0;
    for (f = 0; f < 24; f++) {
        const double cfo_sp = -3.5 + 7.0 * f / 23.0;
        const int taps = 1 + f % 4, tau = (f * 7) % 17 - 8;
        const int len = vsm_gen_frame(vsm_seed(seed_frames) + (unsigned)f, 300.0, cfo_sp, RMS,
                                      400 + 31 * f, 1, taps);
        const int b_true = vsm_gen_boundary(), b_est = b_true + tau, s0 = b_est + CEM_N + CP_LEN;
        const int cfo_i = (int)floor(vsm_gen_cfo() / 512.0 * 33554432.0 + 0.5) + ((f % 5) - 2) * 40;
        long long sx, sn;
        int e[2], xi[2][CEM_N], xq[2][CEM_N];
        int n, k, w;
        double frame_a = -999.0, frame_d = -999.0;
        cem_truth_clear();
        for (n = 0; n < 8; n++) {
            double r, i;
            vsm_gen_tap(n, &r, &i);
            cem_truth_tap(n, r, i);
        }
        for (k = 0; k < CEM_N; k++)
            cem_truth_sym(k, vsm_gen_symbol(0, k));
        cem_truth_frame(RMS * sqrt(2.0), vsm_gen_cfo() / 512.0, cfo_i / 33554432.0, b_true, b_est,
                        BACKOFF);
        ffm_blk_config(16, CP_LEN, BACKOFF);
        ffm_blk_reset();
        for (n = 0; n < len; n++) {
            const int word = vsm_gen_sample(n);
            ffm_blk_sample((int)((unsigned)word << 20) >> 20, (int)((unsigned)word << 8) >> 20);
            if (n == s0)
                ffm_blk_pulse(1, cfo_i, 1, 2, 1, 0);
        }
        for (w = 0; w < 2; w++) {
            int kind, index, inv, start, phase, list, too_old;
            double err_a = 0.0, err_d = 0.0, pw = 0.0, ea, ed;
            if (!ffm_blk_win(w, &kind, &index, &inv, &start, &phase, &e[w], &list, &too_old) ||
                kind != FFM_KIND_REF || index != w) {
                printf("FAIL: frame %d: reference window %d not framed\n", f, w);
                n_fail++;
                continue;
            }
            cem_truth_ref_dft(w, dre, dim);
            for (k = 0; k < CEM_N; k++) {
                double tr, ti, yr, yi;
                ffm_blk_bin(w, k, &xi[w][k], &xq[w][k]);
                if (vsm_gen_symbol(0, k) < 0)
                    continue;
                yr = ldexp((double)xi[w][k], e[w]);
                yi = ldexp((double)xq[w][k], e[w]);
                cem_truth_ref(w, k, &tr, &ti);
                err_a += (yr - tr) * (yr - tr) + (yi - ti) * (yi - ti);
                err_d += (yr - dre[k]) * (yr - dre[k]) + (yi - dim[k]) * (yi - dim[k]);
                pw += tr * tr + ti * ti;
            }
            ea = 10.0 * log10(err_a / pw);
            ed = 10.0 * log10(err_d / pw);
            n_win++;
            if (ea > frame_a)
                frame_a = ea;
            if (ed > frame_d)
                frame_d = ed;
            if (ea > worst_a)
                worst_a = ea;
            if (ed > worst_d)
                worst_d = ed;
            if (ea > ANALYTIC_DB || ed > DFT_DB) {
                printf("FAIL: frame %d window %d: analytic %.1f dB, numerical %.1f dB\n", f, w, ea, ed);
                n_fail++;
            }
        }
        copy_sums(xi, xq, e, &sx, &sn);
        if (sn > 0 && f % 5 == 2) {
            double fl = 10.0 * log10(2.0 * (double)sx / (double)sn);
            if (fl < floor_lo)
                floor_lo = fl;
            if (fl > floor_hi)
                floor_hi = fl;
        }
        printf("frame %2d: offset %+.2f sp, %d taps, boundary %+d, estimate off by %+d LSB: windows "
               "%.1f / %.1f dB from the truth\n",
               f, cfo_sp, taps, tau, ((f % 5) - 2) * 40, frame_a, frame_d);
    }
    printf("ce_model_truth: %d windows; worst against the analytic truth %.1f dB (limit %.0f), "
           "against the numerical truth %.1f dB (limit %.0f)\n",
           n_win, worst_a, ANALYTIC_DB, worst_d, DFT_DB);
    printf("ce_model_truth: SNR estimator floor on noise-free frames: 10 log10(2 SX / SN) %.1f to "
           "%.1f dB\n",
           floor_lo, floor_hi);
    *n_win_out = n_win;
    return n_fail;
}

/* One frame of the share study, measured. */
typedef struct {
    double offset;  /* spacings */
    double level;   /* LSB rms per component */
    int taps;
    int cfo;        /* cfo_i = round(offset x 65536), exact */
    int frac;       /* cfo_i mod 128 */
    int m;          /* cfo_i mod 2^16, in -32768 .. 32767 */
    int h;          /* cem_corr_h */
    int clip;       /* a sample at full scale in a reference window */
    int peak;       /* the largest |I| or |Q| there */
    long long sx, sn, snc;
    double floor_db; /* 10 log10(2 SX / SN) */
    double resid;   /* r = (SN - the correction) / SX */
} share_t;

/* h of an offset by the specification's rule ("Bit-true arithmetic", The framer's share
 * of D), written apart from the model's: the table HW within 352 cfo_i of a whole
 * spacing, f (128 - f) elsewhere. Also returns f and m. */
static int h_of_offset(int cfo, int *frac, int *m)
{
    const int low = ((cfo % SPACING_MOD) + SPACING_MOD) % SPACING_MOD;
    *m = low >= SPACING_MOD / 2 ? low - SPACING_MOD : low;
    *frac = ((cfo % STEP_FRAC_MOD) + STEP_FRAC_MOD) % STEP_FRAC_MOD;
    if (abs(*m) < HW_NEAR_M)
        return cem_hw_near(abs(*m) >> HW_CELL_SHIFT);
    return *frac * (STEP_FRAC_MOD - *frac);
}

/* A noise-free frame through the framer with the true boundary and an exact offset
 * estimate: SX, SN, h, SN_c and the residue. Returns 0 (and says why) if the frame
 * cannot be measured. */
static int share_frame(unsigned int seed, double offset, double level, int taps, int lead_in,
                       share_t *out)
{
    int xi[2][CEM_N], xq[2][CEM_N], e[2];
    int len, b_true, s0, n, k, w, h_ref;
    long long t;
    out->offset = offset;
    out->level = level;
    out->taps = taps;
    out->clip = 0;
    out->peak = 0;
    len = vsm_gen_frame(seed, SHARE_SNR_DB, offset, level, lead_in, 1, taps);
    b_true = vsm_gen_boundary();
    s0 = b_true + CEM_N + CP_LEN;
    out->cfo = (int)floor(vsm_gen_cfo() * CFO_PER_SP + 0.5);
    ffm_blk_config(16, CP_LEN, BACKOFF);
    ffm_blk_reset();
    for (n = 0; n < len; n++) {
        const int word = vsm_gen_sample(n);
        ffm_blk_sample((int)((unsigned)word << 20) >> 20, (int)((unsigned)word << 8) >> 20);
        if (n == s0)
            ffm_blk_pulse(1, out->cfo, 1, 2, 1, 0);
    }
    for (w = 0; w < 2; w++) {
        int kind, index, inv, start, phase, list, too_old;
        if (!ffm_blk_win(w, &kind, &index, &inv, &start, &phase, &e[w], &list, &too_old) ||
            kind != FFM_KIND_REF || index != w || too_old || start + CEM_N > len) {
            printf("FAIL: share frame %+.4f sp: reference window %d not framed\n", offset, w);
            return 0;
        }
        /* the samples the window takes, at the ADC's full scale */
        for (n = start; n < start + CEM_N; n++) {
            const int word = vsm_gen_sample(n);
            const int si = (int)((unsigned)word << 20) >> 20, sq = (int)((unsigned)word << 8) >> 20;
            if (si == ADC_MIN || si == ADC_MAX || sq == ADC_MIN || sq == ADC_MAX)
                out->clip = 1;
            if (abs(si) > out->peak)
                out->peak = abs(si);
            if (abs(sq) > out->peak)
                out->peak = abs(sq);
        }
        for (k = 0; k < CEM_N; k++)
            ffm_blk_bin(w, k, &xi[w][k], &xq[w][k]);
    }
    copy_sums(xi, xq, e, &out->sx, &out->sn);
    if (out->sx <= 0) {
        printf("FAIL: share frame %+.4f sp: SX %lld, no signal to measure\n", offset, out->sx);
        return 0;
    }
    /* h and SN_c by the specification's formulas, independently of the model */
    h_ref = h_of_offset(out->cfo, &out->frac, &out->m);
    out->h = cem_corr_h(out->cfo, 1);
    if (out->h != h_ref || cem_corr_h(out->cfo, 0) != 0) {
        printf("FAIL: share frame %+.4f sp: cem_corr_h(%d, 1) = %d, the rule's h %d "
               "(m %d, f %d); with cfo_valid low %d\n",
               offset, out->cfo, out->h, h_ref, out->m, out->frac, cem_corr_h(out->cfo, 0));
        return 0;
    }
    out->snc = cem_sn_corr(out->sx, out->sn, out->h);
    t = out->sx >> SN_CORR_T_SHIFT;
    {
        const long long unclamped = out->sn - ((t * h_ref) >> SN_CORR_H_SHIFT);
        if (out->snc != (unclamped > 0 ? unclamped : 0)) {
            printf("FAIL: share frame %+.4f sp: cem_sn_corr = %lld, max(0, %lld) expected\n",
                   offset, out->snc, unclamped);
            return 0;
        }
        out->resid = (double)unclamped / (double)out->sx;
    }
    /* SN = 0 where the copies are a quarter turn apart in phase, rounded alike */
    out->floor_db = out->sn > 0 ? 10.0 * log10(2.0 * (double)out->sx / (double)out->sn) : HUGE_VAL;
    return 1;
}

static void print_frame(const char *what, const share_t *s)
{
    printf("ce_model_truth:   %s: offset %+.5f sp, m %+d, f %d, h %d, %.0f LSB rms, %d taps: "
           "2 SX / SN %.1f dB, r %+.2e\n",
           what, s->offset, s->m, s->frac, s->h, s->level, s->taps, s->floor_db, s->resid);
}

/* Distance of an offset from the nearest multiple of 1/4 spacing. */
static double quarter_distance(double offset)
{
    return fabs(offset - 0.25 * floor(4.0 * offset + 0.5));
}

/* The framer's share of D: noise-free frames, offsets over +-3.5 spacings (SHARE_NEAR of
 * them within 0.01 spacings of a multiple of 1/4 spacing), levels and taps in turn; then
 * SHARE_BAND frames 40 to 60 cfo_i from a whole spacing, at the lowest level with four
 * taps, where h comes from the table; then SHARE_HALF frames 8 to 40 cfo_i from half a
 * spacing, levels and taps in turn. After the correction every frame's residue must lie
 * within SHARE_RESID of SX, and no frame may clip in its reference copies. The band's
 * frames also print their share against the table's own definition, c(|m|) plus the
 * ADC's rounding. Returns the failures. */
static int share_study(const char *seed_name)
{
    enum { BAND0 = SHARE_FRAMES, HALF0 = SHARE_FRAMES + SHARE_BAND, TOTAL = HALF0 + SHARE_HALF };
    static share_t fr[TOTAL];
    cem_rng_t rng;
    const double gain = pow(10.0, SHARE_SNR_BIN_DB / 10.0) / 2.0;
    int f, n_fail = 0, n_done = 0, n_clip = 0, n_over = 0, n_exact = 0, n_far = 0, peak = 0;
    int i_lo = -1, i_hi = -1, i_rlo = -1, i_rhi = -1, i_far = -1, i_near = -1;
    int i_blo = -1, i_bhi = -1, i_hlo = -1, i_hhi = -1;
    double sum_r = 0.0, sum_u = 0.0, sum_r_near = 0.0, move_hi, move_lo, move_far;
    double dev_lo = HUGE_VAL, dev_hi = -HUGE_VAL;
    cem_rng_seed_state(&rng, cem_seed(seed_name));
    for (f = 0; f < TOTAL; f++) {
        const int near = f >= SHARE_FRAMES - SHARE_NEAR && f < SHARE_FRAMES;
        const int band = f >= BAND0 && f < HALF0;
        const int half = f >= HALF0;
        const int turn = half ? f - HALF0 : f;
        const double level =
            band ? SHARE_LVL_LO : SHARE_LVL_LO + SHARE_LVL_STEP * (turn % SHARE_LEVELS);
        const int taps = band ? 4 : 1 + turn % 4;
        double offset;
        int lead_in;
        if (band) {
            /* +-1, +-2, +-3 spacings in turn, the distance drawn over 40 .. 60 cfo_i */
            const int whole = 1 + (f - BAND0) % 3;
            const double sign = ((f - BAND0) / 3) % 2 ? -1.0 : 1.0;
            const double side = cem_rng_uniform_state(&rng) < 0.5 ? -1.0 : 1.0;
            offset = sign * whole +
                     side * (SHARE_BAND_LO + SHARE_BAND_SPAN * cem_rng_uniform_state(&rng)) /
                         CFO_PER_SP;
        } else if (half) {
            /* k + 1/2 spacings, k and the side drawn, the distance drawn over 8 .. 40
             * whole cfo_i (so that cfo_i is the offset exactly) */
            const int whole =
                SHARE_WHOLE_LO + (int)(SHARE_WHOLE_SPAN * cem_rng_uniform_state(&rng));
            const double side = cem_rng_uniform_state(&rng) < 0.5 ? -1.0 : 1.0;
            const int dist = SHARE_HALF_LO + (int)(SHARE_HALF_SPAN * cem_rng_uniform_state(&rng));
            offset = whole + 0.5 + side * dist / CFO_PER_SP;
        } else if (near) {
            /* every multiple of 1/4 spacing from -3.5 to +3.5 in turn, the ends folded
             * back inside the range */
            const int quarter =
                -(SHARE_QUARTERS / 2) + (f - (SHARE_FRAMES - SHARE_NEAR)) % SHARE_QUARTERS;
            offset = 0.25 * quarter + SHARE_NEAR_SP * (2.0 * cem_rng_uniform_state(&rng) - 1.0);
            if (offset > SHARE_OFS_SP)
                offset = 2.0 * SHARE_OFS_SP - offset;
            if (offset < -SHARE_OFS_SP)
                offset = -2.0 * SHARE_OFS_SP - offset;
        } else {
            offset = SHARE_OFS_SP * (2.0 * cem_rng_uniform_state(&rng) - 1.0);
        }
        lead_in = LEAD_LO + (int)(cem_rng_uniform_state(&rng) * LEAD_SPAN);
        if (!share_frame(vsm_seed(seed_name) + (unsigned)f, offset, level, taps, lead_in, &fr[f])) {
            n_fail++;
            continue;
        }
        n_done++;
        if (fr[f].peak > peak)
            peak = fr[f].peak;
        if (fr[f].clip) {
            printf("FAIL: share frame %d (offset %+.4f sp, %.0f LSB rms) clips in a reference "
                   "copy\n",
                   f, offset, level);
            n_clip++;
        }
        if (fabs(fr[f].resid) > SHARE_RESID) {
            printf("FAIL: share frame %d (offset %+.5f sp, m %+d, f %d, h %d, %.0f LSB rms, %d "
                   "taps): residue %+.2e outside +-%.1e\n",
                   f, offset, fr[f].m, fr[f].frac, fr[f].h, level, taps, fr[f].resid, SHARE_RESID);
            n_over++;
        }
        if (band) {
            if (i_blo < 0 || fr[f].resid < fr[i_blo].resid)
                i_blo = f;
            if (i_bhi < 0 || fr[f].resid > fr[i_bhi].resid)
                i_bhi = f;
            continue;
        }
        if (half) {
            if (i_hlo < 0 || fr[f].resid < fr[i_hlo].resid)
                i_hlo = f;
            if (i_hhi < 0 || fr[f].resid > fr[i_hhi].resid)
                i_hhi = f;
            continue;
        }
        if (quarter_distance(offset) > SHARE_FAR_SP) {
            n_far++;
            if (i_far < 0 || fabs(fr[f].resid) > fabs(fr[i_far].resid))
                i_far = f;
        } else if (i_near < 0 || fabs(fr[f].resid) > fabs(fr[i_near].resid)) {
            i_near = f;
        }
        if (fr[f].sn == 0) {
            n_exact++;
        } else {
            if (i_lo < 0 || fr[f].floor_db < fr[i_lo].floor_db)
                i_lo = f;
            if (i_hi < 0 || fr[f].floor_db > fr[i_hi].floor_db)
                i_hi = f;
        }
        if (i_rlo < 0 || fr[f].resid < fr[i_rlo].resid)
            i_rlo = f;
        if (i_rhi < 0 || fr[f].resid > fr[i_rhi].resid)
            i_rhi = f;
        sum_r += fabs(fr[f].resid);
        sum_u += (double)fr[f].sn / (double)fr[f].sx;
        if (near)
            sum_r_near += fabs(fr[f].resid);
    }
    if (n_done != TOTAL || i_lo < 0 || i_far < 0 || i_near < 0 || i_bhi < 0 || i_hhi < 0) {
        printf("FAIL: share study: %d of %d frames measured, %d with SN > 0\n", n_done, TOTAL,
               n_done - n_exact);
        return n_fail + 1;
    }
    move_hi = 1.0 + fr[i_rhi].resid * gain;
    move_lo = 1.0 + fr[i_rlo].resid * gain;
    move_far = 1.0 + fabs(fr[i_far].resid) * gain;
    printf("ce_model_truth: framer's share of D: %d noise-free frames (%d within %.2f sp of a "
           "multiple of 1/4 sp), %.0f to %.0f LSB rms, 1 to 4 taps, exact offset, true boundary\n",
           SHARE_FRAMES, SHARE_NEAR, SHARE_NEAR_SP, SHARE_LVL_LO,
           SHARE_LVL_LO + SHARE_LVL_STEP * (SHARE_LEVELS - 1));
    printf("ce_model_truth: 10 log10(2 SX / SN) %.1f to %.1f dB (%d frames with SN = 0 left "
           "out); %d of %d frames clip in the reference copies (largest |I| or |Q| there %d "
           "LSB)\n",
           fr[i_lo].floor_db, fr[i_hi].floor_db, n_exact, n_clip, TOTAL, peak);
    printf("ce_model_truth: residue r = (SN - the correction) / SX %+.2e to %+.2e; mean |r| %.2e "
           "(%.2e near 1/4 sp), uncorrected mean SN / SX %.2e\n",
           fr[i_rlo].resid, fr[i_rhi].resid, sum_r / SHARE_FRAMES, sum_r_near / SHARE_NEAR,
           sum_u / SHARE_FRAMES);
    printf("ce_model_truth: %d frames further than %.3f sp from a multiple of 1/4 sp: |r| up to "
           "%.2e; the %d nearer: up to %.2e\n",
           n_far, SHARE_FAR_SP, fabs(fr[i_far].resid), SHARE_FRAMES - n_far,
           fabs(fr[i_near].resid));
    printf("ce_model_truth: %d frames %d to %d cfo_i from a whole spacing, %.0f LSB rms, 4 taps: "
           "r %+.2e to %+.2e\n",
           SHARE_BAND, SHARE_BAND_LO, SHARE_BAND_LO + SHARE_BAND_SPAN, SHARE_LVL_LO,
           fr[i_blo].resid, fr[i_bhi].resid);
    printf("ce_model_truth: %d frames %d to %d cfo_i from half a spacing, %.0f to %.0f LSB rms, 1 "
           "to 4 taps: r %+.2e to %+.2e\n",
           SHARE_HALF, SHARE_HALF_LO, SHARE_HALF_LO + SHARE_HALF_SPAN - 1, SHARE_LVL_LO,
           SHARE_LVL_LO + SHARE_LVL_STEP * (SHARE_LEVELS - 1), fr[i_hlo].resid, fr[i_hhi].resid);
    printf("ce_model_truth: limit |r| <= %.1e in each of the %d frames: %d outside\n", SHARE_RESID,
           TOTAL, n_over);
    if (move_hi <= 0.0 || move_lo <= 0.0) {
        printf("FAIL: share study: the residue exceeds the noise at SNR_bin %.0f dB\n",
               SHARE_SNR_BIN_DB);
        return n_fail + 1;
    }
    printf("ce_model_truth: at SNR_bin %.0f dB, 10 log10(1 + r x %.0f / 2) %+.2f dB at the highest "
           "r (the estimate low), %+.2f dB at the lowest r (the estimate high), %.2f dB at most "
           "further than %.3f sp from a multiple of 1/4 sp, %+.2f dB at the whole-spacing band's "
           "highest r, %+.2f dB at the half-spacing band's\n",
           SHARE_SNR_BIN_DB, 2.0 * gain, 10.0 * log10(move_hi), 10.0 * log10(move_lo),
           10.0 * log10(move_far), SHARE_FAR_SP, 10.0 * log10(1.0 + fr[i_bhi].resid * gain),
           10.0 * log10(1.0 + fr[i_hhi].resid * gain));
    print_frame("lowest 2 SX / SN", &fr[i_lo]);
    print_frame("highest 2 SX / SN", &fr[i_hi]);
    print_frame("lowest r", &fr[i_rlo]);
    print_frame("highest r", &fr[i_rhi]);
    print_frame("half band's lowest r", &fr[i_hlo]);
    print_frame("half band's highest r", &fr[i_hhi]);
    /* The table against the framer: the measured share SN / SX of each band frame and the
     * table's definition, c(|m|) for a flat signal plus the ADC's rounding. */
    for (f = BAND0; f < HALF0; f++) {
        const double c_m = cem_share_c(abs(fr[f].m));
        const double adc = ADC_SHARE / (fr[f].level * fr[f].level);
        const double share = (double)fr[f].sn / (double)fr[f].sx;
        if (share - (c_m + adc) < dev_lo)
            dev_lo = share - (c_m + adc);
        if (share - (c_m + adc) > dev_hi)
            dev_hi = share - (c_m + adc);
        printf("ce_model_truth:   band frame %2d: offset %+.5f sp, m %+4d, h %4d (2^-27 h %.2e): "
               "r %+.2e; SN / SX %.3e, c(|m|) + 0.13 / rms^2 = %.3e + %.3e = %.3e\n",
               f - BAND0, fr[f].offset, fr[f].m, fr[f].h, ldexp((double)fr[f].h, -27), fr[f].resid,
               share, c_m, adc, c_m + adc);
    }
    printf("ce_model_truth: band frames: SN / SX less c(|m|) + 0.13 / rms^2 from %+.2e to %+.2e\n",
           dev_lo, dev_hi);
    return n_fail + n_clip + n_over;
}

/* Informational, for the specification's clipping note: noise-free frames at 480 to
 * 500 LSB rms, how many clip in the reference copies and their 2 SX / SN. Returns the
 * frames that could not be measured. */
static int clip_study(const char *seed_name)
{
    cem_rng_t rng;
    share_t fr;
    int f, n_fail = 0, n_clip = 0;
    double lo = 999.0, hi = -999.0, r_hi = -1.0;
    cem_rng_seed_state(&rng, cem_seed(seed_name));
    for (f = 0; f < CLIP_FRAMES; f++) {
        const double level = CLIP_LVL_LO + CLIP_LVL_STEP * (f % CLIP_LEVELS);
        const double offset = SHARE_OFS_SP * (2.0 * cem_rng_uniform_state(&rng) - 1.0);
        const int lead_in = LEAD_LO + (int)(cem_rng_uniform_state(&rng) * LEAD_SPAN);
        if (!share_frame(vsm_seed(seed_name) + (unsigned)f, offset, level, 1 + f % 4, lead_in,
                         &fr)) {
            n_fail++;
            continue;
        }
        if (!fr.clip)
            continue;
        n_clip++;
        if (fr.sn > 0 && fr.floor_db < lo)
            lo = fr.floor_db;
        if (fr.sn > 0 && fr.floor_db > hi)
            hi = fr.floor_db;
        if (fr.resid > r_hi)
            r_hi = fr.resid;
    }
    if (n_clip > 0)
        printf("ce_model_truth: clipping (informational): %d of %d noise-free frames at %.0f to "
               "%.0f LSB rms clip in the reference copies; of those 2 SX / SN %.1f to %.1f dB, r "
               "up to %+.2e\n",
               n_clip, CLIP_FRAMES, CLIP_LVL_LO, CLIP_LVL_LO + CLIP_LVL_STEP * (CLIP_LEVELS - 1),
               lo, hi, r_hi);
    else
        printf("ce_model_truth: clipping (informational): none of %d noise-free frames at %.0f to "
               "%.0f LSB rms clips in the reference copies\n",
               CLIP_FRAMES, CLIP_LVL_LO, CLIP_LVL_LO + CLIP_LVL_STEP * (CLIP_LEVELS - 1));
    return n_fail;
}

int main(int argc, char **argv)
{
    char seed_frames[128], seed_preamble[128], seed_share[128], seed_clip[128];
    int n_fail, n_win = 0;
    const char *cases = argc > 1 ? argv[1] : CASES_DEFAULT;
    if (!case_name(cases, "frames", seed_frames, sizeof seed_frames) ||
        !case_name(cases, "preamble", seed_preamble, sizeof seed_preamble) ||
        !case_name(cases, "share", seed_share, sizeof seed_share) ||
        !case_name(cases, "clip", seed_clip, sizeof seed_clip)) {
        printf("TEST FAILED: case list %s unreadable or incomplete\n", cases);
        return 1;
    }
    vsm_gen_fixed_preamble(1, vsm_seed(seed_preamble));
    n_fail = window_check(seed_frames, &n_win);
    n_fail += share_study(seed_share);
    n_fail += clip_study(seed_clip);
    if (n_fail == 0 && n_win == 48) {
        printf("TEST PASSED\n");
        return 0;
    }
    printf("TEST FAILED\n");
    return 1;
}

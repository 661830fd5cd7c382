/* volley-sync reference model: the double-precision Schmidl-Cox scorer
 * (specification, "Reference model", Double-precision scorer). The decisions of
 * the detector in exact sums and double-precision magnitudes and angles. */
#include <math.h>
#include <stdlib.h>

#include "vsm.h"
#include "vsm_internal.h"

static const double score_pi = 3.14159265358979323846;

/* Prefix sums of the lag products x[k] conj(x[k-L]) and |x[k]|^2 (integers,
 * exact in double below 2^53), x[j] = 0 for j < 0. */
typedef struct {
    double *re;
    double *im;
    double *e;
} prefix_t;

static void prefix_build(prefix_t *pf, const int32_t *si, const int32_t *sq, int n, int lag)
{
    int k;
    double are = 0.0, aim = 0.0, ae = 0.0;
    pf->re = (double *)malloc(sizeof(double) * (size_t)(n + 1));
    pf->im = (double *)malloc(sizeof(double) * (size_t)(n + 1));
    pf->e = (double *)malloc(sizeof(double) * (size_t)(n + 1));
    pf->re[0] = pf->im[0] = pf->e[0] = 0.0;
    for (k = 0; k < n; k++) {
        double ai = si[k], aq = sq[k], bi = 0.0, bq = 0.0;
        if (k - lag >= 0) {
            bi = si[k - lag];
            bq = sq[k - lag];
        }
        are += ai * bi + aq * bq;
        aim += aq * bi - ai * bq;
        ae += ai * ai + aq * aq;
        pf->re[k + 1] = are;
        pf->im[k + 1] = aim;
        pf->e[k + 1] = ae;
    }
}

static void prefix_free(prefix_t *pf)
{
    free(pf->re);
    free(pf->im);
    free(pf->e);
}

/* P over k = lo .. n and R over k = lo_r .. n (lo, lo_r <= n). */
static void window_sum(const prefix_t *pf, int lo, int lo_r, int n, double *p_re, double *p_im, double *r)
{
    *p_re = pf->re[n + 1] - pf->re[lo];
    *p_im = pf->im[n + 1] - pf->im[lo];
    *r = pf->e[n + 1] - pf->e[lo_r];
}

static double wrap_pi(double a)
{
    while (a > score_pi)
        a -= 2.0 * score_pi;
    while (a <= -score_pi)
        a += 2.0 * score_pi;
    return a;
}

int vsm_score(int thresh, double *b_est, double *cfo_est)
{
    const int n_len = vsm_gen_length();
    const int32_t *si = vsm_gen_stream_i();
    const int32_t *sq = vsm_gen_stream_q();
    const double th = (double)(thresh & 0xFF) / 256.0;
    prefix_t coarse, fine_pf;
    int state = VSM_ST_SEARCH, fine = 0, t0 = 0, discard_until = -1;
    int pend_valid = 0, pend_t0 = 0, pend_fine = 0;
    int p = -1, n_x = -1, ws = -1, e_idx = -1, nf = -1, fcmp = 0, found = 0, n;
    double cmag = 0.0, thc = 0.0, fmag = 0.0, thf = 0.0, cr = 0.0, fr = 0.0;
    if (b_est)
        *b_est = -1.0;
    if (cfo_est)
        *cfo_est = 0.0;
    if (n_len <= 0 || !si || !sq)
        return 0;
    prefix_build(&coarse, si, sq, n_len, VSM_SHORT_LEN);
    prefix_build(&fine_pf, si, sq, n_len, VSM_FINE_LAG);
    for (n = 0; n < n_len && !found; n++) {
        int lo, lo_r, wr;
        double p_re, p_im, r, mag, r_floor, metric;
        int cmp;
        if (pend_valid && n == pend_t0) {
            pend_valid = 0;
            t0 = n;
            fine = pend_fine;
        }
        /* the coarse R spans the 128 samples of P (WR = L + W), the fine R its window */
        wr = fine ? VSM_WR_FINE : VSM_WR_COARSE;
        lo = n - ((fine ? VSM_FINE_WIN : VSM_SHORT_LEN) - 1);
        if (lo < t0)
            lo = t0;
        lo_r = n - (wr - 1);
        if (lo_r < t0)
            lo_r = t0;
        window_sum(fine ? &fine_pf : &coarse, lo, lo_r, n, &p_re, &p_im, &r);
        mag = sqrt(p_re * p_re + p_im * p_im);
        /* the metric is 1.0 on a clean repetition in both configurations: 2|P|/R
         * coarse, |P|/R fine */
        metric = fine ? mag : 2.0 * mag;
        /* the energy floor applies to R_scaled, R >> 3 in the fine configuration */
        r_floor = fine ? (double)VSM_R_MIN * (1 << VSM_FINE_SHIFT) : (double)VSM_R_MIN;
        cmp = (r > 0.0) && (metric > th * r) && (r >= r_floor) && (n - t0 >= wr);
        if (n <= discard_until)
            continue;
        switch (state) {
        case VSM_ST_SEARCH:
            if (cmp) {
                state = VSM_ST_MAXSEARCH;
                p = n;
                n_x = n;
                cmag = mag;
                cr = r;
                thc = atan2(p_im, p_re);
            }
            break;
        case VSM_ST_MAXSEARCH:
            if (!cmp) {
                state = VSM_ST_FINE;
                pend_valid = 1;
                pend_t0 = n + VSM_RESTART_AHEAD;
                pend_fine = 1;
                discard_until = n + VSM_RESTART_AHEAD - 1;
                ws = p + VSM_FINE_CAND_START;
                e_idx = ws + VSM_FINE_CAND_LEN - 1;
                nf = -1;
            } else {
                if (mag > cmag) {
                    p = n;
                    cmag = mag;
                    cr = r;
                    thc = atan2(p_im, p_re);
                }
                if (n - n_x >= VSM_MAX_SEARCH) {
                    state = VSM_ST_SEARCH;
                    pend_valid = 1;
                    pend_t0 = n + VSM_RESTART_AHEAD;
                    pend_fine = 0;
                    discard_until = n + VSM_RESTART_AHEAD - 1;
                }
            }
            break;
        case VSM_ST_FINE:
            if (n < ws)
                break;
            if (nf < 0 || mag > fmag) {
                nf = n;
                fmag = mag;
                thf = atan2(p_im, p_re);
                fcmp = cmp;
                fr = r / (1 << VSM_FINE_SHIFT);
            }
            if (n == e_idx) {
                /* a maximum on an edge of the window is no detection; inside, the
                 * same energy condition as the estimator: the fine window must
                 * carry the short section's energy */
                if (nf != ws && nf != e_idx && fcmp && fr >= cr / 2.0) {
                    double c8 = 8.0 * thc;
                    double cfo_rad = c8 + wrap_pi(thf - c8);
                    if (b_est)
                        *b_est = (double)(nf + 1);
                    if (cfo_est)
                        *cfo_est = cfo_rad / (2.0 * score_pi);
                    found = 1;
                } else {
                    state = VSM_ST_SEARCH;
                    pend_valid = 1;
                    pend_t0 = n + VSM_RESTART_AHEAD;
                    pend_fine = 0;
                    discard_until = n + VSM_RESTART_AHEAD - 1;
                }
            }
            break;
        default:
            break;
        }
    }
    prefix_free(&coarse);
    prefix_free(&fine_pf);
    return found;
}

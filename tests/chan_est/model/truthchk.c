/* chan_est reference model: the double-precision estimator against the framer
 * (chan_est specification, "Verification", ce_model_truth). Noise-free frames of
 * volley_sync's generator (fixed preamble) through fft_framer's bit-true model, pulsed
 * at boundaries up to 8 samples early or late and with offset estimates off by up to
 * 80 LSB (0.0012 spacings, twice volley_sync's worst measured error): both reference windows against cem_truth_ref (analytic, the residual
 * offset as a phase) and cem_truth_ref_dft (numerical), within the framer's own error
 * (its rotator, about 49 dB below the signal). Also prints the SNR estimator's floor:
 * 10 log10(2 SX / SN) of the two aligned copies of a noise-free frame with an exact
 * offset estimate. */
#include <math.h>
#include <stdio.h>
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

int main(int argc, char **argv)
{
    static double dre[CEM_N], dim[CEM_N];
    char seed_frames[128], seed_preamble[128];
    int f, n_fail = 0, n_win = 0;
    double worst_a = -999.0, worst_d = -999.0, floor_lo = 999.0, floor_hi = -999.0;
    const char *cases = argc > 1 ? argv[1] : CASES_DEFAULT;
    if (!case_name(cases, "frames", seed_frames, sizeof seed_frames) ||
        !case_name(cases, "preamble", seed_preamble, sizeof seed_preamble)) {
        printf("TEST FAILED: case list %s unreadable or incomplete\n", cases);
        return 1;
    }
    vsm_gen_fixed_preamble(1, vsm_seed(seed_preamble));
    for (f = 0; f < 24; f++) {
        const double cfo_sp = -3.5 + 7.0 * f / 23.0;
        const int taps = 1 + f % 4, tau = (f * 7) % 17 - 8;
        const int len = vsm_gen_frame(vsm_seed(seed_frames) + (unsigned)f, 300.0, cfo_sp, RMS,
                                      400 + 31 * f, 1, taps);
        const int b_true = vsm_gen_boundary(), b_est = b_true + tau, s0 = b_est + CEM_N + CP_LEN;
        const int cfo_i = (int)floor(vsm_gen_cfo() / 512.0 * 33554432.0 + 0.5) + ((f % 5) - 2) * 40;
        long long sx = 0, sn = 0;
        int e[2], xi[2][CEM_N], xq[2][CEM_N];
        int n, k, w, ec;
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
        ec = e[0] > e[1] ? e[0] : e[1];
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
            sx += (long long)a1i * a0i + (long long)a1q * a0q;
            sn += (long long)di * di + (long long)dq * dq;
        }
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
    if (n_fail == 0 && n_win == 48) {
        printf("TEST PASSED\n");
        return 0;
    }
    printf("TEST FAILED\n");
    return 1;
}

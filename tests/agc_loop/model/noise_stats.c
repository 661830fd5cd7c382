/* agc_loop reference model: window-energy statistics of the bench's test signals at the ADC
 * (tone, white noise, OFDM-like frames, noise with transients 20 dB below volley_sync's) at
 * a fixed gain, through the model's converter; prints the fluctuation per window size and
 * checks the generator against the statistics of the specification (chi-square with 2N
 * degrees of freedom for noise). */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "agcm.h"

#define LEVEL_DB     50.0
#define SNR_DB       30.0
#define GAIN_CODE    32
#define SAMPLES_MAX  (1L << 23) /* samples per signal and window size */
#define WINDOWS_MAX  20000
#define TONE_BOUND   0.05 /* the specification's fluctuation of the tone, dB */
#define SIGMA_TOL    0.05 /* relative tolerance of the noise's window std against 1/sqrt(N) */
#define MEAN_TOL_DB  0.05 /* the signal's mean power against its set level */
#define TR_PERIOD    2048
#define TR_OFFSET_DB (-20.0) /* transients 20 dB below volley_sync's levels */

static int errors;

static void check(int cond, const char *what)
{
    if (!cond) {
        errors++;
        if (errors <= 20)
            printf("ERROR: %s\n", what);
    }
}

static int cmp_double(const void *a, const void *b)
{
    double x = *(const double *)a, y = *(const double *)b;
    return (x > y) - (x < y);
}

typedef struct {
    double rel_sigma;    /* std of E / (N P) */
    double sigma_db;     /* std of 10 log10(E / N) */
    double mean_db;      /* 10 log10 of the mean of E / N, minus the set level */
    double q_lo, q_hi;   /* 0.02 % and 99.98 % quantiles of the level error, dB (3.5 sigma) */
    double worst_db;     /* largest |converter level - set level| over the windows */
    int windows;
} stats_t;

static double errs_db[WINDOWS_MAX];

static stats_t measure(const char *name, int kind, int transients, int win_log2)
{
    const int window = 1 << win_log2;
    const double power = pow(10.0, LEVEL_DB / 10.0);
    int windows = (int)(SAMPLES_MAX / window);
    double sum = 0.0, sum2 = 0.0, sum_db = 0.0, sum2_db = 0.0;
    stats_t st;
    int w, idx;
    char seed_name[80];
    if (windows > WINDOWS_MAX)
        windows = WINDOWS_MAX;
    snprintf(seed_name, sizeof seed_name, "noise-stats-%s-%d", name, win_log2);
    agcm_chan_init(agcm_seed(seed_name), 0.10, GAIN_CODE, LEVEL_DB, SNR_DB);
    agcm_chan_signal(kind);
    if (transients)
        agcm_chan_transients(TR_PERIOD, TR_OFFSET_DB);
    memset(&st, 0, sizeof st);
    for (w = 0; w < windows; w++) {
        long long energy = 0;
        double rel, err;
        for (idx = 0; idx < window; idx++) {
            int word = agcm_chan_sample();
            int smp_i = word & 0xfff, smp_q = (word >> 12) & 0xfff;
            if (smp_i & 0x800)
                smp_i -= 0x1000;
            if (smp_q & 0x800)
                smp_q -= 0x1000;
            energy += (long long)smp_i * smp_i + (long long)smp_q * smp_q;
        }
        rel = (double)energy / window / power;
        sum += rel;
        sum2 += rel * rel;
        sum_db += 10.0 * log10(rel);
        sum2_db += 10.0 * log10(rel) * 10.0 * log10(rel);
        err = agcm_level(energy, win_log2) / 16.0 - LEVEL_DB;
        errs_db[w] = err;
        if (fabs(err) > st.worst_db)
            st.worst_db = fabs(err);
    }
    st.windows = windows;
    st.rel_sigma = sqrt(sum2 / windows - (sum / windows) * (sum / windows));
    st.sigma_db = sqrt(sum2_db / windows - (sum_db / windows) * (sum_db / windows));
    st.mean_db = 10.0 * log10(sum / windows);
    qsort(errs_db, (size_t)windows, sizeof errs_db[0], cmp_double);
    st.q_lo = errs_db[(int)floor(0.0002 * (windows - 1))];
    st.q_hi = errs_db[(int)ceil(0.9998 * (windows - 1))];
    return st;
}

int main(void)
{
    static const char *names[4] = {"tone", "noise", "ofdm", "noise+transients"};
    static const int kinds[4] = {AGCM_SIG_TONE, AGCM_SIG_NOISE, AGCM_SIG_OFDM, AGCM_SIG_NOISE};
    int sig, win_log2;
    char msg[200];

    printf("window-energy statistics at the ADC, mean power %.1f dB re 1 LSB^2, fixed gain;\n"
           "sigma: std of E/(N P); sd: std of 10 log10(E/N); 3.5 sigma: 1 + 3.5 sigma in dB;\n"
           "q: 0.02 %% and 99.98 %% quantiles of the converter's level minus the set level;\n"
           "worst: largest |level - set level| (converter included)\n",
           LEVEL_DB);
    for (sig = 0; sig < 4; sig++) {
        for (win_log2 = 6; win_log2 <= 12; win_log2++) {
            stats_t st;
            double theory;
            if (sig == 3 && win_log2 != 10)
                continue; /* transients: the default window only */
            st = measure(names[sig], kinds[sig], sig == 3, win_log2);
            theory = 1.0 / sqrt((double)(1 << win_log2));
            printf("%-17s N %4d: %5d windows, sigma %.5f (1/sqrt(N) %.5f), sd %.3f dB, "
                   "3.5 sigma %.3f dB, mean %+.3f dB, q %+.3f %+.3f dB, worst %.3f dB\n",
                   names[sig], 1 << win_log2, st.windows, st.rel_sigma, theory, st.sigma_db,
                   10.0 * log10(1.0 + 3.5 * st.rel_sigma), st.mean_db, st.q_lo, st.q_hi,
                   st.worst_db);
            if (sig == 0 && win_log2 >= 10) {
                snprintf(msg, sizeof msg, "tone N %d: fluctuation %.3f dB above %.2f", 1 << win_log2,
                         10.0 * log10(1.0 + 3.5 * st.rel_sigma), TONE_BOUND);
                check(10.0 * log10(1.0 + 3.5 * st.rel_sigma) <= TONE_BOUND, msg);
            }
            if (sig == 1) {
                snprintf(msg, sizeof msg, "noise N %d: sigma %.5f, 1/sqrt(N) %.5f", 1 << win_log2,
                         st.rel_sigma, theory);
                check(fabs(st.rel_sigma / theory - 1.0) <= SIGMA_TOL, msg);
            }
            if (sig < 3) {
                snprintf(msg, sizeof msg, "%s N %d: mean power %+.3f dB off its level", names[sig],
                         1 << win_log2, st.mean_db);
                check(fabs(st.mean_db) <= MEAN_TOL_DB, msg);
            }
        }
    }
    printf("transients: %lld in the last run (%lld impulses, %lld ringings, %lld bursts)\n",
           agcm_chan_count(AGCM_COUNT_TRANSIENTS), agcm_chan_count(AGCM_COUNT_IMPULSES),
           agcm_chan_count(AGCM_COUNT_RINGINGS), agcm_chan_count(AGCM_COUNT_BURSTS));
    check(agcm_chan_count(AGCM_COUNT_IMPULSES) > 0 && agcm_chan_count(AGCM_COUNT_RINGINGS) > 0 &&
              agcm_chan_count(AGCM_COUNT_BURSTS) > 0,
          "every transient class drawn");
    if (errors) {
        printf("TEST FAILED: %d errors\n", errors);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}

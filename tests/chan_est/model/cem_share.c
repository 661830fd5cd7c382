/* chan_est reference model: the framer's share of D near a whole spacing (chan_est
 * specification, "Bit-true arithmetic", the framer's share of D): c(m) computed from
 * the rotator's own rounding by the specification's double-precision definition, the
 * quantity that the table HW samples. */
#include <math.h>

#include "cem.h"

#define SHARE_D0 (-1032)     /* copy 0's first sample: -(1024 + b), the default back-off 8 */
#define SHARE_BINS 200       /* element C's bins +-1 .. +-200 */
#define SHARE_PHASE_W 16     /* phase bits below a rotator step, 2^-25 cycles */

/* Bin k of element C: 1 .. 200 and 312 .. 511 (-200 .. -1). */
static int share_in_band(int k)
{
    return (k >= 1 && k <= SHARE_BINS) || (k >= CEM_N - SHARE_BINS && k < CEM_N);
}

/* e(d) = (((-m d + 2^15) mod 2^16) - 2^15) / 2^16: the rotator's rounding error of
 * sample d, in steps. */
static double share_err(int m, int d)
{
    const long long span = 1LL << SHARE_PHASE_W;
    const long long half = span >> 1;
    long long v = (-(long long)m * d + half) % span;
    if (v < 0)
        v += span;
    return (double)(v - half) / (double)span;
}

/* c(m) = (1/400) sum over k, l in A of |G_((k - l) mod 512)|^2, G the DFT (1/512) of
 * g(n) = exp(j 2 pi (e(d0 + 512 + n) - e(d0 + n)) / 512) - 1. The double sum is
 * sum_q w(q) |G_q|^2 with w(q) = #{k in A : (k - q) mod 512 in A}; the DFT is the plain
 * sum over n with a table of twiddles. */
double cem_share_c(int m)
{
    double tw_re[CEM_N], tw_im[CEM_N], g_re[CEM_N], g_im[CEM_N];
    int band[CEM_N];
    double sum = 0.0;
    int n, q, k, n_band = 0;
    for (n = 0; n < CEM_N; n++) {
        const double ang = 2.0 * CEM_PI * n / CEM_N;
        const double err0 = share_err(m, SHARE_D0 + n), err1 = share_err(m, SHARE_D0 + CEM_N + n);
        const double ph = 2.0 * CEM_PI * (err1 - err0) / CEM_N;
        const double half_sin = sin(0.5 * ph);
        tw_re[n] = cos(ang);
        tw_im[n] = -sin(ang);
        /* exp(j ph) - 1 = -2 sin^2(ph / 2) + j sin(ph): no cancellation for small ph */
        g_re[n] = -2.0 * half_sin * half_sin;
        g_im[n] = sin(ph);
        band[n] = share_in_band(n);
        n_band += band[n];
    }
    for (q = 0; q < CEM_N; q++) {
        double acc_re = 0.0, acc_im = 0.0;
        int w = 0, t = 0;
        for (k = 0; k < CEM_N; k++)
            w += band[k] & band[(k - q + CEM_N) % CEM_N];
        for (n = 0; n < CEM_N; n++) {
            /* t = q n mod 512 */
            acc_re += g_re[n] * tw_re[t] - g_im[n] * tw_im[t];
            acc_im += g_re[n] * tw_im[t] + g_im[n] * tw_re[t];
            t = (t + q) % CEM_N;
        }
        acc_re /= CEM_N;
        acc_im /= CEM_N;
        sum += w * (acc_re * acc_re + acc_im * acc_im);
    }
    return sum / n_band;
}

/* chan_est reference model: the double-precision estimator (chan_est specification,
 * "Verification"). The channel that chan_est estimates, from the frame's truth: the
 * taps, the true and the estimated offset, the true and the estimated boundary and
 * the framer's back-off (fft_framer specification, "Interface", Phase of the bins). */
#include <math.h>

#include "cem.h"

static double tap_re[CEM_TAPS_MAX], tap_im[CEM_TAPS_MAX];
static signed char sym_i[CEM_N], sym_q[CEM_N]; /* +-1, 0 where unused */
static int n_used;
static double t_amp = 1.0;
static double t_f_true, t_f_est;
static long long t_b_true, t_b_est;
static int t_backoff;

void cem_truth_clear(void)
{
    int k;
    for (k = 0; k < CEM_TAPS_MAX; k++) {
        tap_re[k] = 0.0;
        tap_im[k] = 0.0;
    }
    for (k = 0; k < CEM_N; k++) {
        sym_i[k] = 0;
        sym_q[k] = 0;
    }
    n_used = 0;
}

void cem_truth_tap(int d, double re, double im)
{
    if (d < 0 || d >= CEM_TAPS_MAX)
        return;
    tap_re[d] = re;
    tap_im[d] = im;
}

void cem_truth_sym(int k, int bits)
{
    if (k < 0 || k >= CEM_N)
        return;
    if (sym_i[k] != 0)
        n_used--;
    if (bits < 0) {
        sym_i[k] = 0;
        sym_q[k] = 0;
        return;
    }
    sym_i[k] = (bits & 1) ? -1 : 1;
    sym_q[k] = (bits & 2) ? -1 : 1;
    n_used++;
}

int cem_truth_used(void)
{
    return n_used;
}

void cem_truth_frame(double amp, double f_true, double f_est, long long b_true, long long b_est,
                     int backoff)
{
    t_amp = amp;
    t_f_true = f_true;
    t_f_est = f_est;
    t_b_true = b_true;
    t_b_est = b_est;
    t_backoff = backoff;
}

void cem_truth_chan(int k, double *re, double *im)
{
    int d;
    double hr = 0.0, hi = 0.0;
    for (d = 0; d < CEM_TAPS_MAX; d++) {
        double a = -2.0 * CEM_PI * (double)((k * d) % CEM_N) / CEM_N;
        hr += tap_re[d] * cos(a) - tap_im[d] * sin(a);
        hi += tap_re[d] * sin(a) + tap_im[d] * cos(a);
    }
    *re = hr;
    *im = hi;
}

/* Start of reference window m (0, 1) against the estimated boundary. */
static long long ref_offset(int m)
{
    return (m == 0 ? -1024 : -512) - (long long)t_backoff;
}

/* Phase in cycles, reduced to [0, 1). */
static double cycles(double c)
{
    return c - floor(c);
}

/* The framer's bin k of reference window m without noise or quantization, in units
 * of its derotated values y (1/8 ADC LSB, out x 2^E): a diagonal channel, with the
 * residual offset df = f_true - f_est as a phase at the window's middle and the
 * amplitude of its Dirichlet kernel; the boundary error tau = b_est - b_true and the
 * back-off b give exp(+j 2 pi k (tau - b) / 512). */
void cem_truth_ref(int m, int k, double *re, double *im)
{
    const double df = t_f_true - t_f_est;
    const long long o = ref_offset(m);
    const long long tau = t_b_est - t_b_true;
    double hr, hi, xr, xi, gain, ph, dk, pr, pi_;
    if (k < 0 || k >= CEM_N || sym_i[k] == 0) {
        *re = 0.0;
        *im = 0.0;
        return;
    }
    cem_truth_chan(k, &hr, &hi);
    xr = sym_i[k] * sqrt(0.5);
    xi = sym_q[k] * sqrt(0.5);
    gain = CEM_DEROT_GAIN * CEM_N * t_amp / sqrt((double)(n_used > 0 ? n_used : 1));
    /* Dirichlet kernel of the residual over 512 samples */
    dk = fabs(df) < 1e-15 ? 1.0 : sin(CEM_PI * df * CEM_N) / (CEM_N * sin(CEM_PI * df));
    ph = cycles(t_f_true * (double)t_b_est) + cycles(df * ((double)o + 0.5 * (CEM_N - 1))) +
         cycles((double)(((long long)k * (tau - t_backoff)) % CEM_N + CEM_N) / CEM_N);
    pr = cos(2.0 * CEM_PI * ph);
    pi_ = sin(2.0 * CEM_PI * ph);
    {
        double ar = xr * hr - xi * hi;
        double ai = xr * hi + xi * hr;
        *re = gain * dk * (ar * pr - ai * pi_);
        *im = gain * dk * (ar * pi_ + ai * pr);
    }
}

/* The same window computed numerically: element C synthesized from its symbols
 * (periodic), through the taps, the true offset referenced to stream index 0, the
 * exact derotation by f_est referenced to b_est, times CEM_DEROT_GAIN, and a
 * double-precision DFT; so it includes the residual's leakage between bins. All
 * 512 bins at once into re[], im[]. */
void cem_truth_ref_dft(int m, double *re, double *im)
{
    static double s_re[CEM_N], s_im[CEM_N], y_re[CEM_N], y_im[CEM_N];
    static double cs[CEM_N], sn[CEM_N];
    const double norm = 1.0 / sqrt((double)(n_used > 0 ? n_used : 1));
    const long long o = ref_offset(m);
    int n, k, d;
    for (n = 0; n < CEM_N; n++) {
        cs[n] = cos(2.0 * CEM_PI * n / CEM_N);
        sn[n] = sin(2.0 * CEM_PI * n / CEM_N);
    }
    /* one period of element C: s[t] = norm sum_k X_k e^{+j 2 pi k t / 512}, t from the
     * true boundary (element C is periodic with B - 1536 its start) */
    for (n = 0; n < CEM_N; n++) {
        double sr = 0.0, si = 0.0;
        for (k = 0; k < CEM_N; k++) {
            int a = (k * n) % CEM_N;
            double xr, xi;
            if (sym_i[k] == 0)
                continue;
            xr = sym_i[k] * sqrt(0.5);
            xi = sym_q[k] * sqrt(0.5);
            sr += xr * cs[a] - xi * sn[a];
            si += xr * sn[a] + xi * cs[a];
        }
        s_re[n] = sr * norm;
        s_im[n] = si * norm;
    }
    for (n = 0; n < CEM_N; n++) {
        long long idx = t_b_est + o + n; /* stream index of window sample n */
        long long rel = idx - t_b_true;
        double rr = 0.0, ri = 0.0, ph, c, s;
        for (d = 0; d < CEM_TAPS_MAX; d++) {
            int t = (int)(((rel - d) % CEM_N + CEM_N) % CEM_N);
            rr += tap_re[d] * s_re[t] - tap_im[d] * s_im[t];
            ri += tap_re[d] * s_im[t] + tap_im[d] * s_re[t];
        }
        ph = cycles(t_f_true * (double)idx) - cycles(t_f_est * (double)(idx - t_b_est));
        c = cos(2.0 * CEM_PI * ph);
        s = sin(2.0 * CEM_PI * ph);
        y_re[n] = CEM_DEROT_GAIN * t_amp * (rr * c - ri * s);
        y_im[n] = CEM_DEROT_GAIN * t_amp * (rr * s + ri * c);
    }
    for (k = 0; k < CEM_N; k++) {
        double sr = 0.0, si = 0.0;
        for (n = 0; n < CEM_N; n++) {
            int a = (k * n) % CEM_N;
            /* e^{-j 2 pi k n / 512} */
            sr += y_re[n] * cs[a] + y_im[n] * sn[a];
            si += y_im[n] * cs[a] - y_re[n] * sn[a];
        }
        re[k] = sr;
        im[k] = si;
    }
}

/* In-band SNR of the frame as the framer's bins carry it, in dB: the generator's SNR
 * (signal over noise power, both complex, over the whole band of 512 bins), times the
 * share of the band that the used bins hold, times the mean |H_k|^2 over them. */
double cem_truth_snr_db(double snr_db)
{
    double sum = 0.0;
    int k;
    if (n_used <= 0)
        return -999.0;
    for (k = 0; k < CEM_N; k++)
        if (sym_i[k] != 0) {
            double hr, hi;
            cem_truth_chan(k, &hr, &hi);
            sum += hr * hr + hi * hi;
        }
    return snr_db + 10.0 * log10((double)CEM_N / (double)n_used) + 10.0 * log10(sum / n_used);
}

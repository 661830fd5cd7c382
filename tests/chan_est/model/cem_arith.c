/* chan_est reference model: bit-true arithmetic (chan_est specification, "Bit-true
 * arithmetic"): the reciprocal of a reference entry by its closed form and by the
 * radix-2 non-restoring iteration, the alignment, the estimate with its rounding,
 * the leading-one log converter and the quality levels. */
#include <math.h>

#include "cem.h"

/* Arithmetic (floor) right shift of a signed 64-bit value. */
long long cem_asr(long long v, int s)
{
    if (s <= 0)
        return v;
    if (s > 62)
        return v < 0 ? -1 : 0;
    if (v >= 0)
        return v >> s;
    return -(((-(v + 1)) >> s)) - 1;
}

/* floor(num / den) for den > 0. */
static long long floor_div(long long num, long long den)
{
    long long q = num / den;
    if ((num % den) != 0 && num < 0)
        q--;
    return q;
}

static int lead_one(unsigned long long x)
{
    int p = -1;
    while (x) {
        p++;
        x >>= 1;
    }
    return p;
}

int cem_ent_pack(int qi, int qq, int f)
{
    unsigned int w = ((unsigned int)(f & 0xF) << 28) | ((unsigned int)(qq & 0x3FFF) << 14) |
                     (unsigned int)(qi & 0x3FFF);
    return (int)w;
}

void cem_ent_unpack(int word, int *qi, int *qq, int *f)
{
    unsigned int w = (unsigned int)word;
    int vi = (int)(w & 0x3FFFu);
    int vq = (int)((w >> 14) & 0x3FFFu);
    if (vi & 0x2000)
        vi -= 0x4000;
    if (vq & 0x2000)
        vq -= 0x4000;
    *qi = vi;
    *qq = vq;
    *f = (int)((w >> 28) & 0xFu);
}

int cem_ent_code(int word)
{
    int qi, qq, f;
    cem_ent_unpack(word, &qi, &qq, &f);
    if (qi != 0 || qq != 0)
        return CEM_ENT_ACTIVE;
    return f == 0 ? CEM_ENT_ZERO : CEM_ENT_UNLOADED;
}

/* The closed form: N = a^2 + b^2, f = floor(log2 N) >> 1,
 * q_i = floor(a 2^(12+f) / N + 1/2), q_q = floor(-b 2^(12+f) / N + 1/2). Returns the
 * entry word; a = b = 0 gives the zero code. */
int cem_recip(int a, int b, int *qi, int *qq, int *f)
{
    long long n = (long long)a * a + (long long)b * b;
    int p, ff;
    long long vi, vq;
    if (n == 0) {
        *qi = 0;
        *qq = 0;
        *f = 0;
        return cem_ent_pack(0, 0, 0);
    }
    p = lead_one((unsigned long long)n);
    ff = p >> 1;
    /* floor(y + 1/2) = floor((2 y_num + den) / (2 den)) */
    vi = floor_div(2 * ((long long)a << (CEM_RQ_FRAC + ff)) + n, 2 * n);
    vq = floor_div(2 * ((long long)(-b) << (CEM_RQ_FRAC + ff)) + n, 2 * n);
    *qi = (int)vi;
    *qq = (int)vq;
    *f = ff;
    return cem_ent_pack(*qi, *qq, *f);
}

/* One quotient of the non-restoring divider: X and D normalized, 14 iterations on a
 * partial remainder, the final correction; returns t, sets nz. Counts every partial
 * remainder outside [-D, D) in *bad. */
static long long nr_quotient(long long x, long long d, int *nz, int *bad)
{
    long long r = x - d;
    long long t = 0;
    int j;
    if (r < -d || r >= d)
        (*bad)++;
    t = r >= 0 ? 1 : 0;
    for (j = CEM_DIV_Q_BITS - 2; j >= 0; j--) {
        r = r >= 0 ? 2 * r - d : 2 * r + d;
        if (r < -d || r >= d)
            (*bad)++;
        t = (t << 1) | (r >= 0 ? 1 : 0);
    }
    if (r < 0)
        r += d;
    *nz = r != 0;
    return t;
}

/* The divider's own algorithm (section "Reference entries"): D = N << (31 - p),
 * X = c << (31 - ((p + 1) >> 1)) for c = |a|, |b|, t = floor(X 2^13 / D) by the
 * iteration, and the rounding by the signs. Same outputs as cem_recip; *bad counts
 * remainders out of range (0 expected). */
int cem_div_nr(int a, int b, int *qi, int *qq, int *f, int *t_i, int *t_q, int *bad)
{
    long long n = (long long)a * a + (long long)b * b;
    long long dd, xi, xq, ti, tq;
    int p, nzi, nzq;
    *bad = 0;
    if (n == 0) {
        *qi = 0;
        *qq = 0;
        *f = 0;
        *t_i = 0;
        *t_q = 0;
        return cem_ent_pack(0, 0, 0);
    }
    p = lead_one((unsigned long long)n);
    dd = n << (31 - p);
    xi = (long long)(a < 0 ? -(long long)a : a) << (31 - ((p + 1) >> 1));
    xq = (long long)(b < 0 ? -(long long)b : b) << (31 - ((p + 1) >> 1));
    ti = nr_quotient(xi, dd, &nzi, bad);
    tq = nr_quotient(xq, dd, &nzq, bad);
    *t_i = (int)ti;
    *t_q = (int)tq;
    *qi = a >= 0 ? (int)((ti + 1) >> 1) : (int)cem_asr(-ti - nzi + 1, 1);
    *qq = b < 0 ? (int)((tq + 1) >> 1) : (int)cem_asr(-tq - nzq + 1, 1);
    *f = p >> 1;
    return cem_ent_pack(*qi, *qq, *f);
}

/* nrm(u, 0) = u; nrm(u, s) = (u + 2^(s-1)) >>> s. */
int cem_nrm(int u, int s)
{
    if (s <= 0)
        return u;
    return (int)cem_asr((long long)u + (1LL << (s - 1)), s);
}

/* Ĥ of one bin: P = C_O x q, sh = 14 + s, (P + 2^(sh-1)) >>> sh. */
void cem_hest(int co_re, int co_im, int qi, int qq, int s, int *h_re, int *h_im)
{
    long long p_re = (long long)co_re * qi - (long long)co_im * qq;
    long long p_im = (long long)co_re * qq + (long long)co_im * qi;
    int sh = CEM_H_SHIFT + s;
    *h_re = (int)cem_asr(p_re + (1LL << (sh - 1)), sh);
    *h_im = (int)cem_asr(p_im + (1LL << (sh - 1)), sh);
}

/* Log tables, computed from their definitions. */
int cem_dbp(int p)
{
    return (int)floor(160.0 * log10(2.0) * (double)p + 0.5);
}

int cem_dbm(int m)
{
    return (int)floor(80.0 * (log10(1.0 + m / 64.0) + log10(1.0 + (m + 1) / 64.0)) + 0.5);
}

/* LG(x) = DBP[p] + DBM[m], x >= 1; 0 for x <= 0 (not used). */
int cem_lg(long long x)
{
    int p, m;
    if (x <= 0)
        return 0;
    p = lead_one((unsigned long long)x);
    if (p >= CEM_LG_MANT_W)
        m = (int)((x >> (p - CEM_LG_MANT_W)) & 63);
    else
        m = (int)((x << (CEM_LG_MANT_W - p)) & 63);
    return cem_dbp(p) + cem_dbm(m);
}

/* SN less the framer's share in D: SN_c = max(0, SN - (SX >> 15)) if SX > 0, else SN. */
long long cem_sn_corr(long long sx, long long sn)
{
    long long snc;
    if (sx <= 0)
        return sn;
    snc = sn - (sx >> CEM_SN_CORR_SHIFT);
    return snc < 0 ? 0 : snc;
}

/* The quality outputs from the sums (section "Quality outputs"). */
void cem_qual_levels(long long sx, long long sn, int n, int ec, int *sig, int *noise, int *snr)
{
    const int lvl_min = -4096, lvl_max = 4095;
    const long long snc = cem_sn_corr(sx, sn);
    int lgn = n > 0 ? cem_lg(n) : 0;
    *sig = (n > 0 && sx > 0) ? cem_lg(sx) - lgn + cem_dbp(2 * ec) : lvl_min;
    *noise = (n > 0 && snc > 0) ? cem_lg(snc) - lgn - CEM_DB_HALF_POWER + cem_dbp(2 * ec) : lvl_min;
    if (n > 0 && sx > 0 && snc > 0)
        *snr = cem_lg(sx) - cem_lg(snc) + CEM_DB_HALF_POWER;
    else if (n > 0 && sx > 0 && snc == 0)
        *snr = lvl_max;
    else
        *snr = lvl_min;
}

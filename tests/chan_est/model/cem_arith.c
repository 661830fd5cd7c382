/* chan_est reference model: bit-true arithmetic (chan_est specification, "Bit-true
 * arithmetic"): the reciprocal of a reference entry by its closed form and by the
 * radix-2 non-restoring iteration, the alignment, the estimate with its rounding,
 * the leading-one log converter, h of an offset, SN_c and the quality levels. */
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

/* HW of the specification (section "The framer's share of D", near a whole spacing):
 * 2^27 times c(m) halfway between its largest and smallest value over m = 4i .. 4i + 3,
 * rounded; c(m) is cem_share_c, against which the self test checks every entry. */
static const int hw_near[] = {
    6,    40,   114,  228,  381,  573,  805,  1076, 2304, 4227, 5405, /* HW[ 0..10] */
    6043, 6274, 6195, 5887, 5412, 4825, 4367, 4075, 3929, 3914, 4011, /* HW[11..21] */
    4214, 4524, 4402, 3916, 3368, 2806, 2219, 1618, 996,  363,  220,  /* HW[22..32] */
    767,  1256, 1716, 2105, 2459, 2781, 3089, 3644, 4238, 4695, 5012, /* HW[33..43] */
    5201, 5270, 5241, 5110, 4917, 4746, 4600, 4479, 4378, 4306, 4263, /* HW[44..54] */
    4219, 3924, 3535, 3090, 2587, 2075, 1547, 925,  350,  212,  766,  /* HW[55..65] */
    1302, 1756, 2195, 2577, 2944, 3314, 3772, 4233, 4576, 4830, 5004, /* HW[66..76] */
    5099, 5111, 5027, 4918, 4805, 4700, 4581, 4470, 4359, 4248, 4099, /* HW[77..87] */
};
/* Compile-time checks that also hold when the benches build this file as C++: HW has
 * OFS_NEAR_N entries, one per four m below the limit (a negative array size fails). */
typedef char cem_hw_near_size_check[(sizeof hw_near / sizeof hw_near[0] == CEM_OFS_NEAR_N) ? 1 : -1];
typedef char cem_hw_near_lim_check[((CEM_OFS_NEAR_LIM >> CEM_OFS_NEAR_SHIFT) == CEM_OFS_NEAR_N) ? 1 : -1];

/* HW[i]; -1 for an index outside the table. */
int cem_hw_near(int i)
{
    if (i < 0 || i >= CEM_OFS_NEAR_N)
        return -1;
    return hw_near[i];
}

/* h of an offset (section "The framer's share of D"). m = cfo mod 2^16 in -32768 ..
 * 32767, the low 16 bits signed (the offset's fraction of a spacing): within
 * OFS_NEAR_LIM of a whole spacing the copies' rounding errors do not mix and
 * h = HW[|m| >> 2]; elsewhere f = cfo mod 128, the low 7 bits (the fraction of a rotator
 * step between the copies), and h = f (128 - f), 0 .. 4096. 0 when no offset was taken.
 * m = -32768 has magnitude 32768, far from a whole spacing. */
int cem_corr_h(int cfo, int cfo_valid)
{
    const unsigned int span = 1u << CEM_OFS_M_W;
    const unsigned int low = (unsigned int)cfo & (span - 1u);
    const int m = low >= (span >> 1) ? (int)low - (int)span : (int)low;
    const int dist = m < 0 ? -m : m;
    const int f = (int)((unsigned int)cfo & ((1u << CEM_OFS_F_W) - 1u));
    if (!cfo_valid)
        return 0;
    if (dist < CEM_OFS_NEAR_LIM)
        return hw_near[dist >> CEM_OFS_NEAR_SHIFT];
    return f * ((1 << CEM_OFS_F_W) - f);
}

/* SN less the framer's share in D: t = SX >> 14, SN_c = max(0, SN - ((t h) >> 13)) if
 * SX > 0, else SN. */
long long cem_sn_corr(long long sx, long long sn, int h)
{
    long long t, snc;
    if (sx <= 0)
        return sn;
    t = sx >> CEM_CORR_PRE_SHIFT;
    snc = sn - ((t * h) >> CEM_CORR_POST_SHIFT);
    return snc < 0 ? 0 : snc;
}

/* The quality outputs from the sums and the estimate's h (section "Quality outputs"). */
void cem_qual_levels(long long sx, long long sn, int n, int ec, int h, int *sig, int *noise,
                     int *snr)
{
    const int lvl_min = -4096, lvl_max = 4095;
    const long long snc = cem_sn_corr(sx, sn, h);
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

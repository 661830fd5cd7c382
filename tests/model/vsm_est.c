/* volley-sync reference model: the bit-true estimator (specification, sections
 * "Sample frame and slot table", "Bit-true arithmetic", "Detection", "Readout").
 * One accepted sample per push, no clocks: a decision on result(n) is made in the
 * push of n and restarts the sums at n + 3, discarding results n+1 and n+2. */
#include <stdio.h>
#include <stdlib.h>

#include "vsm.h"
#include "vsm_internal.h"

#define HIST_N 65536 /* records and accepted samples kept, indexed mod HIST_N */
#define RING_MASK (VSM_DEPTH - 1)
#define HIST_MASK (HIST_N - 1)
#define CNT_MAX 255
#define THR_W 41
#define CHUNK_W 11

typedef struct {
    int idx; /* index this record belongs to, -1 when empty */
    unsigned int events;
    int ran;
    int read;
    int fine;
    int64_t p_re, p_im, r;    /* direct sums */
    int64_t s_re, s_im, s_r;  /* sliding accumulators (35-bit, sign-extended) */
    int64_t mag, thr, rsc;
    int ang, cmp;
} est_rec_t;

typedef struct {
    int init;
    int state;
    int next_idx;
    int armed;
    int thresh, thk;
    int hold;
    long long checks;
    /* the ring (model copy), and the accepted samples since arm for the direct sums */
    uint32_t ring[VSM_DEPTH];
    int32_t hist_i[HIST_N];
    int32_t hist_q[HIST_N];
    est_rec_t *rec;
    /* sums */
    int fine;
    int t0;
    int pend_valid, pend_t0, pend_fine;
    int64_t acc_re, acc_im, acc_r;
    int discard_until;
    /* detector */
    int p, n_x, thc;
    int64_t cmag, cr;
    int ws, e_idx, nf, thf, fcmp;
    int64_t fr;
    int64_t fmag, xf, yf;
    int b, edge, thr_ang, cfo, f_idx, have_est;
    int sym_idx;
    int n_timeout, n_reject, n_edge;
    int clip, overrun;
    int hdr_clip, hdr_overrun;
    int ran_count;
    int n_cap;
    unsigned char hdr[VSM_HDR_LEN];
} est_t;

static est_t est;

static void est_fail(const char *what, int idx)
{
    fprintf(stderr, "vsm: model check failed at index %d: %s\n", idx, what);
    fflush(stderr);
    abort();
}

/* Power-on contents of the ring: not written by anyone, so fill it with
 * a fixed pseudorandom pattern that the arm-point mask must hide. */
static void ring_power_on(void)
{
    vsm_rng_t rng;
    int k;
    vsm_rng_seed(&rng, 0x5eed0ffa11ull);
    for (k = 0; k < VSM_DEPTH; k++)
        est.ring[k] = (uint32_t)(vsm_rng_next(&rng) & 0xFFFFFFu);
}

static void clear_records(void)
{
    int k;
    for (k = 0; k < HIST_N; k++)
        est.rec[k].idx = -1;
}

static void clear_capture(void)
{
    est.fine = 0;
    est.t0 = 0;
    est.pend_valid = 0;
    est.pend_t0 = 0;
    est.pend_fine = 0;
    est.acc_re = 0;
    est.acc_im = 0;
    est.acc_r = 0;
    est.discard_until = -1;
    est.p = -1;
    est.n_x = -1;
    est.thc = 0;
    est.cmag = 0;
    est.cr = 0;
    est.ws = -1;
    est.e_idx = -1;
    est.nf = -1;
    est.thf = 0;
    est.fcmp = 0;
    est.fr = 0;
    est.fmag = 0;
    est.xf = 0;
    est.yf = 0;
    est.b = -1;
    est.edge = 0;
    est.thr_ang = 0;
    est.cfo = 0;
    est.f_idx = -1;
    est.have_est = 0;
    est.sym_idx = -1;
    est.n_timeout = 0;
    est.n_reject = 0;
    est.n_edge = 0;
    est.clip = 0;
    est.overrun = 0;
    est.hdr_clip = 0;
    est.hdr_overrun = 0;
    est.ran_count = 0;
    est.n_cap = 0;
}

void vsm_est_reset(void)
{
    if (!est.rec) {
        est.rec = (est_rec_t *)malloc(sizeof(est_rec_t) * HIST_N);
        if (!est.rec)
            est_fail("out of memory", 0);
    }
    est.init = 1;
    est.state = VSM_ST_IDLE;
    est.next_idx = 0;
    est.armed = 0;
    est.thresh = 0;
    est.thk = 0;
    est.hold = 0;
    ring_power_on();
    clear_records();
    clear_capture();
}

static void ensure_init(void)
{
    if (!est.init)
        vsm_est_reset();
}

void vsm_est_arm(int thresh)
{
    ensure_init();
    est.armed = 1;
    est.thresh = thresh & 0xFF;
    est.thk = vsm_thk(est.thresh);
    est.state = VSM_ST_SEARCH;
    est.next_idx = 0;
    clear_records();
    clear_capture();
    /* the arm pulse restarts the sums at index 0 in the coarse configuration */
    est.pend_valid = 1;
    est.pend_t0 = 0;
    est.pend_fine = 0;
}

void vsm_est_overrun(void)
{
    ensure_init();
    est.overrun = 1;
}

void vsm_est_test_restart(int t0, int fine)
{
    ensure_init();
    est.pend_valid = 1;
    est.pend_t0 = t0;
    est.pend_fine = fine ? 1 : 0;
}

void vsm_est_test_hold(int hold)
{
    ensure_init();
    est.hold = hold ? 1 : 0;
}

long long vsm_est_check_count(void)
{
    return est.checks;
}

static est_rec_t *rec_of(int idx)
{
    est_rec_t *r;
    if (!est.rec || idx < 0)
        return 0;
    r = &est.rec[idx & HIST_MASK];
    return r->idx == idx ? r : 0;
}

static int32_t word_i(uint32_t w)
{
    return (int32_t)vsm_sext((int64_t)(w & 0xFFFu), 12);
}

static int32_t word_q(uint32_t w)
{
    return (int32_t)vsm_sext((int64_t)((w >> 12) & 0xFFFu), 12);
}

static int64_t acc_wrap(int64_t v)
{
    return vsm_sext(v, VSM_ACC_W);
}

/* A decision on result(n) that restarts the sums: at t0 = n + 3, in the given
 * configuration; results n+1 and n+2 belong to the old sums and are discarded. */
static void decide_restart(int n, int fine)
{
    est.pend_valid = 1;
    est.pend_t0 = n + VSM_RESTART_AHEAD;
    est.pend_fine = fine;
    est.discard_until = n + VSM_RESTART_AHEAD - 1;
}

/* The sliding update of frame n, in the order of the slot table. R's leaving
 * operand E = x[n-WR] is C in the coarse configuration (WR = L + W) and B in the
 * fine one (WR = W); it is read by neither configuration on its own. */
static void slide(int n, uint32_t s_word, int load, int *ran_leave)
{
    const int lag = est.fine ? VSM_FINE_LAG : VSM_SHORT_LEN;
    const int win = est.fine ? VSM_FINE_WIN : VSM_SHORT_LEN;
    const int leave = (n - win >= est.t0);
    const int leave_r = (n - (est.fine ? VSM_WR_FINE : VSM_WR_COARSE) >= est.t0);
    int64_t si = word_i(s_word), sq = word_q(s_word);
    int64_t ai = 0, aq = 0, bi = 0, bq = 0, ci = 0, cq = 0, ei, eq;
    /* ring reads A, B, C (slots 1..3) before the write of S (slot 4); a lagged
     * operand older than the arm point is masked at operand selection */
    if (n - lag >= 0) {
        uint32_t w = est.ring[(n - lag) & RING_MASK];
        ai = word_i(w);
        aq = word_q(w);
    }
    if (n - win >= 0) {
        uint32_t w = est.ring[(n - win) & RING_MASK];
        bi = word_i(w);
        bq = word_q(w);
    }
    if (n - win - lag >= 0) {
        uint32_t w = est.ring[(n - win - lag) & RING_MASK];
        ci = word_i(w);
        cq = word_q(w);
    }
    est.ring[n & RING_MASK] = s_word;
    ei = est.fine ? bi : ci;
    eq = est.fine ? bq : cq;
    /* entering terms */
    est.acc_r = acc_wrap((load ? 0 : est.acc_r) + si * si);
    est.acc_r = acc_wrap(est.acc_r + sq * sq);
    est.acc_re = acc_wrap((load ? 0 : est.acc_re) + si * ai);
    est.acc_re = acc_wrap(est.acc_re + sq * aq);
    est.acc_im = acc_wrap((load ? 0 : est.acc_im) + sq * ai);
    est.acc_im = acc_wrap(est.acc_im - si * aq);
    /* leaving terms, only if their entering term was added */
    if (leave_r) {
        est.acc_r = acc_wrap(est.acc_r - ei * ei);
        est.acc_r = acc_wrap(est.acc_r - eq * eq);
    }
    if (leave) {
        est.acc_re = acc_wrap(est.acc_re - bi * ci);
        est.acc_re = acc_wrap(est.acc_re - bq * cq);
        est.acc_im = acc_wrap(est.acc_im - bq * ci);
        est.acc_im = acc_wrap(est.acc_im + bi * cq);
    }
    *ran_leave = leave;
}

/* The direct sums from the accepted samples: P over k = max(t0, n-W+1) .. n,
 * R over k = max(t0, n-WR+1) .. n. */
static void direct(int n, int64_t *p_re, int64_t *p_im, int64_t *r)
{
    const int lag = est.fine ? VSM_FINE_LAG : VSM_SHORT_LEN;
    const int win = est.fine ? VSM_FINE_WIN : VSM_SHORT_LEN;
    const int wr = est.fine ? VSM_WR_FINE : VSM_WR_COARSE;
    int k = n - wr + 1;
    int64_t sre = 0, sim = 0, sr = 0;
    if (k < est.t0)
        k = est.t0;
    for (; k <= n; k++) {
        int64_t a_i = est.hist_i[k & HIST_MASK];
        int64_t a_q = est.hist_q[k & HIST_MASK];
        int64_t b_i = 0, b_q = 0;
        sr += a_i * a_i + a_q * a_q;
        if (k < n - win + 1)
            continue;
        if (k - lag >= 0) {
            b_i = est.hist_i[(k - lag) & HIST_MASK];
            b_q = est.hist_q[(k - lag) & HIST_MASK];
        }
        sre += a_i * b_i + a_q * b_q;
        sim += a_q * b_i - a_i * b_q;
    }
    *p_re = sre;
    *p_im = sim;
    *r = sr;
}

/* thR = thK * R_scaled with three 11-bit chunks (slot table cycles 14..17). */
static int64_t thr_horner(int64_t thk, int64_t rsc)
{
    const int64_t chunk_mask = ((int64_t)1 << CHUNK_W) - 1;
    int64_t rc0 = rsc & chunk_mask;
    int64_t rc1 = (rsc >> CHUNK_W) & chunk_mask;
    int64_t rc2 = (rsc >> (2 * CHUNK_W)) & (((int64_t)1 << (VSM_RSC_W - 2 * CHUNK_W)) - 1);
    int64_t th = thk * rc2;
    th = vsm_wrapu(vsm_shl(th, CHUNK_W) + thk * rc1, THR_W);
    th = vsm_wrapu(vsm_shl(th, CHUNK_W) + thk * rc0, THR_W);
    return th;
}

static void put16(unsigned char *h, int at, int64_t v)
{
    h[at] = (unsigned char)(v & 0xFF);
    h[at + 1] = (unsigned char)((v >> 8) & 0xFF);
}

static void put32(unsigned char *h, int at, int64_t v)
{
    put16(h, at, v & 0xFFFF);
    put16(h, at + 2, (v >> 16) & 0xFFFF);
}

/* The header at freeze (specification, "Readout", header byte map). */
static void build_header(void)
{
    unsigned char *h = est.hdr;
    int first, k;
    unsigned char chk = 0;
    int64_t cfo24;
    est.n_cap = est.ran_count < VSM_DEPTH ? est.ran_count : VSM_DEPTH;
    first = est.f_idx - est.n_cap + 1;
    for (k = 0; k < VSM_HDR_LEN; k++)
        h[k] = 0;
    h[0] = VSM_FORMAT_ID;
    /* bit 2: an edge rejection since arm (a sticky flag; format 0x02) */
    h[1] = (unsigned char)((est.hdr_clip ? 1 : 0) | (est.hdr_overrun ? 2 : 0) | (est.edge ? 4 : 0) |
                           (est.n_cap < VSM_DEPTH ? 8 : 0));
    put16(h, 2, est.n_cap);
    put16(h, 4, (int64_t)(est.b - first));
    put16(h, 6, (int64_t)(est.p - first));
    put16(h, 8, est.thc);
    put16(h, 10, est.thf);
    put16(h, 12, est.thr_ang);
    cfo24 = vsm_wrapu(vsm_sext(est.cfo, VSM_CFO_W), 24);
    h[14] = (unsigned char)(cfo24 & 0xFF);
    h[15] = (unsigned char)((cfo24 >> 8) & 0xFF);
    h[16] = (unsigned char)((cfo24 >> 16) & 0xFF);
    put32(h, 17, vsm_wrapu(est.cmag, 32));
    put32(h, 21, vsm_wrapu(est.cr, 32));
    put32(h, 25, vsm_wrapu(est.fmag, 32));
    h[29] = (unsigned char)est.n_timeout;
    h[30] = (unsigned char)est.n_reject;
    h[31] = (unsigned char)est.n_edge;
    for (k = 0; k < VSM_HDR_LEN - 1; k++)
        chk ^= h[k];
    h[VSM_HDR_LEN - 1] = chk;
}

/* The offset estimate at the decision on E (specification, "Bit-true
 * arithmetic", Offset estimate). */
static void estimate(void)
{
    int thc_s = (int)vsm_sext(est.thc, VSM_ANG_W);
    int rot = (int)vsm_wrapu(-(int64_t)8 * thc_s, VSM_ANG_W);
    long long xr, yr, mag, yres;
    int zres, ang;
    vsm_cordic_rot(est.xf, est.yf, rot, &xr, &yr, &zres);
    xr = (long long)vsm_sext(xr, VSM_CIN_W);
    yr = (long long)vsm_sext(yr, VSM_CIN_W);
    vsm_cordic_vec(xr, yr, &mag, &yres, &ang);
    est.thr_ang = ang;
    est.cfo = (int)(8 * thc_s + (int)vsm_sext(ang, VSM_ANG_W));
    est.have_est = 1;
}

/* The detector on result(n) (specification, "Detection", States). */
static void detect(int n, est_rec_t *r, int64_t ps_re, int64_t ps_im)
{
    switch (est.state) {
    case VSM_ST_SEARCH:
        if (r->cmp) {
            est.state = VSM_ST_MAXSEARCH;
            est.p = n;
            est.n_x = n;
            est.cmag = r->mag;
            est.thc = r->ang;
            est.cr = r->rsc;
        }
        break;
    case VSM_ST_MAXSEARCH:
        if (!r->cmp) {
            r->events |= VSM_EV_DET_RISE;
            decide_restart(n, 1);
            est.state = VSM_ST_FINE;
            est.ws = est.p + VSM_FINE_CAND_START;
            est.e_idx = est.p + VSM_FINE_CAND_START + VSM_FINE_CAND_LEN - 1;
            est.nf = -1;
        } else {
            if (r->mag > est.cmag) {
                est.p = n;
                est.cmag = r->mag;
                est.thc = r->ang;
                est.cr = r->rsc;
            }
            if (n - est.n_x >= VSM_MAX_SEARCH) {
                r->events |= VSM_EV_TIMEOUT;
                if (est.n_timeout < CNT_MAX)
                    est.n_timeout++;
                decide_restart(n, 0);
                est.state = VSM_ST_SEARCH;
            }
        }
        break;
    case VSM_ST_FINE:
        if (n < est.ws || n > est.e_idx)
            break;
        if (est.nf < 0 || r->mag > est.fmag) {
            est.nf = n;
            est.fmag = r->mag;
            est.thf = r->ang;
            est.xf = ps_re;
            est.yf = ps_im;
            est.fcmp = r->cmp;
            est.fr = r->rsc;
        }
        if (n == est.e_idx) {
            /* A maximum on an edge of the window is the flank of a peak outside it;
             * inside, the fine maximum must pass the ratio and carry the short
             * section's energy. */
            if (est.nf == est.ws || est.nf == est.e_idx) {
                r->events |= VSM_EV_DET_FALL | VSM_EV_EDGE;
                if (est.n_edge < CNT_MAX)
                    est.n_edge++;
                est.edge = 1;
                decide_restart(n, 0);
                est.state = VSM_ST_SEARCH;
            } else if (est.fcmp && est.fr >= (est.cr >> 1)) {
                est.b = est.nf + 1;
                est.sym_idx = est.b + VSM_SYM_PERIOD;
                est.state = VSM_ST_ESTIMATE;
                estimate();
                r->events |= VSM_EV_CFO;
                est.f_idx = n + VSM_POST_EXTRA;
                est.state = VSM_ST_POST;
            } else {
                r->events |= VSM_EV_DET_FALL | VSM_EV_REJECT;
                if (est.n_reject < CNT_MAX)
                    est.n_reject++;
                decide_restart(n, 0);
                est.state = VSM_ST_SEARCH;
            }
        }
        break;
    default:
        break;
    }
}

int vsm_est_push(int i, int q)
{
    int n;
    int32_t si, sq;
    uint32_t word;
    est_rec_t *r;
    int running;
    ensure_init();
    n = est.next_idx++;
    si = (int32_t)vsm_sext(i, 12);
    sq = (int32_t)vsm_sext(q, 12);
    word = (((uint32_t)sq & 0xFFFu) << 12) | ((uint32_t)si & 0xFFFu);
    r = &est.rec[n & HIST_MASK];
    r->idx = n;
    r->events = 0;
    r->ran = 0;
    r->read = 0;
    r->fine = 0;
    r->p_re = r->p_im = r->r = 0;
    r->s_re = r->s_im = r->s_r = 0;
    r->mag = r->thr = r->rsc = 0;
    r->ang = r->cmp = 0;
    est.hist_i[n & HIST_MASK] = si;
    est.hist_q[n & HIST_MASK] = sq;
    if (si == -2048 || si == 2047 || sq == -2048 || sq == 2047) {
        r->events |= VSM_EV_CLIP;
        if (est.armed)
            est.clip = 1;
    }
    if (est.armed && n == est.sym_idx)
        r->events |= VSM_EV_SYM;
    running = est.state >= VSM_ST_SEARCH && est.state <= VSM_ST_POST;
    if (!running)
        return n;

    {
        int load = 0, leave = 0;
        int64_t d_re, d_im, d_r, ps_re, ps_im, rsc, thr_plain, thr;
        long long mag, yres;
        int ang;
        if (est.pend_valid && est.pend_t0 == n) {
            est.pend_valid = 0;
            est.t0 = n;
            est.fine = est.pend_fine;
            load = 1;
            r->events |= VSM_EV_RESTART;
        }
        r->ran = 1;
        r->events |= VSM_EV_RAN;
        r->fine = est.fine;
        est.ran_count++;
        slide(n, word, load, &leave);
        direct(n, &d_re, &d_im, &d_r);
        est.checks++;
        if (d_re != est.acc_re || d_im != est.acc_im || d_r != est.acc_r) {
            char msg[200];
            snprintf(msg, sizeof msg,
                     "sliding sums differ from the direct sums: sliding %lld %lld %lld, direct %lld %lld %lld",
                     (long long)est.acc_re, (long long)est.acc_im, (long long)est.acc_r, (long long)d_re,
                     (long long)d_im, (long long)d_r);
            est_fail(msg, n);
        }
        r->p_re = d_re;
        r->p_im = d_im;
        r->r = d_r;
        r->s_re = est.acc_re;
        r->s_im = est.acc_im;
        r->s_r = est.acc_r;
        if (est.fine) {
            ps_re = vsm_asr(est.acc_re, VSM_FINE_SHIFT);
            ps_im = vsm_asr(est.acc_im, VSM_FINE_SHIFT);
            rsc = est.acc_r >> VSM_FINE_SHIFT;
        } else {
            ps_re = est.acc_re;
            ps_im = est.acc_im;
            rsc = est.acc_r;
        }
        if (rsc < 0 || rsc >= ((int64_t)1 << VSM_RSC_W))
            est_fail("R_scaled out of its 31-bit range", n);
        if (vsm_sext(ps_re, VSM_CIN_W) != ps_re || vsm_sext(ps_im, VSM_CIN_W) != ps_im)
            est_fail("Ps does not fit the 32-bit CORDIC input", n);
        thr_plain = (int64_t)est.thk * rsc;
        thr = thr_horner(est.thk, rsc);
        if (thr != thr_plain || thr_plain >= ((int64_t)1 << THR_W))
            est_fail("the three-chunk threshold product differs from thK * R_scaled", n);
        vsm_cordic_vec(ps_re, ps_im, &mag, &yres, &ang);
        r->mag = mag;
        r->ang = ang;
        r->thr = thr;
        r->rsc = rsc;
        /* The compare is held off until the energy window has filled since the last
         * restart; the coarse shift holds the halving of K|P| > thK * R / 2. */
        r->cmp = (vsm_shl(mag, est.fine ? VSM_CMP_SHIFT_F : VSM_CMP_SHIFT_C) > thr) &&
                 (rsc >= VSM_R_MIN) && (n - est.t0 >= (est.fine ? VSM_WR_FINE : VSM_WR_COARSE));
        if (!est.hold && n > est.discard_until &&
            (est.state == VSM_ST_SEARCH || est.state == VSM_ST_MAXSEARCH || est.state == VSM_ST_FINE)) {
            r->read = 1;
            detect(n, r, ps_re, ps_im);
        }
    }
    if (est.armed && est.state == VSM_ST_POST && n == est.f_idx) {
        r->events |= VSM_EV_FREEZE;
        est.hdr_clip = est.clip;
        est.hdr_overrun = est.overrun;
        build_header();
        est.state = VSM_ST_FROZEN;
    }
    return n;
}

int vsm_est_events(int idx)
{
    est_rec_t *r = rec_of(idx);
    return r ? (int)r->events : 0;
}

int vsm_est_sums(int idx, long long *p_re, long long *p_im, long long *r_out)
{
    est_rec_t *r = rec_of(idx);
    if (!r || !r->ran) {
        if (p_re)
            *p_re = 0;
        if (p_im)
            *p_im = 0;
        if (r_out)
            *r_out = 0;
        return 0;
    }
    if (p_re)
        *p_re = r->p_re;
    if (p_im)
        *p_im = r->p_im;
    if (r_out)
        *r_out = r->r;
    return 1;
}

int vsm_est_sliding(int idx, long long *p_re, long long *p_im, long long *r_out)
{
    est_rec_t *r = rec_of(idx);
    if (!r || !r->ran)
        return 0;
    *p_re = r->s_re;
    *p_im = r->s_im;
    *r_out = r->s_r;
    return 1;
}

/* The fields are filled for every frame that ran (the values result(idx) carries
 * and its vectoring gives); the return is 1 only if the detector read the result:
 * SEARCH, MAXSEARCH and FINE up to E (in FINE also before ws, where the decision
 * ignores it), not results n+1, n+2 after a restarting decision, not after E. */
int vsm_est_result(int idx, long long *mag, int *ang, long long *thr, long long *rsc, int *cmp)
{
    est_rec_t *r = rec_of(idx);
    int ok = r && r->ran;
    if (mag)
        *mag = ok ? r->mag : 0;
    if (ang)
        *ang = ok ? r->ang : 0;
    if (thr)
        *thr = ok ? r->thr : 0;
    if (rsc)
        *rsc = ok ? r->rsc : 0;
    if (cmp)
        *cmp = ok ? r->cmp : 0;
    return ok && r->read;
}

int vsm_est_state(void)
{
    ensure_init();
    return est.state;
}

int vsm_est_cfo(void)
{
    return est.have_est ? est.cfo : 0;
}

int vsm_est_boundary(void)
{
    return est.have_est ? est.b : -1;
}

int vsm_est_peak(void)
{
    return est.p;
}

int vsm_est_last(void)
{
    return est.f_idx;
}

int vsm_est_nbytes(void)
{
    if (!est.init || est.state != VSM_ST_FROZEN)
        return 0;
    return VSM_HDR_LEN + 3 * est.n_cap;
}

int vsm_est_byte(int k)
{
    int first, s;
    uint32_t w;
    if (k < 0 || k >= vsm_est_nbytes())
        return 0;
    if (k < VSM_HDR_LEN)
        return est.hdr[k];
    k -= VSM_HDR_LEN;
    s = k / 3;
    first = est.f_idx - est.n_cap + 1;
    w = est.ring[(first + s) & RING_MASK];
    return (int)((w >> (8 * (k % 3))) & 0xFFu);
}

/* Internal fields for the self test and the dump tool. */
int vsm_est_fine_of(int idx)
{
    est_rec_t *r = rec_of(idx);
    return r ? r->fine : 0;
}

int vsm_est_counts(int *n_timeout, int *n_reject)
{
    *n_timeout = est.n_timeout;
    *n_reject = est.n_reject;
    return est.have_est;
}

int vsm_est_edge_count(void)
{
    return est.n_edge;
}

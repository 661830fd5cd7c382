/* fft_framer reference model: front-end pacing, the lookback ring, the window
 * list of a pulse and the derotated, transformed windows (fft_framer
 * specification, "Interface", "Windows, ring and buffers", "Framing" and
 * "Bit-true arithmetic"). */
#include <string.h>

#include "ffm.h"
#include "ffm_internal.h"

#define IDX_MOD 65536
#define STORE_LEN 1024
#define READY_D (FFM_N - 1)

typedef struct {
    int kind, index, inverse, start, phase, exponent, list, too_old;
    int yi[FFM_N], yq[FFM_N];
    int oi[FFM_N], oq[FFM_N];
    double sqnr;
} ffm_win_rec_t;

static struct {
    int clks_per_sample;
    int cp_len;
    int cp_backoff;
    /* ring */
    int ring_i[FFM_RING_DEPTH], ring_q[FFM_RING_DEPTH];
    int next_idx; /* index of the next accepted sample */
    int fill;
    /* window list */
    int active;
    int s0;
    int cfo;
    int ref_windows;
    int sym_count;
    int inverse;
    int list;
    int kind;
    long long index; /* true payload number, not wrapped */
    int windows;
} blk = {16, 128, 8, {0}, {0}, 0, 0, 0, 0, 0, 0, 0, 0, -1, 0, 0, 0};

static ffm_win_rec_t store[STORE_LEN];

static struct {
    int clks_per_sample;
    long long clock;
    long long last;
    int have_last;
} front = {16, 0, 0, 0};

void ffm_front_reset(int clks_per_sample)
{
    front.clks_per_sample = clks_per_sample;
    front.clock = 0;
    front.last = 0;
    front.have_last = 0;
}

int ffm_front_step(int strobe)
{
    int r = 0;
    if (strobe) {
        if (!front.have_last || front.clock - front.last >= front.clks_per_sample) {
            front.last = front.clock;
            front.have_last = 1;
            r = 1;
        } else {
            r = -1;
        }
    }
    front.clock++;
    return r;
}

int ffm_backoff(int cp_len, int cp_backoff)
{
    return cp_backoff < cp_len ? cp_backoff : cp_len;
}

/* Every window starts b = min(cp_backoff, cp_len) samples before its symbol (or copy of
 * element C): a late boundary estimate then still takes no sample of the next symbol. */
long long ffm_win_offset(int kind, long long index, int cp_len, int cp_backoff)
{
    long long b = ffm_backoff(cp_len, cp_backoff);
    if (kind == FFM_KIND_REF)
        return (index == 0 ? -2 * FFM_N : -FFM_N) - b;
    return (long long)cp_len + (index - 1) * (long long)(FFM_N + cp_len) - b;
}

int ffm_win_start(int s0, int kind, long long index, int cp_len, int cp_backoff)
{
    long long b = (long long)s0 - FFM_N - cp_len;
    long long st = (b + ffm_win_offset(kind, index, cp_len, cp_backoff)) % IDX_MOD;
    return (int)(st < 0 ? st + IDX_MOD : st);
}

int ffm_win_d(int wr_idx, int ws)
{
    int d = (wr_idx - ws) & (IDX_MOD - 1);
    return d >= IDX_MOD / 2 ? d - IDX_MOD : d;
}

int ffm_win_ready(int wr_idx, int ws)
{
    return ffm_win_d(wr_idx, ws) >= READY_D;
}

int ffm_win_present(int wr_idx, int fill, int ws)
{
    return fill >= ffm_win_d(wr_idx, ws) + 1;
}

int ffm_win_too_old(int wr_idx, int fill, int ws)
{
    return ffm_win_d(wr_idx, ws) > FFM_D_MAX || !ffm_win_present(wr_idx, fill, ws);
}

void ffm_blk_config(int clks_per_sample, int cp_len, int cp_backoff)
{
    blk.clks_per_sample = clks_per_sample;
    blk.cp_len = cp_len;
    blk.cp_backoff = cp_backoff;
    ffm_blk_reset();
}

void ffm_blk_reset(void)
{
    blk.next_idx = 0;
    blk.fill = 0;
    blk.active = 0;
    blk.list = -1;
    blk.windows = 0;
    ffm_front_reset(blk.clks_per_sample);
}

int ffm_blk_wr_idx(void)
{
    return (blk.next_idx - 1) & (IDX_MOD - 1);
}

int ffm_blk_fill(void)
{
    return blk.fill;
}

static int cur_start(void)
{
    return ffm_win_start(blk.s0, blk.kind, blk.index, blk.cp_len, blk.cp_backoff);
}

static void compute_window(void)
{
    ffm_win_rec_t *w = &store[blk.windows % STORE_LEN];
    long long o = ffm_win_offset(blk.kind, blk.index, blk.cp_len, blk.cp_backoff);
    int ws = cur_start(), wr = ffm_blk_wr_idx(), m;
    w->kind = blk.kind;
    w->index = (int)(blk.index & (IDX_MOD - 1));
    w->inverse = blk.inverse;
    w->start = ws;
    w->phase = ffm_phase(blk.cfo, o);
    w->list = blk.list;
    w->too_old = ffm_win_too_old(wr, blk.fill, ws);
    for (m = 0; m < FFM_N; m++) {
        int a = (ws + m) & (FFM_RING_DEPTH - 1);
        ffm_rotate(blk.ring_i[a], blk.ring_q[a], ffm_phase(blk.cfo, o + m), &w->yi[m], &w->yq[m]);
        ffm_fft_put(FFM_SLOT_BLK, m, w->yi[m], w->yq[m]);
    }
    w->exponent = ffm_fft_run(FFM_SLOT_BLK, blk.inverse);
    for (m = 0; m < FFM_N; m++)
        ffm_fft_get(FFM_SLOT_BLK, m, &w->oi[m], &w->oq[m]);
    w->sqnr = ffm_fft_sqnr(FFM_SLOT_BLK);
    blk.windows++;
}

static void advance(void)
{
    if (blk.kind == FFM_KIND_REF) {
        if (blk.index == 0) {
            blk.index = 1;
        } else {
            blk.kind = FFM_KIND_PAY;
            blk.index = 1;
        }
        return;
    }
    if (blk.sym_count != 0 && blk.index >= blk.sym_count) {
        blk.active = 0;
        return;
    }
    blk.index++;
}

static void try_compute(void)
{
    while (blk.active && ffm_win_ready(ffm_blk_wr_idx(), cur_start())) {
        compute_window();
        advance();
    }
}

void ffm_blk_sample(int i, int q)
{
    int a = blk.next_idx & (FFM_RING_DEPTH - 1);
    blk.ring_i[a] = i;
    blk.ring_q[a] = q;
    blk.next_idx = (blk.next_idx + 1) & (IDX_MOD - 1);
    if (blk.fill < FFM_RING_DEPTH)
        blk.fill++;
    try_compute();
}

int ffm_blk_pulse(int enable, int cfo, int cfo_valid, int ref_windows, int sym_count, int inverse)
{
    int r;
    if (!enable)
        return 0;
    r = blk.active ? 2 : 1;
    blk.active = 1;
    blk.s0 = ffm_blk_wr_idx();
    blk.cfo = cfo_valid ? cfo : 0;
    blk.ref_windows = ref_windows >= 2 ? 2 : ref_windows;
    blk.sym_count = sym_count & (IDX_MOD - 1);
    blk.inverse = inverse ? 1 : 0;
    blk.list++;
    if (blk.ref_windows == 2) {
        blk.kind = FFM_KIND_REF;
        blk.index = 0;
    } else if (blk.ref_windows == 1) {
        blk.kind = FFM_KIND_REF;
        blk.index = 1;
    } else {
        blk.kind = FFM_KIND_PAY;
        blk.index = 1;
    }
    try_compute();
    return r;
}

/* The list moves count payload windows on with nothing computed: the state the
 * block reaches when count x (512 + cp_len) more samples pass with every window
 * dropped. It is the same state but for the payload number only if that many
 * samples are a multiple of 2^16 (every index and ring address unchanged) and
 * cfo x that many samples a multiple of 2^25 (every phase unchanged); returns 0 and
 * does nothing otherwise, or when no payload window is pending. */
int ffm_blk_skip(long long count)
{
    long long samples = count * (long long)(FFM_N + blk.cp_len);
    long long turn = ((long long)blk.cfo * samples) % FFM_PH_MOD;
    if (!blk.active || blk.kind != FFM_KIND_PAY || count < 0 || samples % IDX_MOD != 0 ||
        turn != 0)
        return 0;
    if (blk.sym_count != 0 && blk.index + count > blk.sym_count)
        return 0;
    blk.index += count;
    return 1;
}

void ffm_blk_stop(void)
{
    blk.active = 0;
}

int ffm_blk_active(void)
{
    return blk.active;
}

int ffm_blk_windows(void)
{
    return blk.windows;
}

static ffm_win_rec_t *rec_of(int w)
{
    if (w < 0 || w >= blk.windows || w < blk.windows - STORE_LEN)
        return NULL;
    return &store[w % STORE_LEN];
}

int ffm_blk_win(int w, int *kind, int *index, int *inverse, int *start, int *phase, int *exp,
                int *list, int *too_old)
{
    ffm_win_rec_t *r = rec_of(w);
    if (!r)
        return 0;
    *kind = r->kind;
    *index = r->index;
    *inverse = r->inverse;
    *start = r->start;
    *phase = r->phase;
    *exp = r->exponent;
    *list = r->list;
    *too_old = r->too_old;
    return 1;
}

int ffm_blk_find(int list, int kind, int index)
{
    int w;
    for (w = blk.windows - 1; w >= 0 && w >= blk.windows - STORE_LEN; w--) {
        ffm_win_rec_t *r = &store[w % STORE_LEN];
        if (r->list == list && r->kind == kind && r->index == (index & (IDX_MOD - 1)))
            return w;
    }
    return -1;
}

void ffm_blk_bin(int w, int k, int *oi, int *oq)
{
    ffm_win_rec_t *r = rec_of(w);
    *oi = r ? r->oi[k & (FFM_N - 1)] : 0;
    *oq = r ? r->oq[k & (FFM_N - 1)] : 0;
}

void ffm_blk_loaded(int w, int n, int *yi, int *yq)
{
    ffm_win_rec_t *r = rec_of(w);
    *yi = r ? r->yi[n & (FFM_N - 1)] : 0;
    *yq = r ? r->yq[n & (FFM_N - 1)] : 0;
}

double ffm_blk_sqnr(int w)
{
    ffm_win_rec_t *r = rec_of(w);
    return r ? r->sqnr : -999.0;
}

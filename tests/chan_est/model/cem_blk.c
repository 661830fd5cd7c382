/* chan_est reference model: the whole block, clock by clock (chan_est specification,
 * "Schedule", "Windows, frames and errors" and "Bit-true arithmetic"): input and
 * output skid buffers, the advance, stages S0 .. S7, the RAM request register and the
 * macro, the sequencer's frame state and replay, the loader with its sweep and
 * divider timing, the pending, frame and estimate h of the SNR correction, the quality
 * sequence, events, flags and counts. */
#include <string.h>

#include "cem.h"

/* Loader states */
enum { LD_SWEEP, LD_IDLE, LD_ISSUE, LD_WAIT, LD_NORM, LD_DIV, LD_WRITE };
/* Frame states */
enum { F_NONE, F_REF0, F_EST, F_NOEST };

typedef struct {
    int valid;
    int i, q, bin, last, kind, index, exp;
} val_t;

/* One stream item in S1 .. S6 (and the output value it becomes). */
typedef struct {
    int valid;
    int op;
    int x_i, x_q;            /* the input value */
    int bin, last;
    int okind, oindex, oexp; /* output meta */
    int sh0, sh1, ec, fmin, unswept;
    /* filled when the RAM access executes (S1) */
    int o_i, o_q, mask;      /* output value */
    int act;                 /* an active bin of a two-copy estimate */
    long long sx, sn;        /* its quality terms */
} item_t;

typedef struct {
    int valid, i, q, bin, last, kind, index, exp, mask;
} out_t;

typedef struct {
    int valid, write, half, owner, addr;
    unsigned int wdata;
} req_t;

typedef struct {
    /* input stage */
    val_t in_head, in_skid;
    /* pipeline S1 .. S6, index 1 .. 6 */
    item_t st[7];
    req_t req;
    /* output stage */
    out_t out_head, out_skid;
    /* sequencer */
    int fstate, m_last, e0;
    int win_open, win_op;
    int win_okind, win_oindex, win_oexp, win_sh0, win_sh1, win_ec, win_fmin;
    int replay, replay_ptr;
    int est_pass;
    /* the sweep state an estimate reads: written in its opening clock, held until its
     * last bin is issued, so that the whole estimate sees one table */
    int win_sweeping, win_sweep_ptr;
    /* RAM */
    unsigned int copy[CEM_N];
    unsigned int tbl[CEM_N];
    /* loader */
    int ld_state, ld_a, ld_b, ld_bin, ld_zero;
    int ld_rd_granted, ld_sq_granted, ld_rsp_got, ld_sq_got;
    unsigned int ld_old;
    int ld_div_clk;
    int ld_rsp_valid;
    unsigned int ld_rsp_data;
    int sweep_ptr, count, fmin;
    /* multipliers M4, M5 as the loader sees them: operands (S4) and products (S5) */
    int m45_op_loader, m45_prod_loader;
    /* quality */
    long long sx, sn;
    int qn;
    long long fin_sx, fin_sn;
    int fin_n, fin_ec;
    int qcnt;
    /* frame offset: h of the latest pulse, of the latest reference window 0's opening,
     * and of the two-copy estimate in the sums (section "Frame offset") */
    int pending_h, frame_h, est_h;
    int est2_qual; /* a two-copy estimate open, up to the end of its quality sequence */
    int q_valid, q_sig, q_noise, q_snr, q_bins;
    /* events, flags, counts */
    int ev_noest, ev_single, ev_incomplete, ev_missing, ev_ldframe;
    int flags; /* CEM_FL_* */
    int cnt[CEM_NCNT];
    int busy;
    int in_ready; /* a flop: its skid entry empty, 0 in reset */
    long long clock;
} blk_t;

static blk_t S;
static long long cover[CEM_NCV];

static const char *const cover_names[CEM_NCV] = {
    "loader read waits for the stream", "loader write waits for the pass",
    "squares wait for a two-copy estimate", "estimate bin not yet swept", "replay",
    "two-copy estimate", "estimate from reference 1 alone", "reference 0 replaced",
    "adv low", "in_ready low", "value outside a window dropped", "clr with an event",
    "event on a saturated count", "zero entry loaded", "bin loaded again", "fmin lowered",
    "clear during a frame", "alignment shift of 16 or more", "SX <= 0", "SN = 0",
    "payload starts a frame without references", "payloads missing in a frame",
    "payload index wraps", "estimate component of 16000 or more", "estimate from an incomplete table",
    "SN_c clamped at 0", "pulse taken", "pulse ignored (enable low)", "pulse without offset",
    "pulse during a frame", "correction changes LG(SN)"};

long long cem_blk_cover(int k)
{
    return (k >= 0 && k < CEM_NCV) ? cover[k] : 0;
}

const char *cem_cover_name(int k)
{
    return (k >= 0 && k < CEM_NCV) ? cover_names[k] : "";
}

void cem_blk_cover_clear(void)
{
    memset(cover, 0, sizeof cover);
}

static int sat_add(int c, long long v)
{
    long long r = (long long)c + v;
    return r > CEM_CNT_MAX ? CEM_CNT_MAX : (int)r;
}

static int sext16(unsigned int v)
{
    int x = (int)(v & 0xFFFFu);
    return (x & 0x8000) ? x - 0x10000 : x;
}

void cem_blk_reset(void)
{
    /* the RAM keeps its contents: the copy half is always written before it is read and
     * the table is swept, so the model marks every word as unknown garbage */
    unsigned int copy[CEM_N], tbl[CEM_N];
    memcpy(copy, S.copy, sizeof copy);
    memcpy(tbl, S.tbl, sizeof tbl);
    memset(&S, 0, sizeof S);
    memcpy(S.copy, copy, sizeof copy);
    memcpy(S.tbl, tbl, sizeof tbl);
    S.ld_state = LD_SWEEP;
    S.sweep_ptr = 0;
    S.count = 0;
    S.fmin = CEM_FMIN_INIT;
    S.fstate = F_NONE;
}

/* Fill the model's RAM with arbitrary contents (the macro's random start). */
void cem_blk_scramble(unsigned int seed)
{
    cem_rng_t rng;
    int k;
    cem_rng_seed_state(&rng, seed);
    for (k = 0; k < CEM_N; k++) {
        S.copy[k] = (unsigned int)(cem_rng_next_state(&rng) >> 32);
        S.tbl[k] = (unsigned int)(cem_rng_next_state(&rng) >> 32);
    }
}

static int adv_now(void)
{
    return !S.out_skid.valid;
}

static int in_frame_now(void)
{
    return S.fstate == F_REF0 || S.est_pass;
}

/* The output value an item becomes, once its RAM access has executed (rdata). */
static void item_compute(item_t *it, unsigned int tbl_word, unsigned int copy_word)
{
    int qi = 0, qq = 0, f = 0, s = 0, code;
    int x0_i, x0_q, x1_i, x1_q, x0a_i, x0a_q, x1a_i, x1a_q, co_i, co_q, d_i, d_q;
    if (it->op == CEM_OP_PASS) {
        it->o_i = it->x_i;
        it->o_q = it->x_q;
        it->mask = 0;
        return;
    }
    code = cem_ent_code((int)tbl_word);
    it->mask = (code != CEM_ENT_ACTIVE) || it->unswept;
    if (!it->mask) {
        cem_ent_unpack((int)tbl_word, &qi, &qq, &f);
        s = f - it->fmin;
    }
    x0_i = sext16(copy_word);
    x0_q = sext16(copy_word >> 16);
    x1_i = it->x_i;
    x1_q = it->x_q;
    if (it->op == CEM_OP_EST2) {
        x0a_i = cem_nrm(x0_i, it->sh0);
        x0a_q = cem_nrm(x0_q, it->sh0);
        x1a_i = cem_nrm(x1_i, it->sh1);
        x1a_q = cem_nrm(x1_q, it->sh1);
    } else if (it->op == CEM_OP_EST1) {
        x0a_i = x1a_i = x1_i;
        x0a_q = x1a_q = x1_q;
    } else { /* EST1R */
        x0a_i = x1a_i = x0_i;
        x0a_q = x1a_q = x0_q;
    }
    co_i = x0a_i + x1a_i;
    co_q = x0a_q + x1a_q;
    d_i = x1a_i - x0a_i;
    d_q = x1a_q - x0a_q;
    cem_hest(co_i, co_q, qi, qq, s, &it->o_i, &it->o_q);
    if (it->o_i >= 16000 || it->o_i <= -16000 || it->o_q >= 16000 || it->o_q <= -16000)
        cover[CEM_CV_H_BIG]++;
    it->act = it->op == CEM_OP_EST2 && !it->mask;
    it->sx = (long long)x1a_i * x0a_i + (long long)x1a_q * x0a_q;
    it->sn = (long long)d_i * d_i + (long long)d_q * d_q;
}

/* One clock: the inputs of the current clock; afterwards the registers hold the next
 * clock's values. */
void cem_blk_step(int in_valid, int in_i, int in_q, int in_bin, int in_last, int in_kind, int in_index,
                  int in_exp, int ref_windows, int ld_valid, int ld_clear, int ld_bin, int ld_i,
                  int ld_q, int out_ready, int clr, int sym_start, int cfo, int cfo_valid,
                  int enable)
{
    blk_t N = S;
    const int adv = adv_now();
    const int head_taken = S.out_head.valid && out_ready;
    const int nref = (ref_windows & 3) == 3 ? 2 : (ref_windows & 3);
    /* a clear taken in this clock: the sweep state after the clock is (sweeping, 0) */
    const int clear_take = S.ld_state == LD_IDLE && ld_valid && ld_clear;
    const int sweeping_after = S.ld_state == LD_SWEEP || clear_take;
    const int sweep_ptr_after = clear_take ? 0 : S.sweep_ptr;
    int s0_taken = 0;
    int ref0_open = 0;        /* a reference window 0 opens in this clock */
    item_t issue;             /* the item entering S1 this clock */
    int stream_req = 0;
    req_t sreq;
    int rd_pending, wr_pending, sq_pending;
    int rd_grant = 0, wr_grant = 0, sq_grant = 0;
    int k;
    memset(&issue, 0, sizeof issue);
    memset(&sreq, 0, sizeof sreq);
    N.ev_noest = N.ev_single = N.ev_incomplete = N.ev_missing = N.ev_ldframe = 0;

    /* ---------------------------------------------------------------- S0: sequencer */
    if (adv) {
        if (S.replay) {
            issue.valid = 1;
            issue.op = CEM_OP_EST1R;
            issue.bin = S.replay_ptr;
            issue.last = S.replay_ptr == CEM_N - 1;
            issue.okind = CEM_KIND_EST;
            issue.oindex = S.win_oindex;
            issue.oexp = S.win_oexp;
            issue.fmin = S.win_fmin;
            issue.ec = S.win_ec;
            issue.unswept = S.win_sweeping && issue.bin >= S.win_sweep_ptr;
            stream_req = 1;
            sreq.valid = 1;
            sreq.write = 0;
            sreq.addr = issue.bin;
            N.replay_ptr = S.replay_ptr + 1;
            if (S.replay_ptr == CEM_N - 1) {
                N.replay = 0;
                N.est_pass = 0;
            }
        } else if (S.in_head.valid) {
            const val_t *v = &S.in_head;
            int op = CEM_OP_NONE;
            int start_replay = 0;
            if (!S.win_open) {
                if (v->bin == 0) {
                    /* an opening */
                    const int complete = S.count == CEM_N;
                    const int fmin = S.fmin;
                    if (v->kind == 0 && v->index == 0) {
                        op = CEM_OP_STORE;
                        N.e0 = v->exp;
                        /* the pending h standing in this clock: a pulse in this clock
                         * counts for the next opening */
                        N.frame_h = S.pending_h;
                        ref0_open = 1;
                        if (S.fstate == F_REF0) {
                            N.ev_missing = 1;
                            cover[CEM_CV_REF0_AGAIN]++;
                        }
                        N.fstate = F_REF0;
                    } else if (v->kind == 0) {
                        const int two = S.fstate == F_REF0;
                        const int ec = two ? (S.e0 > v->exp ? S.e0 : v->exp) : v->exp;
                        op = two ? CEM_OP_EST2 : CEM_OP_EST1;
                        N.win_sh0 = two ? ec - S.e0 : 0;
                        N.win_sh1 = two ? ec - v->exp : 0;
                        N.win_ec = ec;
                        N.win_fmin = fmin;
                        N.win_okind = CEM_KIND_EST;
                        N.win_oindex = (two ? 2 : 1) | (complete ? 0 : 4);
                        N.win_oexp = ec + 1 - fmin;
                        N.ev_incomplete = !complete;
                        cover[two ? CEM_CV_EST2 : CEM_CV_EST1]++;
                        if (!complete)
                            cover[CEM_CV_INCOMPLETE]++;
                        if (two && (N.win_sh0 >= 16 || N.win_sh1 >= 16))
                            cover[CEM_CV_SHIFT_BIG]++;
                        if (!two) {
                            N.ev_single = 1;
                            if (nref == 2)
                                N.ev_missing = 1;
                        }
                        N.fstate = F_EST;
                        N.m_last = 0;
                        N.est_pass = 1;
                        if (two)
                            N.est2_qual = 1;
                        N.win_sweeping = sweeping_after;
                        N.win_sweep_ptr = sweep_ptr_after;
                    } else {
                        const int n = v->index & 0xFFFF;
                        const int delta = (n - S.m_last) & 0xFFFF;
                        const int cont = delta >= 1 && delta < CEM_NEW_FRAME_DELTA;
                        op = CEM_OP_PASS;
                        N.win_okind = CEM_KIND_PAY;
                        if (S.fstate == F_REF0) {
                            start_replay = 1;
                            N.win_sweeping = sweeping_after;
                            N.win_sweep_ptr = sweep_ptr_after;
                            N.win_ec = S.e0;
                            N.win_fmin = fmin;
                            N.win_oindex = 1 | (complete ? 0 : 4);
                            N.win_oexp = S.e0 + 1 - fmin;
                            N.ev_single = 1;
                            N.ev_missing = ((n - 1) & 0xFFFF) + 1;
                            N.ev_incomplete = !complete;
                            N.fstate = F_EST;
                            cover[CEM_CV_REPLAY]++;
                            if (!complete)
                                cover[CEM_CV_INCOMPLETE]++;
                        } else if (S.fstate == F_EST && cont) {
                            N.ev_missing = delta - 1;
                            N.fstate = F_EST;
                        } else if ((S.fstate == F_EST || S.fstate == F_NOEST) && !cont) {
                            N.ev_noest = 1;
                            N.ev_missing = nref + ((n - 1) & 0xFFFF);
                            N.fstate = F_NOEST;
                            cover[CEM_CV_NEW_FRAME]++;
                        } else if (S.fstate == F_NOEST) {
                            N.ev_noest = 1;
                            N.ev_missing = delta - 1;
                            N.fstate = F_NOEST;
                        } else { /* F_NONE */
                            N.ev_noest = 1;
                            N.fstate = F_NOEST;
                        }
                        if ((S.fstate == F_EST || S.fstate == F_NOEST) && cont) {
                            if (delta > 1)
                                cover[CEM_CV_PAY_GAP]++;
                            if (n < S.m_last)
                                cover[CEM_CV_INDEX_WRAP]++;
                        }
                        N.m_last = n;
                    }
                    N.win_open = 1;
                    N.win_op = op;
                    if (start_replay) {
                        N.replay = 1;
                        N.replay_ptr = 1;
                        N.est_pass = 1;
                        issue.valid = 1;
                        issue.op = CEM_OP_EST1R;
                        issue.bin = 0;
                        issue.last = 0;
                        issue.okind = CEM_KIND_EST;
                        issue.oindex = N.win_oindex;
                        issue.oexp = N.win_oexp;
                        issue.fmin = N.win_fmin;
                        issue.ec = N.win_ec;
                        issue.unswept = N.win_sweeping && 0 >= N.win_sweep_ptr;
                        stream_req = 1;
                        sreq.valid = 1;
                        sreq.addr = 0;
                    }
                } else {
                    op = CEM_OP_NONE; /* outside a window: taken and dropped */
                    cover[CEM_CV_NONE]++;
                }
            } else {
                op = S.win_op;
            }
            if (!start_replay) {
                /* the value is taken with op */
                const int wop = op;
                const int opened = !S.win_open && v->bin == 0;
                s0_taken = 1;
                if (wop != CEM_OP_NONE) {
                    const blk_t *w = opened ? &N : &S; /* window fields of this clock */
                    issue.valid = 1;
                    issue.op = wop;
                    issue.x_i = v->i;
                    issue.x_q = v->q;
                    issue.bin = v->bin;
                    issue.last = v->last;
                    if (wop == CEM_OP_PASS) {
                        issue.okind = CEM_KIND_PAY;
                        issue.oindex = v->index;
                        issue.oexp = v->exp;
                    } else {
                        issue.okind = CEM_KIND_EST;
                        issue.oindex = w->win_oindex;
                        issue.oexp = w->win_oexp;
                        issue.sh0 = w->win_sh0;
                        issue.sh1 = w->win_sh1;
                        issue.ec = w->win_ec;
                        issue.fmin = w->win_fmin;
                        issue.unswept = w->win_sweeping && v->bin >= w->win_sweep_ptr;
                        if (issue.unswept)
                            cover[CEM_CV_UNSWEPT]++;
                    }
                    if (wop == CEM_OP_STORE) {
                        stream_req = 1;
                        sreq.valid = 1;
                        sreq.write = 1;
                        sreq.half = CEM_HALF_COPY;
                        sreq.addr = v->bin;
                        sreq.wdata = ((unsigned int)(v->q & 0xFFFF) << 16) | (unsigned int)(v->i & 0xFFFF);
                    } else if (wop == CEM_OP_EST2 || wop == CEM_OP_EST1) {
                        stream_req = 1;
                        sreq.valid = 1;
                        sreq.addr = v->bin;
                    }
                    if (v->last) {
                        N.win_open = 0;
                        if (wop == CEM_OP_EST2 || wop == CEM_OP_EST1)
                            N.est_pass = 0;
                    }
                }
            }
        }
    }

    /* ---------------------------------------------------------------- loader requests */
    rd_pending = S.ld_state == LD_ISSUE && !S.ld_rd_granted;
    sq_pending = S.ld_state == LD_ISSUE && !S.ld_zero && !S.ld_sq_granted;
    wr_pending = S.ld_state == LD_SWEEP || S.ld_state == LD_WRITE;
    if (adv && !stream_req) {
        if (rd_pending)
            rd_grant = 1;
        else if (wr_pending && !S.est_pass)
            wr_grant = 1;
        else if (wr_pending)
            cover[CEM_CV_LD_WR_PASS]++;
    }
    if (adv && stream_req && rd_pending)
        cover[CEM_CV_LD_RD_WAIT]++;
    if (adv && sq_pending && !(S.st[3].valid && S.st[3].op == CEM_OP_EST2))
        sq_grant = 1;
    else if (adv && sq_pending)
        cover[CEM_CV_SQ_WAIT]++;
    if (!adv)
        cover[CEM_CV_ADV_LOW]++;
    if (!S.in_ready)
        cover[CEM_CV_IN_FULL]++;

    /* ---------------------------------------------------------------- RAM execution */
    N.ld_rsp_valid = 0;
    if (adv && S.req.valid) {
        const req_t *r = &S.req;
        if (r->write) {
            if (r->half == CEM_HALF_COPY)
                N.copy[r->addr] = r->wdata;
            else
                N.tbl[r->addr] = r->wdata;
        } else if (r->owner == CEM_OWNER_LOADER) {
            N.ld_rsp_valid = 1;
            N.ld_rsp_data = S.tbl[r->addr];
        }
    }
    /* the request register */
    if (adv) {
        memset(&N.req, 0, sizeof N.req);
        if (stream_req) {
            N.req = sreq;
            N.req.owner = CEM_OWNER_STREAM;
        } else if (rd_grant) {
            N.req.valid = 1;
            N.req.owner = CEM_OWNER_LOADER;
            N.req.addr = S.ld_bin;
        } else if (wr_grant) {
            N.req.valid = 1;
            N.req.write = 1;
            N.req.half = CEM_HALF_TABLE;
            N.req.owner = CEM_OWNER_LOADER;
            if (S.ld_state == LD_SWEEP) {
                N.req.addr = S.sweep_ptr;
                N.req.wdata = (unsigned int)cem_ent_pack(0, 0, CEM_RF_UNLOADED);
            } else {
                int qi, qq, f;
                N.req.addr = S.ld_bin;
                N.req.wdata = (unsigned int)(S.ld_zero ? cem_ent_pack(0, 0, 0)
                                                       : cem_recip(S.ld_a, S.ld_b, &qi, &qq, &f));
            }
        }
    }

    /* ---------------------------------------------------------------- stages S1 .. S6 */
    if (adv) {
        /* S6 into the output stage */
        const item_t *it6 = &S.st[6];
        const int produce = it6->valid && it6->op != CEM_OP_STORE && it6->op != CEM_OP_NONE;
        out_t v;
        memset(&v, 0, sizeof v);
        if (produce) {
            v.valid = 1;
            v.i = it6->o_i;
            v.q = it6->o_q;
            v.bin = it6->bin;
            v.last = it6->last;
            v.kind = it6->okind;
            v.index = it6->oindex;
            v.exp = it6->oexp;
            v.mask = it6->op == CEM_OP_PASS ? 0 : it6->mask;
        }
        if (!S.out_head.valid || head_taken) {
            N.out_head = v;
            memset(&N.out_skid, 0, sizeof N.out_skid);
        } else {
            N.out_skid = v;
        }
        /* quality sums: the item in S5 */
        {
            const item_t *it5 = &S.st[5];
            if (it5->valid && it5->op == CEM_OP_EST2) {
                long long sx = it5->bin == 0 ? 0 : S.sx;
                long long sn = it5->bin == 0 ? 0 : S.sn;
                int n = it5->bin == 0 ? 0 : S.qn;
                /* the estimate's h: the frame h, taken as its first bin enters the sums
                 * and held through its quality sequence */
                if (it5->bin == 0)
                    N.est_h = S.frame_h;
                if (it5->act) {
                    sx += it5->sx;
                    sn += it5->sn;
                    n++;
                }
                N.sx = sx;
                N.sn = sn;
                N.qn = n;
                if (it5->last) {
                    N.fin_sx = sx;
                    N.fin_sn = sn;
                    N.fin_n = n;
                    N.fin_ec = it5->ec;
                }
            }
        }
        for (k = 6; k >= 2; k--)
            N.st[k] = S.st[k - 1];
        /* S1 to S2: the access of S1's item executes now */
        if (S.st[1].valid && S.st[1].op != CEM_OP_STORE)
            item_compute(&N.st[2], S.tbl[S.st[1].bin], S.copy[S.st[1].bin]);
        if (S.st[1].valid && S.st[1].op == CEM_OP_STORE)
            N.st[2].valid = 0; /* consumed: counts in S1 only */
        N.st[1] = issue;
        /* the loader's squares through M4, M5 */
        N.m45_prod_loader = S.m45_op_loader;
        N.m45_op_loader = sq_grant;
    } else if (head_taken) {
        N.out_head = S.out_skid;
        memset(&N.out_skid, 0, sizeof N.out_skid);
    }

    /* ---------------------------------------------------------------- quality sequence */
    if (S.qcnt > 0) {
        N.qcnt = S.qcnt + 1;
        if (S.qcnt == CEM_Q_LAT - 1) {
            const long long snc = cem_sn_corr(S.fin_sx, S.fin_sn, S.est_h);
            cem_qual_levels(S.fin_sx, S.fin_sn, S.fin_n, S.fin_ec, S.est_h, &N.q_sig, &N.q_noise,
                            &N.q_snr);
            if (S.fin_sx <= 0)
                cover[CEM_CV_SX_NONPOS]++;
            if (snc == 0)
                cover[CEM_CV_SN_ZERO]++;
            if (S.fin_sn > 0 && snc == 0)
                cover[CEM_CV_SNC_CLAMP]++;
            if ((snc > 0 && cem_lg(snc) != cem_lg(S.fin_sn)) || (snc == 0 && S.fin_sn > 0))
                cover[CEM_CV_CORR]++;
            N.est2_qual = 0;
            N.q_bins = S.fin_n;
            N.q_valid = 1;
            N.qcnt = 0;
        }
    }
    if (!(S.qcnt == CEM_Q_LAT - 1))
        N.q_valid = 0;
    if (adv && S.st[5].valid && S.st[5].op == CEM_OP_EST2 && S.st[5].last)
        N.qcnt = 1;

    /* ---------------------------------------------------------------- frame offset */
    if (sym_start && enable) {
        N.pending_h = cem_corr_h(cfo, cfo_valid);
        cover[CEM_CV_PULSE]++;
        if (!cfo_valid)
            cover[CEM_CV_PULSE_NOCFO]++;
        if (ref0_open || S.fstate == F_REF0 || S.est2_qual)
            cover[CEM_CV_PULSE_IN_FRAME]++;
    } else if (sym_start) {
        cover[CEM_CV_PULSE_IGNORED]++;
    }

    /* ---------------------------------------------------------------- input stage */
    {
        const int accept = in_valid && S.in_ready;
        val_t inc;
        inc.valid = 1;
        inc.i = in_i;
        inc.q = in_q;
        inc.bin = in_bin;
        inc.last = in_last;
        inc.kind = in_kind;
        inc.index = in_index;
        inc.exp = in_exp;
        if (S.in_head.valid && !s0_taken) {
            if (accept)
                N.in_skid = inc;
        } else if (S.in_skid.valid) {
            N.in_head = S.in_skid;
            memset(&N.in_skid, 0, sizeof N.in_skid);
        } else if (accept) {
            N.in_head = inc;
        } else {
            memset(&N.in_head, 0, sizeof N.in_head);
        }
        N.in_ready = !N.in_skid.valid;
    }

    /* ---------------------------------------------------------------- loader */
    if (S.ld_state == LD_ISSUE || S.ld_state == LD_WAIT) {
        if (S.ld_rsp_valid && !S.ld_rsp_got) {
            N.ld_rsp_got = 1;
            N.ld_old = S.ld_rsp_data;
        }
        if (!S.ld_zero && S.m45_prod_loader && !S.ld_sq_got)
            N.ld_sq_got = 1;
    }
    switch (S.ld_state) {
    case LD_SWEEP:
        if (wr_grant) {
            N.sweep_ptr = S.sweep_ptr + 1;
            if (S.sweep_ptr == CEM_N - 1)
                N.ld_state = LD_IDLE;
        }
        break;
    case LD_IDLE:
        if (ld_valid) {
            if (in_frame_now())
                N.ev_ldframe = 1;
            if (ld_clear && in_frame_now())
                cover[CEM_CV_CLEAR_FRAME]++;
            if (ld_clear) {
                N.count = 0;
                N.fmin = CEM_FMIN_INIT;
                N.sweep_ptr = 0;
                N.ld_state = LD_SWEEP;
            } else {
                N.ld_a = ld_i;
                N.ld_b = ld_q;
                N.ld_bin = ld_bin & (CEM_N - 1);
                N.ld_zero = ld_i == 0 && ld_q == 0;
                N.ld_rd_granted = 0;
                N.ld_sq_granted = 0;
                N.ld_rsp_got = 0;
                N.ld_sq_got = 0;
                N.ld_state = LD_ISSUE;
            }
        }
        break;
    case LD_ISSUE:
        if (rd_grant)
            N.ld_rd_granted = 1;
        if (sq_grant)
            N.ld_sq_granted = 1;
        if (N.ld_rd_granted && (S.ld_zero || N.ld_sq_granted))
            N.ld_state = LD_WAIT;
        break;
    case LD_WAIT:
        if (N.ld_rsp_got && (S.ld_zero || N.ld_sq_got))
            N.ld_state = S.ld_zero ? LD_WRITE : LD_NORM;
        break;
    case LD_NORM:
        N.ld_div_clk = 1;
        N.ld_state = LD_DIV;
        break;
    case LD_DIV:
        N.ld_div_clk = S.ld_div_clk + 1;
        if (N.ld_div_clk == CEM_DIV_CLKS)
            N.ld_state = LD_WRITE;
        break;
    case LD_WRITE:
        if (wr_grant) {
            int qi, qq, f;
            if (cem_ent_code((int)S.ld_old) == CEM_ENT_UNLOADED)
                N.count = S.count + 1;
            else
                cover[CEM_CV_RELOAD]++;
            if (S.ld_zero)
                cover[CEM_CV_ZERO_ENTRY]++;
            if (!S.ld_zero) {
                cem_recip(S.ld_a, S.ld_b, &qi, &qq, &f);
                if (f < S.fmin) {
                    N.fmin = f;
                    if (S.fmin != CEM_FMIN_INIT)
                        cover[CEM_CV_FMIN_DOWN]++;
                }
            }
            N.ld_state = LD_IDLE;
        }
        break;
    default:
        break;
    }

    /* ---------------------------------------------------------------- flags and counts */
    {
        int ev[CEM_NCNT];
        ev[CEM_CNT_NOEST] = S.ev_noest;
        ev[CEM_CNT_SINGLE] = S.ev_single;
        ev[CEM_CNT_INCOMPLETE] = S.ev_incomplete;
        ev[CEM_CNT_LDFRAME] = S.ev_ldframe;
        ev[CEM_CNT_MISSING] = S.ev_missing;
        if (clr) {
            N.flags = 0;
            for (k = 0; k < CEM_NCNT; k++) {
                if (ev[k] > 0)
                    cover[CEM_CV_CLR_EVENT]++;
                N.cnt[k] = 0;
            }
        }
        for (k = 0; k < CEM_NCNT; k++)
            if (ev[k] > 0) {
                if (!clr && S.cnt[k] == CEM_CNT_MAX)
                    cover[CEM_CV_SAT]++;
                N.flags |= 1 << k;
                N.cnt[k] = sat_add(N.cnt[k], ev[k]);
            }
    }

    /* ---------------------------------------------------------------- busy */
    {
        int any = S.in_head.valid || S.in_skid.valid || S.out_head.valid || S.out_skid.valid || S.replay;
        for (k = 1; k <= 6; k++)
            if (S.st[k].valid && (k == 1 || S.st[k].op != CEM_OP_STORE))
                any = 1;
        N.busy = any;
    }
    N.clock = S.clock + 1;
    S = N;
}

/* ---------------------------------------------------------------- outputs */
void cem_blk_out(int *valid, int *i, int *q, int *bin, int *last, int *kind, int *index, int *exp,
                 int *mask)
{
    *valid = S.out_head.valid;
    *i = S.out_head.i;
    *q = S.out_head.q;
    *bin = S.out_head.bin;
    *last = S.out_head.last;
    *kind = S.out_head.kind;
    *index = S.out_head.index;
    *exp = S.out_head.exp;
    *mask = S.out_head.mask;
}

void cem_blk_ctl(int *in_ready, int *ld_ready, int *tbl_complete, int *tbl_count, int *busy)
{
    *in_ready = S.in_ready;
    *ld_ready = S.ld_state == LD_IDLE;
    *tbl_complete = S.count == CEM_N;
    *tbl_count = S.count;
    *busy = S.busy;
}

void cem_blk_q(int *valid, int *sig, int *noise, int *snr, int *bins)
{
    *valid = S.q_valid;
    *sig = S.q_sig;
    *noise = S.q_noise;
    *snr = S.q_snr;
    *bins = S.q_bins;
}

int cem_blk_flags(void)
{
    return S.flags;
}

int cem_blk_events(void)
{
    return (S.ev_noest ? 1 << CEM_CNT_NOEST : 0) | (S.ev_single ? 1 << CEM_CNT_SINGLE : 0) |
           (S.ev_incomplete ? 1 << CEM_CNT_INCOMPLETE : 0) | (S.ev_ldframe ? 1 << CEM_CNT_LDFRAME : 0) |
           (S.ev_missing > 0 ? 1 << CEM_CNT_MISSING : 0);
}

int cem_blk_count(int which)
{
    return (which >= 0 && which < CEM_NCNT) ? S.cnt[which] : 0;
}

/* Introspection for the benches */
int cem_blk_entry(int bin)
{
    return (int)S.tbl[bin & (CEM_N - 1)];
}

int cem_blk_fmin(void)
{
    return S.fmin;
}

int cem_blk_frame_state(void)
{
    return S.fstate;
}

int cem_blk_ld_state(void)
{
    return S.ld_state;
}

void cem_blk_sweep(int *sweeping, int *ptr)
{
    *sweeping = S.ld_state == LD_SWEEP;
    *ptr = S.sweep_ptr;
}

int cem_blk_est_pass(void)
{
    return S.est_pass;
}

int cem_blk_replay(void)
{
    return S.replay;
}

void cem_blk_sums(long long *sx, long long *sn, int *n, int *ec)
{
    *sx = S.fin_sx;
    *sn = S.fin_sn;
    *n = S.fin_n;
    *ec = S.fin_ec;
}

int cem_blk_pending_h(void)
{
    return S.pending_h;
}

int cem_blk_frame_h(void)
{
    return S.frame_h;
}

int cem_blk_est_h(void)
{
    return S.est_h;
}

long long cem_blk_clock(void)
{
    return S.clock;
}

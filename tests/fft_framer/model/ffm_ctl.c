/* fft_framer reference model, clock by clock (fft_framer specification, "Interface",
 * "Units and ports", "Schedule", "Framing"): pacing, ring writes, the framer with the
 * abandon rule, the loader's reads, the derotator's latency, the engine's buffer phases
 * and unload, the output stage's flags and counts. Values are not computed here: a window
 * is named by list, kind and index, its bins come from the block model (ffm_blk.c). */
#include <string.h>

#include "ffm.h"

#define IDX_MOD 65536
#define READY_D (FFM_N - 1)
#define LD_FIFO 4
#define OUT_FIFO 4
#define XFORM_LAST 4660 /* T_0 + 4,660: the transform's last clock */
#define CNT_MAX 255

enum { ST_IDLE = FFM_ST_IDLE, ST_WAIT = FFM_ST_WAIT, ST_LOAD = FFM_ST_LOAD, ST_SETTLE = FFM_ST_SETTLE };

typedef struct {
    int valid;
    int list, kind, index, inverse; /* index as on the port: 16 bits */
    long long true_index;
    int start, phase, cfo;
} win_t;

typedef struct {
    int valid;
    win_t w;
    int m;   /* sample or bin number in the window */
    int buf; /* engine buffer of an unload value */
} item_t;

/* The transform engine's control (section "Schedule", buffer phases and unload): two
 * buffers, the load, transform and unload pointers, the unload FIFO and its reads. */
typedef struct {
    long long clock;
    int errors;
    int ph[2];
    win_t buf_w[2];
    long long t0[2];
    int reads[2], taken[2];
    int lp, xp, up;
    int fifo_count;
    item_t fifo[OUT_FIFO + 4];
    item_t rd_hist[3]; /* unload reads formed 1 .. 3 clocks ago: rd_hist[j] j + 1 ago */
    int loads;         /* windows whose first value was taken, for the unit's names */
} eng_t;

/* What the engine does in one clock, from its state and the clock's inputs. */
typedef struct {
    int take;           /* the head of the unload FIFO is taken */
    item_t head;
    int rd_form;        /* an unload read is formed */
    int bufs;           /* buffers in FULL, XFORM or DONE */
    int u_unloading;    /* the buffer in UNLOAD, or -1 */
    int last_taken_buf; /* the buffer whose bin 511 is taken, or -1 */
    int first_read;     /* the read formed is a first unload read */
} eng_comb_t;

static void eng_reset(eng_t *e)
{
    memset(e, 0, sizeof(*e));
}

static void eng_comb(const eng_t *e, int abandon, int fout_ready, eng_comb_t *c)
{
    int b, inflight, can_read;
    memset(c, 0, sizeof(*c));
    c->u_unloading = -1;
    c->last_taken_buf = -1;
    c->head = e->fifo[0];
    c->take = e->fifo_count > 0 && fout_ready;
    for (b = 0; b < 2; b++) {
        if (e->ph[b] == FFM_PH_UNLOAD)
            c->u_unloading = b;
        if (e->ph[b] == FFM_PH_FULL || e->ph[b] == FFM_PH_XFORM || e->ph[b] == FFM_PH_DONE)
            c->bufs++;
    }
    if (c->take && c->head.m == FFM_N - 1)
        c->last_taken_buf = c->head.buf;
    inflight = e->rd_hist[0].valid + e->rd_hist[1].valid + e->rd_hist[2].valid;
    can_read = (e->ph[e->up] == FFM_PH_UNLOAD || (e->ph[e->up] == FFM_PH_DONE && !abandon)) &&
               e->reads[e->up] < FFM_N;
    if (can_read && e->fifo_count + inflight + 1 <= OUT_FIFO + c->take) {
        c->rd_form = 1;
        c->first_read = e->ph[e->up] == FFM_PH_DONE;
    }
}

static void eng_update(eng_t *e, const item_t *ld, int abandon, const eng_comb_t *c)
{
    int nph[2] = {e->ph[0], e->ph[1]};
    int nlp = e->lp, nxp = e->xp, nup = e->up;
    int xform_running = e->ph[0] == FFM_PH_XFORM || e->ph[1] == FFM_PH_XFORM;
    int b;
    /* unload FIFO; a read formed in clock c is on fout_o from c + 4 */
    if (c->take) {
        e->taken[c->head.buf]++;
        if (e->ph[c->head.buf] != FFM_PH_UNLOAD || c->head.buf != e->up)
            e->errors++;
        memmove(&e->fifo[0], &e->fifo[1], sizeof(item_t) * (OUT_FIFO + 3));
        e->fifo_count--;
    }
    if (e->rd_hist[2].valid) {
        if (e->fifo_count >= OUT_FIFO)
            e->errors++;
        e->fifo[e->fifo_count++] = e->rd_hist[2];
    }
    e->rd_hist[2] = e->rd_hist[1];
    e->rd_hist[1] = e->rd_hist[0];
    e->rd_hist[0].valid = 0;
    if (c->rd_form) {
        e->rd_hist[0].valid = 1;
        e->rd_hist[0].w = e->buf_w[e->up];
        e->rd_hist[0].m = e->reads[e->up]; /* bin k, read at bitrev9(k) */
        e->rd_hist[0].buf = e->up;
        e->reads[e->up]++;
    }
    /* load: the value on ld_i is taken unless this is the abandon clock */
    if (ld->valid && !abandon) {
        if (ld->m == 0) {
            if (e->ph[e->lp] != FFM_PH_EMPTY)
                e->errors++;
            nph[e->lp] = FFM_PH_LOAD;
            e->buf_w[e->lp] = ld->w;
            e->reads[e->lp] = 0;
            e->taken[e->lp] = 0;
            e->loads++;
        } else if (e->ph[e->lp] != FFM_PH_LOAD) {
            e->errors++;
        }
        if (ld->m == FFM_N - 1) {
            nph[e->lp] = FFM_PH_FULL;
            nlp = 1 - e->lp;
        }
    }
    /* transform start and end */
    if (!abandon && e->ph[e->xp] == FFM_PH_FULL && !xform_running) {
        nph[e->xp] = FFM_PH_XFORM;
        e->t0[e->xp] = e->clock + 1;
    }
    for (b = 0; b < 2; b++)
        if (e->ph[b] == FFM_PH_XFORM && e->clock == e->t0[b] + XFORM_LAST) {
            nph[b] = FFM_PH_DONE;
            if (b == e->xp)
                nxp = 1 - e->xp;
            else
                e->errors++;
        }
    /* unload */
    if (c->rd_form && e->ph[e->up] == FFM_PH_DONE)
        nph[e->up] = FFM_PH_UNLOAD;
    if (c->last_taken_buf >= 0) {
        nph[c->last_taken_buf] = FFM_PH_EMPTY;
        if (c->last_taken_buf == e->up)
            nup = 1 - e->up;
        else
            e->errors++;
    }
    /* abandon: every buffer not unloading is empty from the next clock */
    if (abandon) {
        for (b = 0; b < 2; b++)
            if (e->ph[b] != FFM_PH_UNLOAD)
                nph[b] = FFM_PH_EMPTY;
        if (c->u_unloading >= 0 && c->last_taken_buf == c->u_unloading) {
            nlp = nxp = nup = 1 - c->u_unloading;
        } else if (c->u_unloading >= 0) {
            nlp = nxp = 1 - c->u_unloading;
            nup = c->u_unloading;
        } else {
            nlp = nxp = e->up;
            nup = e->up;
        }
    }
    e->ph[0] = nph[0];
    e->ph[1] = nph[1];
    e->lp = nlp;
    e->xp = nxp;
    e->up = nup;
    e->clock++;
}

static struct {
    int cps, cp_len, cp_backoff;
    long long clock;
    int errors;
    /* front end and ring writes */
    int have_last;
    long long last_acc;
    int next_idx;
    int pres_valid, pres_idx; /* sample presented in this clock (cycle 0) */
    int wport_valid, wport_idx; /* ring write on the port in this clock (cycle 1) */
    int wr_idx, fill;
    int last_pres_idx;
    /* framer */
    int state;
    int pulse_prev; /* a pulse (enable_i high) in the previous clock */
    int active;     /* the list has a pending window */
    int s0, cfo, refs, sym_count, inverse, list;
    win_t pend;
    win_t win_o; /* win_o in this clock */
    int ev_restart, ev_drop, ev_nocfo, ev_abandon, ev_abandon_load;
    /* loader */
    int ldr_have;
    win_t ldr_w;
    int ldr_requested;
    int ldr_fifo[LD_FIFO + 2];
    int ldr_count;
    int rd_port_valid, rd_port_m, rd_port_k; /* read on the ring port in this clock */
    int rsp_valid, rsp_m, rsp_k;             /* its answer, pushed in this clock */
    item_t rot;                              /* rot_o in this clock */
    /* derotator: pipe[j] entered j + 1 clocks ago */
    item_t pipe[4];
    /* engine */
    eng_t e;
    /* output stage */
    item_t out_reg, skid;
    int fl[5], cnt[4];
    /* figures */
    long long n_abandon_events, n_abandoned, n_drops, n_restarts;
    long long cov[FFM_COV_N];
    int pulse_cov; /* what the pulse clock found, for the abandon clock's cover points */
    /* the framer's unit bench plays the engine: ld_ready_i from it */
    int ext_engine, ext_ld_ready;
} m;

void ffm_ctl_config(int clks_per_sample, int cp_len, int cp_backoff)
{
    m.cps = clks_per_sample;
    m.cp_len = cp_len;
    m.cp_backoff = cp_backoff;
    ffm_ctl_reset();
}

void ffm_ctl_reset(void)
{
    int cps = m.cps, cp = m.cp_len, bo = m.cp_backoff, ext = m.ext_engine;
    memset(&m, 0, sizeof(m));
    m.ext_engine = ext;
    m.cps = cps ? cps : 16;
    m.cp_len = cp;
    m.cp_backoff = bo;
    m.state = ST_IDLE;
    m.list = -1;
}

static void model_error(void)
{
    m.errors++;
}

int ffm_ctl_errors(void)
{
    return m.errors + m.e.errors;
}

static int sat_add(int c, int n)
{
    return c + n > CNT_MAX ? CNT_MAX : c + n;
}

static win_t make_win(int kind, long long index)
{
    win_t w;
    long long o = ffm_win_offset(kind, index, m.cp_len, m.cp_backoff);
    w.valid = 1;
    w.list = m.list;
    w.kind = kind;
    w.true_index = index;
    w.index = (int)(index & (IDX_MOD - 1));
    w.inverse = m.inverse;
    w.start = ffm_win_start(m.s0, kind, index, m.cp_len, m.cp_backoff);
    w.phase = ffm_phase(m.cfo, o);
    w.cfo = m.cfo;
    return w;
}

/* Advance past the pending window (sent or dropped): the list may end. */
static void advance(int enable)
{
    win_t *p = &m.pend;
    if (p->kind == FFM_KIND_REF && p->true_index == 0)
        *p = make_win(FFM_KIND_REF, 1);
    else if (p->kind == FFM_KIND_REF)
        *p = make_win(FFM_KIND_PAY, 1);
    else if (m.sym_count != 0 && p->true_index >= m.sym_count)
        m.active = 0;
    else
        *p = make_win(FFM_KIND_PAY, p->true_index + 1);
    if (!enable)
        m.active = 0;
}

/* The word of sample a brings two samples if a is even and two or more are left. */
static int read_size(int start, int requested)
{
    int a = (start + requested) & (IDX_MOD - 1);
    return ((a & 1) == 0 && FFM_N - requested >= 2) ? 2 : 1;
}

void ffm_ctl_step(int strobe, int pulse, int enable, int cfo, int cfo_valid, int ref_windows,
                  int sym_count, int inverse, int out_ready, int clr)
{
    /* ---------------------------------------------------------------- this clock */
    int accept = strobe && (!m.have_last || m.clock - m.last_acc >= m.cps);
    int early = strobe && !accept;
    int pulse_en = pulse && enable;
    int abandon = m.ev_abandon; /* the abandon clock: the framer's flop */
    int ld_last, ld_ready, decide, d_drop = 0, d_send = 0;
    int push_k = 0, pop = 0, form = 0, form_k = 0;
    int take, port_take, u_unloading, bufs, b;
    eng_comb_t ec;
    item_t ld = m.pipe[3];
    item_t head;
    int n_abandon = 0;
    int pulse_cov;
    int j;

    /* derotator output, the framer's ld_last_i */
    ld_last = ld.valid && ld.m == FFM_N - 1;
    /* engine: ld_ready (a flop of the phases) */
    ld_ready = m.ext_engine ? m.ext_ld_ready : m.e.ph[m.e.lp] == FFM_PH_EMPTY;

    /* framer decision */
    decide = m.state == ST_WAIT && m.active && !pulse_en && !m.pulse_prev;
    if (decide) {
        int ws = m.pend.start;
        int ldr_idle = !m.ldr_have && m.ldr_count == 0 && !m.rot.valid && !m.rd_port_valid &&
                       !m.rsp_valid;
        int derot_idle = !m.pipe[0].valid && !m.pipe[1].valid && !m.pipe[2].valid && !m.pipe[3].valid;
        if (m.fill == 0 || ffm_win_too_old(m.wr_idx, m.fill, ws))
            d_drop = 1;
        else if (ffm_win_ready(m.wr_idx, ws) && ld_ready && ldr_idle && derot_idle)
            d_send = 1;
    }

    /* loader: the answer of the read on the port last clock is pushed now */
    if (m.rsp_valid)
        push_k = m.rsp_k;
    pop = m.ldr_count > 0 && !abandon;
    if (m.ldr_have && !abandon && m.ldr_requested < FFM_N && !m.pres_valid && !m.rd_port_valid) {
        form_k = read_size(m.ldr_w.start, m.ldr_requested);
        if (m.ldr_count + push_k - pop + form_k <= LD_FIFO)
            form = 1;
    }

    /* engine: unload FIFO head, handover to the output stage */
    eng_comb(&m.e, abandon, !m.skid.valid, &ec);
    take = ec.take;
    head = ec.head;
    bufs = ec.bufs;
    u_unloading = ec.u_unloading;
    port_take = m.out_reg.valid && out_ready;

    /* what a pulse in this clock finds, for the cover points of its abandon clock */
    pulse_cov = (ec.first_read ? 1 : 0) |
                (m.state == ST_IDLE && m.e.ph[0] == FFM_PH_EMPTY && m.e.ph[1] == FFM_PH_EMPTY ? 2
                                                                                              : 0);

    /* abandon count of this clock, and what it found */
    if (abandon) {
        int both = m.e.ph[0] != FFM_PH_EMPTY && m.e.ph[1] != FFM_PH_EMPTY;
        n_abandon = m.ev_abandon_load + bufs;
        m.cov[FFM_COV_LOADER] += m.ev_abandon_load;
        for (b = 0; b < 2; b++) {
            m.cov[FFM_COV_LOAD] += m.e.ph[b] == FFM_PH_LOAD;
            m.cov[FFM_COV_FULL] += m.e.ph[b] == FFM_PH_FULL;
            m.cov[FFM_COV_XFORM] += m.e.ph[b] == FFM_PH_XFORM;
            m.cov[FFM_COV_DONE] += m.e.ph[b] == FFM_PH_DONE;
            m.cov[FFM_COV_UNLOAD] += m.e.ph[b] == FFM_PH_UNLOAD;
        }
        m.cov[FFM_COV_TWO] += n_abandon == 2;
        m.cov[FFM_COV_BOTH_BUSY] += both;
        m.cov[FFM_COV_LAST_BIN] += u_unloading >= 0 && take && head.m == FFM_N - 1;
        m.cov[FFM_COV_STALLED] += u_unloading >= 0 && m.out_reg.valid && !out_ready;
        m.cov[FFM_COV_FIRST_READ] += (m.pulse_cov & 1) != 0;
        m.cov[FFM_COV_IDLE] += (m.pulse_cov & 2) != 0;
        m.cov[FFM_COV_RESTART_NONE] += m.ev_restart && n_abandon == 0;
        m.cov[FFM_COV_ABANDON_ONLY] += !m.ev_restart && n_abandon > 0;
        m.cov[FFM_COV_BACK_TO_BACK] += pulse_en;
    }

    /* ---------------------------------------------------------------- next state */
    /* output stage: flags and counts */
    {
        int ev[5];
        ev[0] = early;
        ev[1] = m.ev_restart;
        ev[2] = m.ev_drop;
        ev[3] = n_abandon;
        ev[4] = m.ev_nocfo;
        for (j = 0; j < 4; j++) {
            int flag_ev = j == 3 ? n_abandon > 0 : ev[j];
            if (clr) {
                m.fl[j] = flag_ev;
                m.cnt[j] = ev[j] > CNT_MAX ? CNT_MAX : ev[j];
            } else {
                m.fl[j] = m.fl[j] || flag_ev;
                m.cnt[j] = sat_add(m.cnt[j], ev[j]);
            }
        }
        m.fl[4] = clr ? ev[4] : (m.fl[4] || ev[4]);
    }
    if (m.ev_drop)
        m.n_drops++;
    if (m.ev_restart)
        m.n_restarts++;
    if (abandon) {
        m.n_abandon_events++;
        m.n_abandoned += n_abandon;
    }
    /* output register and skid */
    if (!m.out_reg.valid || port_take) {
        if (m.skid.valid) {
            m.out_reg = m.skid;
            m.skid.valid = 0;
        } else if (take) {
            m.out_reg = head;
        } else {
            m.out_reg.valid = 0;
        }
    } else if (take) {
        m.skid = head;
    }

    /* engine */
    if (!m.ext_engine)
        eng_update(&m.e, &ld, abandon, &ec);

    /* derotator: four stages; an abandon clears every stage */
    for (j = 3; j > 0; j--)
        m.pipe[j] = m.pipe[j - 1];
    m.pipe[0] = m.rot;
    if (abandon)
        for (j = 0; j < 4; j++)
            m.pipe[j].valid = 0;

    /* loader */
    {
        item_t nrot;
        nrot.valid = 0;
        if (pop) {
            nrot.valid = 1;
            nrot.w = m.ldr_w;
            nrot.m = m.ldr_fifo[0];
            memmove(&m.ldr_fifo[0], &m.ldr_fifo[1], sizeof(int) * (LD_FIFO + 1));
        }
        for (j = 0; j < push_k; j++) {
            if (m.ldr_count - pop + j >= LD_FIFO)
                model_error();
            m.ldr_fifo[m.ldr_count - pop + j] = m.rsp_m + j;
        }
        m.ldr_count = m.ldr_count + push_k - pop;
        m.rot = nrot;
        m.rsp_valid = m.rd_port_valid;
        m.rsp_m = m.rd_port_m;
        m.rsp_k = m.rd_port_k;
        m.rd_port_valid = form;
        m.rd_port_m = m.ldr_requested;
        m.rd_port_k = form_k;
        if (form)
            m.ldr_requested += form_k;
        /* the last sample sent to the derotator: the loader holds no window */
        if (pop && nrot.m == FFM_N - 1)
            m.ldr_have = 0;
        if (m.win_o.valid) {
            if (m.ldr_have)
                model_error();
            m.ldr_have = 1;
            m.ldr_w = m.win_o;
            m.ldr_requested = 0;
        }
        if (abandon) {
            m.ldr_have = 0;
            m.ldr_count = 0;
            m.rot.valid = 0;
            m.rsp_valid = 0;
            m.rd_port_valid = 0;
        }
    }

    /* framer */
    m.ev_restart = 0;
    m.ev_drop = 0;
    m.ev_nocfo = 0;
    m.ev_abandon = 0;
    m.ev_abandon_load = 0;
    m.win_o.valid = 0;
    if (pulse_en) {
        m.pulse_cov = pulse_cov;
        m.ev_restart = m.state != ST_IDLE;
        m.ev_nocfo = !cfo_valid;
        m.ev_abandon = 1;
        m.ev_abandon_load = m.state == ST_LOAD && !ld_last;
        m.list++;
        m.s0 = m.last_pres_idx;
        m.cfo = cfo_valid ? cfo : 0;
        m.refs = ref_windows >= 2 ? 2 : ref_windows;
        m.sym_count = sym_count & (IDX_MOD - 1);
        m.inverse = inverse ? 1 : 0;
        m.active = 1;
        if (m.refs == 2)
            m.pend = make_win(FFM_KIND_REF, 0);
        else if (m.refs == 1)
            m.pend = make_win(FFM_KIND_REF, 1);
        else
            m.pend = make_win(FFM_KIND_PAY, 1);
        m.state = ST_WAIT;
    } else if (d_send) {
        m.win_o = m.pend;
        advance(enable);
        m.state = ST_LOAD;
    } else if (d_drop) {
        m.ev_drop = 1;
        advance(enable);
        m.state = m.active ? ST_WAIT : ST_IDLE;
    } else if (m.state == ST_LOAD && ld_last) {
        m.state = ST_SETTLE;
    } else if (m.state == ST_SETTLE) {
        m.state = m.active ? ST_WAIT : ST_IDLE;
    } else if (m.state == ST_WAIT && !m.active) {
        m.state = ST_IDLE;
    }
    m.pulse_prev = pulse_en;

    /* front end and ring writes */
    if (m.wport_valid) {
        m.wr_idx = m.wport_idx;
        if (m.fill < FFM_RING_DEPTH)
            m.fill++;
    }
    if (m.pres_valid)
        m.last_pres_idx = m.pres_idx;
    m.wport_valid = m.pres_valid;
    m.wport_idx = m.pres_idx;
    m.pres_valid = accept;
    if (accept) {
        m.pres_idx = m.next_idx;
        m.next_idx = (m.next_idx + 1) & (IDX_MOD - 1);
        m.have_last = 1;
        m.last_acc = m.clock;
    }
    m.clock++;
}

/* The pending payload window moves count windows on (the block model's ffm_blk_skip:
 * legal only when it changes nothing but the payload number). */
int ffm_ctl_skip(long long count)
{
    long long samples = count * (long long)(FFM_N + m.cp_len);
    win_t w;
    if (!m.active || m.pend.kind != FFM_KIND_PAY || count < 0 || samples % IDX_MOD != 0 ||
        ((long long)m.cfo * samples) % FFM_PH_MOD != 0)
        return 0;
    if (m.sym_count != 0 && m.pend.true_index + count > m.sym_count)
        return 0;
    w = make_win(FFM_KIND_PAY, m.pend.true_index + count);
    if (w.start != m.pend.start || w.phase != m.pend.phase)
        model_error();
    w.list = m.pend.list;
    m.pend = w;
    return 1;
}

/* The framer's unit bench: no engine in the model, ld_ready_i given each clock. */
void ffm_ctl_external_engine(int on)
{
    m.ext_engine = on;
}

void ffm_ctl_ld_ready(int ready)
{
    m.ext_ld_ready = ready;
}

/* Events of the framer in this clock: 0 restart, 1 drop, 2 nocfo, 3 abandon_o,
 * 4 abandon_load_o. */
int ffm_ctl_event(int which)
{
    switch (which) {
    case 0:
        return m.ev_restart;
    case 1:
        return m.ev_drop;
    case 2:
        return m.ev_nocfo;
    case 3:
        return m.ev_abandon;
    default:
        return m.ev_abandon_load;
    }
}

/* The ring read on the port in this clock: the window's sample number of its first
 * sample and the word's samples (1 or 2). */
int ffm_ctl_ring_read(int *start, int *m_first, int *samples)
{
    *start = m.ldr_w.start;
    *m_first = m.rd_port_m;
    *samples = m.rd_port_k;
    return m.rd_port_valid;
}

/* rot_o of the loader in this clock: the window (start, phase of sample 0, cfo, meta)
 * and the sample's number n. */
int ffm_ctl_rot(int *start, int *phase, int *cfo, int *kind, int *index, int *inverse, int *n)
{
    *start = m.rot.w.start;
    *phase = m.rot.w.phase;
    *cfo = m.rot.w.cfo;
    *kind = m.rot.w.kind;
    *index = m.rot.w.index;
    *inverse = m.rot.w.inverse;
    *n = m.rot.m;
    return m.rot.valid;
}

int ffm_ctl_ld_full(int *start, int *phase, int *cfo, int *kind, int *index, int *inverse,
                    int *n)
{
    const item_t *v = &m.pipe[3];
    *start = v->w.start;
    *phase = v->w.phase;
    *cfo = v->w.cfo;
    *kind = v->w.kind;
    *index = v->w.index;
    *inverse = v->w.inverse;
    *n = v->m;
    return v->valid;
}

int ffm_ctl_win_cfo(int *cfo, int *inverse)
{
    *cfo = m.win_o.cfo;
    *inverse = m.win_o.inverse;
    return m.win_o.valid;
}

/* The pending window of the framer's list (0 if none): kind, index, start, and D. */
int ffm_ctl_pending(int *kind, int *index, int *start, int *d)
{
    *kind = m.pend.kind;
    *index = m.pend.index;
    *start = m.pend.start;
    *d = ffm_win_d(m.wr_idx, m.pend.start);
    return m.active;
}

int ffm_ctl_loader_busy(void)
{
    return m.ldr_have;
}

/* ------------------------------------------------------------------ outputs */
int ffm_ctl_out(int *list, int *kind, int *index, int *inverse, int *bin)
{
    *list = m.out_reg.w.list;
    *kind = m.out_reg.w.kind;
    *index = m.out_reg.w.index;
    *inverse = m.out_reg.w.inverse;
    *bin = m.out_reg.m;
    return m.out_reg.valid;
}

int ffm_ctl_flag(int which)
{
    return (which >= 0 && which < 5) ? m.fl[which] : 0;
}

int ffm_ctl_count(int which)
{
    return (which >= 0 && which < 4) ? m.cnt[which] : 0;
}

int ffm_ctl_state(void)
{
    return m.state;
}

int ffm_ctl_phase(int buf)
{
    return m.e.ph[buf & 1];
}

int ffm_ctl_pointer(int which)
{
    return which == 0 ? m.e.lp : which == 1 ? m.e.xp : m.e.up;
}

int ffm_ctl_loading(void)
{
    return m.state == ST_LOAD;
}

int ffm_ctl_win_o(int *list, int *kind, int *index, int *start, int *phase)
{
    *list = m.win_o.list;
    *kind = m.win_o.kind;
    *index = m.win_o.index;
    *start = m.win_o.start;
    *phase = m.win_o.phase;
    return m.win_o.valid;
}

int ffm_ctl_ld(int *list, int *kind, int *index, int *n)
{
    const item_t *v = &m.pipe[3];
    *list = v->w.list;
    *kind = v->w.kind;
    *index = v->w.index;
    *n = v->m;
    return v->valid;
}

int ffm_ctl_abandon_clock(void)
{
    return m.ev_abandon;
}

int ffm_ctl_unloading(int *list, int *kind, int *index)
{
    int b;
    for (b = 0; b < 2; b++)
        if (m.e.ph[b] == FFM_PH_UNLOAD) {
            *list = m.e.buf_w[b].list;
            *kind = m.e.buf_w[b].kind;
            *index = m.e.buf_w[b].index;
            return 1;
        }
    return 0;
}

int ffm_ctl_xform_last(int buf)
{
    return m.e.ph[buf & 1] == FFM_PH_XFORM && m.e.clock == m.e.t0[buf & 1] + XFORM_LAST;
}

int ffm_ctl_handover(void)
{
    return (m.e.fifo_count > 0 && !m.skid.valid) ? m.e.fifo[0].m : -1;
}

int ffm_ctl_taken(int buf)
{
    return m.e.taken[buf & 1];
}

int ffm_ctl_list(void)
{
    return m.list;
}

int ffm_ctl_active(void)
{
    return m.active || m.state != ST_IDLE || m.e.ph[0] != FFM_PH_EMPTY ||
           m.e.ph[1] != FFM_PH_EMPTY || m.out_reg.valid || m.skid.valid || m.e.fifo_count > 0;
}

long long ffm_ctl_cover(int which)
{
    return (which >= 0 && which < FFM_COV_N) ? m.cov[which] : 0;
}

long long ffm_ctl_figure(int which)
{
    switch (which) {
    case 0:
        return m.n_abandon_events;
    case 1:
        return m.n_abandoned;
    case 2:
        return m.n_drops;
    case 3:
        return m.n_restarts;
    default:
        return m.clock;
    }
}

/* ------------------------------------------------------------------ the engine alone */
static eng_t eng_unit;
static int eng_unit_bufs;

void ffm_eng_reset(void)
{
    eng_reset(&eng_unit);
    eng_unit_bufs = 0;
}

int ffm_eng_step(int ld_valid, int ld_n, int kind, int index, int inverse, int abandon,
                 int fout_ready)
{
    eng_comb_t c;
    item_t ld;
    memset(&ld, 0, sizeof(ld));
    ld.valid = ld_valid;
    ld.m = ld_n;
    ld.w.valid = 1;
    ld.w.kind = kind;
    ld.w.index = index;
    ld.w.inverse = inverse;
    ld.w.list = eng_unit.loads;
    eng_comb(&eng_unit, abandon, fout_ready, &c);
    eng_unit_bufs = abandon ? c.bufs : 0;
    eng_update(&eng_unit, &ld, abandon, &c);
    return eng_unit_bufs;
}

int ffm_eng_bufs(int abandon)
{
    eng_comb_t c;
    eng_comb(&eng_unit, abandon, 0, &c);
    return abandon ? c.bufs : 0;
}

int ffm_eng_fout(int *load, int *kind, int *index, int *inverse, int *bin)
{
    const item_t *h = &eng_unit.fifo[0];
    if (eng_unit.fifo_count == 0)
        return 0;
    *load = h->w.list;
    *kind = h->w.kind;
    *index = h->w.index;
    *inverse = h->w.inverse;
    *bin = h->m;
    return 1;
}

int ffm_eng_ld_ready(void)
{
    return eng_unit.ph[eng_unit.lp] == FFM_PH_EMPTY;
}

int ffm_eng_phase(int buf)
{
    return eng_unit.ph[buf & 1];
}

int ffm_eng_load_of(int buf)
{
    return eng_unit.buf_w[buf & 1].list;
}

int ffm_eng_errors(void)
{
    return eng_unit.errors;
}

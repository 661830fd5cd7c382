/* agc_loop reference model: the block, clock for clock and bit for bit, written from the
 * specification (sections "Interface", "Configuration", "Energy meter and level", "Control
 * law"): front end, hold timeout, meter, converter and controller with the proportional step,
 * host loads and the RSSI. Each unit steps from the other units' outputs of the same clock,
 * as the flops of the block do. */
#include <math.h>
#include <stdint.h>
#include <string.h>

#include "agcm.h"

#define SAMPLE_MIN  (-2048)
#define SAMPLE_MAX  2047
#define OCT_N       24
#define MANT_N      16
#define SINCE_SAT   1000
#define CYC_NONE    1000
#define CYC_MUL_I   1
#define CYC_MUL_Q   2
#define CYC_MEAS    4
#define CYC_DECIDE  6
#define RECIP_F     10
#define PROP_HALF   (1 << (RECIP_F - 1))

typedef struct {
    int clks_per_sample, win_log2, blank_len, gain_min, gain_max, gain_init, dead_band, hyst;
    int attack_step, decay_step, clip_step, clip_max;
    int db_per_code, acq_thresh, acq_gain, acq_max_step, hold_max, rssi_offset;
    int acq_recip; /* derived: round(2^10 * acq_gain / (16 * db_per_code)) */
} cfg_t;

typedef struct {
    int count;    /* accepted samples under the current hold */
    int released; /* the current hold was released by the timeout */
    int tmo;      /* hold_tmo_o */
} hold_t;

typedef struct {
    int have_last; /* an accepted strobe since reset */
    int since;     /* clocks from the last accepted strobe to the clock presented */
    int valid, smp_i, smp_q, full_scale, clip, overrun;
} front_t;

typedef struct {
    int gate_lost, blank, count, clips;
    uint64_t energy;
    int kind;
    /* the last counted sample and the frame cycle of the clock presented */
    int cyc, smp_i, smp_q, win_end, clip_over;
    uint64_t ev_energy;
    /* bench information, not a unit's state: a full-scale sample in the window so far,
     * and in the window of the last event */
    int win_clipped, ev_clipped;
} meter_t;

typedef struct {
    int valid, win_end, clip_over, level;
    int clipped; /* bench information: the window held a full-scale sample */
} lvl_t;

typedef struct {
    int en_q, target_q;
    int gain, gain_upd, settled, level, level_valid, at_min, at_max;
    int rssi, rssi_valid, load_clamp;
    int acq_win;          /* the next decided window is an acquisition window */
    int low_q;            /* the previous decided window was low (err < -acq_thresh) */
    int delta_q;          /* code change of the decision of the clock before */
    int load_q1, load_q2; /* load_i one and two clocks before */
    int decision;         /* of the last stepped clock */
    int restart;          /* restart_o of the last stepped clock */
    int level_clipped;    /* bench information of the last level_valid */
} ctrl_t;

typedef struct {
    cfg_t cfg;
    front_t front;
    hold_t hold;
    meter_t meter;
    lvl_t log_s1, log_s2; /* meter event after converter stage 1 and stage 2 */
    ctrl_t ctrl;
    int hold_eff; /* effective hold of the last stepped clock */
} inst_t;

static inst_t insts[AGCM_INST_N];
static int tables_ready;
static int db_exp[OCT_N];
static int db_mant[MANT_N];

/* Tables from their defining formulas; the self test compares them with the printed ones. */
static void make_tables(void)
{
    int idx;
    if (tables_ready)
        return;
    for (idx = 0; idx < OCT_N; idx++)
        db_exp[idx] = (int)lround(160.0 * log10(2.0) * idx);
    for (idx = 0; idx < MANT_N; idx++)
        db_mant[idx] = (int)lround(80.0 * (log10(1.0 + idx / 16.0) + log10(1.0 + (idx + 1) / 16.0)));
    tables_ready = 1;
}

static inst_t *get(int inst)
{
    if (inst < 0 || inst >= AGCM_INST_N)
        inst = 0;
    return &insts[inst];
}

int agcm_db_exp(int octave)
{
    make_tables();
    return (octave >= 0 && octave < OCT_N) ? db_exp[octave] : -1;
}

int agcm_db_mant(int mantissa)
{
    make_tables();
    return (mantissa >= 0 && mantissa < MANT_N) ? db_mant[mantissa] : -1;
}

int agcm_level(long long energy, int win_log2)
{
    uint64_t e = (uint64_t)energy;
    int pos = 63, octave, mant;
    make_tables();
    if (e == 0)
        return 0;
    while (!((e >> pos) & 1u))
        pos--;
    if (pos < win_log2)
        return 0;
    octave = pos - win_log2;
    mant = (int)((e >> (pos - 4)) & 15u);
    if (octave >= OCT_N)
        return -1; /* outside the meter's range: no 36-bit window reaches it */
    return db_exp[octave] + db_mant[mant];
}

int agcm_acq_recip(int acq_gain, int db_per_code)
{
    int den = 16 * db_per_code;
    if (den <= 0)
        return 0;
    /* round half up of 2^10 * acq_gain / den, in integers */
    return (2 * (acq_gain << RECIP_F) + den) / (2 * den);
}

int agcm_config(int inst, int clks_per_sample, int win_log2, int blank_len, int gain_min,
                int gain_max, int gain_init, int dead_band, int hyst, int attack_step,
                int decay_step, int clip_step, int clip_max, int db_per_code, int acq_thresh,
                int acq_gain, int acq_max_step, int hold_max, int rssi_offset)
{
    cfg_t *cfg = &get(inst)->cfg;
    cfg->clks_per_sample = clks_per_sample;
    cfg->win_log2 = win_log2;
    cfg->blank_len = blank_len;
    cfg->gain_min = gain_min;
    cfg->gain_max = gain_max;
    cfg->gain_init = gain_init;
    cfg->dead_band = dead_band;
    cfg->hyst = hyst;
    cfg->attack_step = attack_step;
    cfg->decay_step = decay_step;
    cfg->clip_step = clip_step;
    cfg->clip_max = clip_max;
    cfg->db_per_code = db_per_code;
    cfg->acq_thresh = acq_thresh;
    cfg->acq_gain = acq_gain;
    cfg->acq_max_step = acq_max_step;
    cfg->hold_max = hold_max;
    cfg->rssi_offset = rssi_offset;
    cfg->acq_recip = agcm_acq_recip(acq_gain, db_per_code);
    make_tables();
    agcm_reset(inst);
    return clks_per_sample >= 8 && clks_per_sample <= 255 && win_log2 >= 6 && win_log2 <= 12 &&
           blank_len >= 0 && blank_len <= 4095 && gain_max <= 63 && gain_min >= 0 &&
           gain_min <= gain_init && gain_init <= gain_max && dead_band >= 0 &&
           dead_band <= 255 && hyst >= 0 && hyst <= 255 && attack_step >= 1 &&
           attack_step <= 15 && decay_step >= 1 && decay_step <= attack_step && clip_step >= 1 &&
           clip_step <= 15 && clip_max >= 0 && clip_max <= 4095 && db_per_code >= 4 &&
           db_per_code <= 64 && acq_thresh >= 0 && acq_thresh <= 255 && acq_gain >= 1 &&
           acq_gain <= 16 && acq_max_step >= 1 && acq_max_step <= 63 && hold_max >= 0 &&
           hold_max <= 65535 && rssi_offset >= -1024 && rssi_offset <= 1023 &&
           cfg->acq_recip >= 1 && (dead_band + 1) * cfg->acq_recip > PROP_HALF;
}

void agcm_reset(int inst)
{
    inst_t *in = get(inst);
    memset(&in->front, 0, sizeof in->front);
    memset(&in->hold, 0, sizeof in->hold);
    memset(&in->meter, 0, sizeof in->meter);
    memset(&in->log_s1, 0, sizeof in->log_s1);
    memset(&in->log_s2, 0, sizeof in->log_s2);
    memset(&in->ctrl, 0, sizeof in->ctrl);
    in->front.since = SINCE_SAT;
    in->meter.cyc = CYC_NONE;
    in->meter.kind = -1;
    /* Reading of "only reset and a gain change load it": reset clears the blanking counter. */
    in->meter.blank = 0;
    in->ctrl.gain = in->cfg.gain_init;
    in->ctrl.at_min = in->cfg.gain_init == in->cfg.gain_min;
    in->ctrl.at_max = in->cfg.gain_init == in->cfg.gain_max;
    in->ctrl.acq_win = 1; /* "it is 1 after reset" */
    in->hold_eff = 0;
}

/* ------------------------------------------------------------------ front end */
static int full_scale(int value)
{
    return value == SAMPLE_MIN || value == SAMPLE_MAX;
}

static int sext12(int value)
{
    value &= 0xfff;
    return (value & 0x800) ? value - 0x1000 : value;
}

static void front_step(const cfg_t *cfg, front_t *fr, int clear, int strobe, int smp_i, int smp_q)
{
    int accept = strobe && (!fr->have_last || fr->since >= cfg->clks_per_sample);
    int early = strobe && !accept;
    int fs = full_scale(smp_i) || full_scale(smp_q);
    fr->valid = accept;
    if (accept) {
        fr->smp_i = smp_i;
        fr->smp_q = smp_q;
        fr->full_scale = fs;
        fr->have_last = 1;
        fr->since = 1;
    } else if (fr->since < SINCE_SAT) {
        fr->since++;
    }
    fr->clip = (clear ? 0 : fr->clip) | (accept && fs);
    fr->overrun = (clear ? 0 : fr->overrun) | early;
}

void agcm_front_step(int inst, int clear, int smp_valid, int smp_i, int smp_q)
{
    inst_t *in = get(inst);
    front_step(&in->cfg, &in->front, clear != 0, smp_valid != 0, sext12(smp_i), sext12(smp_q));
}

int agcm_front_out(int inst)
{
    const front_t *fr = &get(inst)->front;
    return (fr->valid & 1) | (fr->full_scale & 1) << 1 | (fr->clip & 1) << 2 |
           (fr->overrun & 1) << 3 | (fr->smp_i & 0xfff) << 4 | (fr->smp_q & 0xfff) << 16;
}

/* ------------------------------------------------------------------ hold timeout */
/* The effective hold of a clock, from hold_i of that clock and the registered release:
 * hold_i itself when no timeout is configured. */
static int hold_effective(const cfg_t *cfg, const hold_t *hd, int hold_i)
{
    return cfg->hold_max ? hold_i && !hd->released : hold_i;
}

/* One clock: smp_valid is the front end's sample of that clock (its frame cycle 0). The
 * hold_max-th accepted sample under one hold releases it at the end of its cycle 0; the
 * count and the release start again in any clock in which hold_i is low. */
static void hold_step(const cfg_t *cfg, hold_t *hd, int clear, int smp_valid, int hold_i)
{
    int release = 0;
    if (!hold_i) {
        hd->count = 0;
        hd->released = 0;
    } else if (cfg->hold_max && smp_valid && !hd->released) {
        hd->count++;
        if (hd->count >= cfg->hold_max) {
            hd->released = 1;
            release = 1;
        }
    }
    hd->tmo = (clear ? 0 : hd->tmo) | release;
}

void agcm_hold_step(int inst, int clear, int smp_valid, int hold)
{
    inst_t *in = get(inst);
    hold_step(&in->cfg, &in->hold, clear != 0, smp_valid != 0, hold != 0);
}

int agcm_hold_eff(int inst, int hold)
{
    inst_t *in = get(inst);
    return hold_effective(&in->cfg, &in->hold, hold != 0);
}

int agcm_hold_tmo(int inst)
{
    return get(inst)->hold.tmo;
}

int agcm_hold_count(int inst)
{
    return get(inst)->hold.count;
}

/* ------------------------------------------------------------------ meter and converter */
static void meter_step(const cfg_t *cfg, meter_t *mt, int smp_valid, int smp_i, int smp_q, int fs,
                       int enable, int hold, int restart)
{
    int window = 1 << cfg->win_log2;
    if (mt->cyc < CYC_NONE)
        mt->cyc++;
    if (smp_valid) {
        if (mt->blank > 0) {
            mt->blank--;
            mt->count = 0;
            mt->clips = 0;
            mt->kind = 0; /* KIND_BLANK */
        } else if (mt->gate_lost || !enable || hold) {
            mt->count = 0;
            mt->clips = 0;
            mt->kind = 1; /* KIND_IDLE */
        } else {
            int first = mt->count == 0;
            int win_end = mt->count + 1 == window;
            int clip_over = fs && mt->clips == cfg->clip_max;
            uint64_t square = (uint64_t)((long long)smp_i * smp_i) + (uint64_t)((long long)smp_q * smp_q);
            mt->energy = (first ? 0 : mt->energy) + square;
            mt->count = win_end ? 0 : mt->count + 1;
            if (win_end)
                mt->clips = 0;
            else if (fs && mt->clips <= cfg->clip_max)
                mt->clips++;
            mt->kind = 2; /* KIND_COUNT */
            mt->cyc = 1; /* the clock after this one is frame cycle 1 */
            mt->smp_i = smp_i;
            mt->smp_q = smp_q;
            mt->win_end = win_end;
            mt->clip_over = clip_over;
            mt->ev_energy = mt->energy;
            mt->win_clipped = (first ? 0 : mt->win_clipped) | fs;
            mt->ev_clipped = mt->win_clipped;
        }
        mt->gate_lost = 0;
    } else if (!enable || hold) {
        mt->gate_lost = 1;
    }
    /* A restart (a committed change in frame cycle 7, or a load in any clock) loads the
     * blanking and clears the window at the end of its clock, and abandons the sample in
     * the pipeline: no request, accumulation or event of it follows. A sample whose cycle 0
     * is this clock is neither measured nor counted toward the blanking. */
    if (restart) {
        mt->blank = cfg->blank_len;
        mt->count = 0;
        mt->clips = 0;
        mt->cyc = CYC_NONE;
    }
}

static lvl_t meter_meas(const meter_t *mt, uint64_t *energy)
{
    lvl_t ev = {0, 0, 0, 0, 0};
    if (mt->cyc == CYC_MEAS && (mt->win_end || mt->clip_over)) {
        ev.valid = 1;
        ev.win_end = mt->win_end;
        ev.clip_over = mt->clip_over;
        ev.clipped = mt->ev_clipped;
        *energy = mt->ev_energy;
    }
    return ev;
}

/* The converter's two stages follow meas_o: stage 1 at the end of cycle 4, stage 2 at 5. */
static void log_step(const cfg_t *cfg, inst_t *in, const meter_t *mt_now)
{
    uint64_t energy = 0;
    lvl_t ev = meter_meas(mt_now, &energy);
    in->log_s2 = in->log_s1;
    if (ev.valid)
        ev.level = agcm_level((long long)energy, cfg->win_log2);
    in->log_s1 = ev;
}

void agcm_meter_step(int inst, int smp_valid, int smp_i, int smp_q, int fs, int enable, int hold,
                     int restart)
{
    inst_t *in = get(inst);
    meter_t now = in->meter;
    meter_step(&in->cfg, &in->meter, smp_valid != 0, sext12(smp_i), sext12(smp_q), fs != 0,
               enable != 0, hold != 0, restart != 0);
    log_step(&in->cfg, in, &now);
}

int agcm_meter_req(int inst)
{
    const meter_t *mt = &get(inst)->meter;
    int operand;
    if (mt->cyc == CYC_MUL_I)
        operand = mt->smp_i;
    else if (mt->cyc == CYC_MUL_Q)
        operand = mt->smp_q;
    else
        return 0;
    return 1 | (operand & 0xfff) << 1 | (operand & 0xfff) << 13;
}

int agcm_meter_meas(int inst, int *flags, long long *energy)
{
    uint64_t e = 0;
    lvl_t ev = meter_meas(&get(inst)->meter, &e);
    *flags = ev.win_end | ev.clip_over << 1;
    *energy = (long long)e;
    return ev.valid;
}

int agcm_meter_lvl(int inst, int *flags, int *level)
{
    const lvl_t *ev = &get(inst)->log_s2;
    *flags = ev->win_end | ev->clip_over << 1;
    *level = ev->level;
    return ev->valid;
}

int agcm_meter_kind(int inst)
{
    return get(inst)->meter.kind;
}

/* ------------------------------------------------------------------ controller */
static int clamp_gain(const cfg_t *cfg, int gain)
{
    return gain < cfg->gain_min ? cfg->gain_min : gain > cfg->gain_max ? cfg->gain_max : gain;
}

/* floor(num / 2^RECIP_F) for either sign */
static int floor_shift(long long num)
{
    long long den = 1ll << RECIP_F;
    long long quot = num / den;
    if (num % den != 0 && num < 0)
        quot--;
    return (int)quot;
}

/* The proportional step of section "Control law": err * k / db_per_code, rounded half up,
 * clamped to +-acq_max_step. */
int agcm_prop_step(int inst, int err)
{
    const cfg_t *cfg = &get(inst)->cfg;
    int prop = floor_shift((long long)err * cfg->acq_recip + PROP_HALF);
    if (prop > cfg->acq_max_step)
        prop = cfg->acq_max_step;
    if (prop < -cfg->acq_max_step)
        prop = -cfg->acq_max_step;
    return prop;
}

/* The commit of the clock being driven: the decision of the clock before, checked again
 * against enable_i, the hold and a load. */
static int ctrl_commit(const ctrl_t *ct, int enable, int hold, int load)
{
    return ct->delta_q != 0 && enable && ct->en_q && !hold && !load;
}

/* restart_o of the clock being driven: every load, and a committed change. */
static int ctrl_restart(const cfg_t *cfg, const ctrl_t *ct, int enable, int hold, int load)
{
    return load ||
           (ctrl_commit(ct, enable, hold, load) && clamp_gain(cfg, ct->gain + ct->delta_q) != ct->gain);
}

static void ctrl_step(int inst, const cfg_t *cfg, ctrl_t *ct, const lvl_t *lvl, int enable,
                      int hold, int target, int load, int load_gain)
{
    int en_edge = enable && !ct->en_q;
    int discard = load || ct->load_q1 || ct->load_q2;
    int allowed = enable && ct->en_q && !hold && !discard;
    int err = lvl->level - ct->target_q;
    /* The band is widened by the hysteresis while settled_o, as left by the previous
     * decision, is high: a settled loop only moves on an error beyond D + hyst. */
    int band = ct->settled ? cfg->dead_band + cfg->hyst : cfg->dead_band;
    /* Upward beyond -A the proportional step needs a second low window in a row. */
    int low = err < -cfg->acq_thresh;
    int acq = ct->acq_win || err > cfg->acq_thresh || (low && ct->low_q);
    int decision = AGCM_DEC_NONE;
    int delta = 0;
    int gain = ct->gain;
    int restart = ctrl_restart(cfg, ct, enable, hold, load);
    if (lvl->valid && allowed) {
        if (lvl->clip_over)
            decision = AGCM_DEC_CLIP;
        else if (lvl->win_end && err >= -band && err <= band)
            decision = AGCM_DEC_INBAND;
        else if (lvl->win_end && acq)
            decision = AGCM_DEC_ACQUIRE;
        else if (lvl->win_end && err > band)
            decision = AGCM_DEC_ATTACK;
        else if (lvl->win_end)
            decision = AGCM_DEC_DECAY;
    }
    switch (decision) {
    case AGCM_DEC_CLIP:
        delta = -cfg->clip_step;
        break;
    case AGCM_DEC_ACQUIRE:
        delta = -agcm_prop_step(inst, err);
        break;
    case AGCM_DEC_ATTACK:
        delta = -cfg->attack_step;
        break;
    case AGCM_DEC_DECAY:
        delta = cfg->decay_step;
        break;
    default:
        break;
    }
    /* commit clock of the decision before; a load wins over it */
    if (load)
        gain = clamp_gain(cfg, load_gain);
    else if (ctrl_commit(ct, enable, hold, load))
        gain = clamp_gain(cfg, ct->gain + ct->delta_q);
    ct->load_clamp = (en_edge ? 0 : ct->load_clamp) |
                     (load && (load_gain < cfg->gain_min || load_gain > cfg->gain_max));
    /* level and RSSI of every window end not discarded; the RSSI with the code of the
     * decision clock, the one the window was measured at */
    ct->level_valid = lvl->valid && lvl->win_end && !discard;
    ct->rssi_valid = ct->level_valid;
    if (ct->level_valid) {
        ct->level = lvl->level;
        ct->rssi = lvl->level - (ct->gain * cfg->db_per_code + cfg->rssi_offset);
        ct->level_clipped = lvl->clipped;
    }
    if (!enable || load)
        ct->settled = 0;
    else if (decision == AGCM_DEC_INBAND)
        ct->settled = 1;
    else if (decision != AGCM_DEC_NONE)
        ct->settled = 0;
    if (en_edge || load || decision == AGCM_DEC_CLIP)
        ct->acq_win = 1;
    else if (decision != AGCM_DEC_NONE)
        ct->acq_win = 0;
    if (!enable || hold || load)
        ct->low_q = 0;
    else if (decision != AGCM_DEC_NONE)
        ct->low_q = (decision == AGCM_DEC_DECAY || decision == AGCM_DEC_ACQUIRE) && low;
    ct->decision = decision;
    ct->restart = restart;
    ct->delta_q = delta;
    ct->load_q2 = ct->load_q1;
    ct->load_q1 = load;
    ct->gain_upd = gain != ct->gain;
    ct->gain = gain;
    ct->at_min = gain == cfg->gain_min;
    ct->at_max = gain == cfg->gain_max;
    if (en_edge)
        ct->target_q = target & 0x7ff;
    ct->en_q = enable;
}

int agcm_ctrl_clear(int inst, int enable)
{
    return enable && !get(inst)->ctrl.en_q;
}

int agcm_ctrl_restart(int inst, int enable, int hold, int load)
{
    inst_t *in = get(inst);
    return ctrl_restart(&in->cfg, &in->ctrl, enable != 0, hold != 0, load != 0);
}

void agcm_ctrl_step(int inst, int lvl_valid, int win_end, int clip_over, int level, int enable,
                    int hold, int target, int load, int load_gain)
{
    inst_t *in = get(inst);
    lvl_t lvl;
    lvl.valid = lvl_valid != 0;
    lvl.win_end = win_end != 0;
    lvl.clip_over = clip_over != 0;
    lvl.level = level & 0x7ff;
    lvl.clipped = 0;
    ctrl_step(inst, &in->cfg, &in->ctrl, &lvl, enable != 0, hold != 0, target, load != 0,
              load_gain & 63);
}

int agcm_ctrl_out(int inst)
{
    const ctrl_t *ct = &get(inst)->ctrl;
    return (ct->gain & 63) | (ct->gain_upd & 1) << 6 | (ct->settled & 1) << 7 |
           (ct->level & 0x7ff) << 8 | (ct->level_valid & 1) << 19 | (ct->at_min & 1) << 20 |
           (ct->at_max & 1) << 21;
}

int agcm_ctrl_out_ext(int inst)
{
    const ctrl_t *ct = &get(inst)->ctrl;
    return (ct->rssi_valid & 1) << 13 | (ct->load_clamp & 1) << 14 |
           (ct->acq_win & 1) << 16 | (ct->level_clipped & 1) << 17 | (ct->low_q & 1) << 20;
}

int agcm_ctrl_rssi(int inst)
{
    return get(inst)->ctrl.rssi;
}

int agcm_ctrl_decision(int inst)
{
    return get(inst)->ctrl.decision;
}

int agcm_ctrl_delta(int inst)
{
    return get(inst)->ctrl.delta_q;
}

/* ------------------------------------------------------------------ the block */
int agcm_top_step(int inst, int smp_valid, int smp_i, int smp_q, int enable, int hold, int target,
                  int load, int load_gain)
{
    inst_t *in = get(inst);
    const front_t fr = in->front;
    const meter_t mt = in->meter;
    const lvl_t lvl = in->log_s2;
    int en = enable != 0, hd = hold != 0, ld = load != 0;
    int clear = en && !in->ctrl.en_q;
    int heff = hold_effective(&in->cfg, &in->hold, hd);
    int restart = ctrl_restart(&in->cfg, &in->ctrl, en, heff, ld);
    front_step(&in->cfg, &in->front, clear, smp_valid != 0, sext12(smp_i), sext12(smp_q));
    hold_step(&in->cfg, &in->hold, clear, fr.valid, hd);
    meter_step(&in->cfg, &in->meter, fr.valid, fr.smp_i, fr.smp_q, fr.full_scale, en, heff,
               restart);
    log_step(&in->cfg, in, &mt);
    ctrl_step(inst, &in->cfg, &in->ctrl, &lvl, en, heff, target, ld, load_gain & 63);
    in->hold_eff = heff;
    return in->ctrl.decision;
}

int agcm_top_out(int inst)
{
    const inst_t *in = get(inst);
    return agcm_ctrl_out(inst) | (in->front.clip & 1) << 22 | (in->front.overrun & 1) << 23 |
           (in->front.valid & 1) << 24;
}

int agcm_top_out_ext(int inst)
{
    const inst_t *in = get(inst);
    return agcm_ctrl_out_ext(inst) | (in->hold.tmo & 1) << 15 | (in->ctrl.restart & 1) << 18 |
           (in->hold_eff & 1) << 19;
}

int agcm_top_decision(int inst)
{
    return get(inst)->ctrl.decision;
}

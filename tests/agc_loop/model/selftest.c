/* agc_loop reference model self test: the converter's tables against the printed ones, its
 * level against double precision on every cell edge and on random E for every window size
 * (bound 0.170 dB), monotony, the meter's energy and window ends against direct sums, the
 * controller's decision at the edges of the band and the threshold in every state, loads,
 * and the proportional step against double precision over the legal configurations. */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>

#include "agcm.h"

#define BOUND_DB      0.170
#define RANDOM_PER_K  200000
#define METER_CLOCKS  3000000

static const int spec_exp[24] = {0,   48,  96,  144, 193, 241, 289, 337, 385, 433,  482,  530,
                                 578, 626, 674, 722, 771, 819, 867, 915, 963, 1011, 1060, 1108};
static const int spec_mant[16] = {2, 6, 10, 14, 17, 21, 24, 27, 30, 32, 35, 38, 40, 43, 45, 47};

static int errors;
static uint64_t lcg = 0x243f6a8885a308d3ull;

static uint64_t draw(void)
{
    lcg = lcg * 6364136223846793005ull + 1442695040888963407ull;
    return lcg ^ (lcg >> 29);
}

static void check(int cond, const char *what)
{
    if (!cond) {
        errors++;
        if (errors <= 20)
            printf("ERROR: %s\n", what);
    }
}

#define CTRL_INST   8
#define CTRL_TARGET 700

/* One controller clock with enable high, hold and load low; the decision it took. */
static int ctrl_clock(int valid, int win_end, int clip_over, int level)
{
    agcm_ctrl_step(CTRL_INST, valid, win_end, clip_over, level, 1, 0, CTRL_TARGET, 0, 0);
    return agcm_ctrl_decision(CTRL_INST);
}

static int ctrl_settled(void)
{
    return (agcm_ctrl_out(CTRL_INST) >> 7) & 1;
}

static int ctrl_acq_win(void)
{
    return (agcm_ctrl_out_ext(CTRL_INST) >> 16) & 1;
}

static int ctrl_low_q(void)
{
    return (agcm_ctrl_out_ext(CTRL_INST) >> 20) & 1;
}

/* A window end at error err, seven idle clocks before it as the meter spaces its events. */
static int ctrl_event(int err)
{
    int idle;
    for (idle = 0; idle < 7; idle++)
        ctrl_clock(0, 0, 0, 0);
    return ctrl_clock(1, 1, 0, CTRL_TARGET + err);
}

/* The proportional step written out in double precision: err (1/16 dB) times acq_gain/16
 * over db_per_code/16 dB per code, rounded half up, clamped. */
static int prop_reference(int err, int acq_gain, int db_per_code, int max_step)
{
    double codes = (double)err * acq_gain / (16.0 * db_per_code);
    int prop = (int)floor(codes + 0.5);
    return prop > max_step ? max_step : prop < -max_step ? -max_step : prop;
}

/* The reciprocal and the proportional step over the whole legal range of acq_gain and
 * db_per_code: acq_recip within half an LSB of 2^10 k / db_per_code, the step within one
 * code of the double-precision one (exact at the defaults), never zero outside the dead
 * band wherever the configuration is legal, always the sign of the error. */
static void check_prop(void)
{
    int acq_gain, dbpc, dead_band, err;
    long long cases = 0, exact = 0, zero_steps = 0;
    char msg[200];
    for (acq_gain = 1; acq_gain <= 16; acq_gain++) {
        for (dbpc = 4; dbpc <= 64; dbpc++) {
            double ideal = 1024.0 * acq_gain / (16.0 * dbpc);
            int recip = agcm_acq_recip(acq_gain, dbpc);
            snprintf(msg, sizeof msg, "acq_recip(%d, %d) = %d, ideal %.4f", acq_gain, dbpc, recip,
                     ideal);
            check(fabs(recip - ideal) <= 0.5, msg);
            for (dead_band = 0; dead_band <= 255; dead_band += (dead_band < 40 ? 1 : 17)) {
                int legal = agcm_config(CTRL_INST, 16, 10, 64, 0, 63, 32, dead_band, 32, 2, 2,
                                        10, 8, dbpc, 48, acq_gain, 63, 0, -512);
                int expect_legal = recip >= 1 && (dead_band + 1) * recip > 512;
                check(legal == expect_legal, "legality of the proportional constraint");
                if (!legal)
                    continue;
                for (err = -2047; err <= 1110; err += (err > -300 && err < 300) ? 1 : 7) {
                    int prop = agcm_prop_step(CTRL_INST, err);
                    int ref = prop_reference(err, acq_gain, dbpc, 63);
                    cases++;
                    if (prop == ref)
                        exact++;
                    snprintf(msg, sizeof msg, "prop(%d) k %d/16 dbpc %d = %d, reference %d", err,
                             acq_gain, dbpc, prop, ref);
                    check(abs(prop - ref) <= 1, msg);
                    check((err > 0 && prop >= 0) || (err < 0 && prop <= 0) || (err == 0 && prop == 0),
                          "prop has the sign of err");
                    if ((err > dead_band || err < -dead_band) && prop == 0) {
                        zero_steps++;
                        snprintf(msg, sizeof msg,
                                 "legal D %d, k %d/16, dbpc %d (acq_recip %d): err %d outside the "
                                 "band gives a proportional step of 0",
                                 dead_band, acq_gain, dbpc, recip, err);
                        check(0, msg);
                    }
                }
            }
        }
    }
    /* at the defaults the product is exact: 56 = 1024 * 0.875 / 16 */
    agcm_config(CTRL_INST, 16, 10, 64, 0, 63, 32, 36, 32, 2, 2, 10, 8, 16, 48, 14, 40, 0, -512);
    check(agcm_acq_recip(14, 16) == 56, "acq_recip 56 at the defaults");
    for (err = -2047; err <= 1110; err++) {
        snprintf(msg, sizeof msg, "defaults: prop(%d) = %d, reference %d", err,
                 agcm_prop_step(CTRL_INST, err), prop_reference(err, 14, 16, 40));
        check(agcm_prop_step(CTRL_INST, err) == prop_reference(err, 14, 16, 40), msg);
    }
    printf("proportional step: %lld cases over the legal acq_gain, db_per_code, dead_band; %lld "
           "equal to double precision, the rest within one code; %lld zero steps outside the "
           "band; exact at the defaults\n",
           cases, exact, zero_steps);
}

/* The decision rule of section "Control law", written out here: INBAND within the band
 * (D + hyst while settled_o is high, D otherwise), ACQUIRE outside it in an acquisition
 * window, above +acq_thresh, or below -acq_thresh after a low window, ATTACK or DECAY
 * otherwise; the code change registered for the commit clock; acq_win and low_q after it.
 * Each case starts from the state it needs: settled (an in-band window at err 0), unsettled
 * in an acquisition window (a clip event), unsettled outside one (a clip event, then a
 * window just out of band), unsettled after a low window (then a window below -A and -D,
 * a DECAY). Returns the number of cases. */
static int check_decisions(void)
{
    /* dead_band, hyst, acq_thresh, acq_gain, db_per_code, acq_max_step */
    static const int configs[][6] = {{36, 32, 48, 14, 16, 40}, {24, 8, 255, 14, 16, 40},
                                     {9, 0, 0, 14, 16, 40},    {2, 5, 3, 16, 4, 7},
                                     {255, 0, 255, 4, 64, 1},  {40, 48, 20, 8, 16, 63},
                                     {12, 7, 12, 14, 16, 3}};
    int cfg_idx, cases = 0;
    char msg[240];
    for (cfg_idx = 0; cfg_idx < (int)(sizeof configs / sizeof configs[0]); cfg_idx++) {
        int dead_band = configs[cfg_idx][0], hyst = configs[cfg_idx][1];
        int thresh = configs[cfg_idx][2], acq_gain = configs[cfg_idx][3];
        int dbpc = configs[cfg_idx][4], max_step = configs[cfg_idx][5];
        int errs[16], state, idx, n_errs = 0, base;
        for (base = 0; base < 2; base++) {
            int b = base ? dead_band + hyst : dead_band;
            errs[n_errs++] = b;
            errs[n_errs++] = -b;
            errs[n_errs++] = b + 1;
            errs[n_errs++] = -b - 1;
        }
        errs[n_errs++] = thresh;
        errs[n_errs++] = -thresh;
        errs[n_errs++] = thresh + 1;
        errs[n_errs++] = -thresh - 1;
        errs[n_errs++] = 640;
        errs[n_errs++] = -700;
        snprintf(msg, sizeof msg, "decision configuration %d legal", cfg_idx);
        check(agcm_config(CTRL_INST, 16, 10, 64, 0, 63, 32, dead_band, hyst, 6, 2, 6, 4, dbpc,
                          thresh, acq_gain, max_step, 0, -512),
              msg);
        agcm_ctrl_step(CTRL_INST, 0, 0, 0, 0, 0, 0, CTRL_TARGET, 0, 0);
        ctrl_clock(0, 0, 0, 0); /* enable edge: the target is latched */
        for (state = 0; state < 4; state++) {
            for (idx = 0; idx < n_errs; idx++) {
                int settled = state == 0, acq_win = state == 1, low_q = state == 3;
                int band = settled ? dead_band + hyst : dead_band;
                int err = errs[idx];
                int outside = err > band || err < -band;
                int low = err < -thresh;
                int expect = !outside ? AGCM_DEC_INBAND
                             : (acq_win || err > thresh || (low && low_q)) ? AGCM_DEC_ACQUIRE
                             : err > band ? AGCM_DEC_ATTACK : AGCM_DEC_DECAY;
                int expect_low_q = (expect == AGCM_DEC_ACQUIRE || expect == AGCM_DEC_DECAY) && low;
                int expect_delta = expect == AGCM_DEC_ACQUIRE
                                       ? -prop_reference(err, acq_gain, dbpc, max_step)
                                   : expect == AGCM_DEC_ATTACK ? -6
                                   : expect == AGCM_DEC_DECAY  ? 2
                                                               : 0;
                int got, got_delta, settled_before, acq_before, low_before;
                if (state == 0) {
                    ctrl_event(0);
                } else {
                    ctrl_clock(1, 0, 1, 0); /* clip event: settled_o low, acquisition window */
                    if (state >= 2)
                        ctrl_event(dead_band + 1); /* out of band: the window is used up */
                    if (state == 3) /* below -A and -D: a DECAY that leaves low_q */
                        ctrl_event(-(thresh > dead_band ? thresh : dead_band) - 1);
                }
                settled_before = ctrl_settled();
                acq_before = ctrl_acq_win();
                low_before = ctrl_low_q();
                got = ctrl_event(err);
                got_delta = agcm_ctrl_delta(CTRL_INST);
                snprintf(msg, sizeof msg,
                         "D %d hyst %d A %d state %d err %d: decision %d delta %d low_q %d, "
                         "expected %d %d %d (settled %d acq_win %d low_q %d before)",
                         dead_band, hyst, thresh, state, err, got, got_delta, ctrl_low_q(), expect,
                         expect_delta, expect_low_q, settled_before, acq_before, low_before);
                check(settled_before == settled && acq_before == acq_win && low_before == low_q &&
                          got == expect && got_delta == expect_delta &&
                          ctrl_settled() == (expect == AGCM_DEC_INBAND) && !ctrl_acq_win() &&
                          ctrl_low_q() == expect_low_q,
                      msg);
                cases++;
            }
        }
        /* enable low clears settled_o, the enable edge opens an acquisition window */
        ctrl_event(0);
        agcm_ctrl_step(CTRL_INST, 0, 0, 0, 0, 0, 0, CTRL_TARGET, 0, 0);
        check(!ctrl_settled(), "settled_o low with enable low");
        ctrl_clock(0, 0, 0, 0);
        check(ctrl_acq_win(), "acquisition window after the enable edge");
        snprintf(msg, sizeof msg, "D %d hyst %d: band after an enable low period", dead_band, hyst);
        check(ctrl_event(dead_band + 1) == AGCM_DEC_ACQUIRE, msg);
        cases++;
        /* hold: no decision, settled_o kept */
        ctrl_event(0);
        agcm_ctrl_step(CTRL_INST, 1, 1, 0, CTRL_TARGET + dead_band + hyst + 1, 1, 1, CTRL_TARGET,
                       0, 0);
        check(agcm_ctrl_decision(CTRL_INST) == AGCM_DEC_NONE && ctrl_settled(),
              "hold: no decision, settled_o kept");
        cases++;
        /* a load: settled_o low, an acquisition window, events of its clock and the two after
         * discarded (no decision, no level), the third taken */
        {
            int lag;
            for (lag = 0; lag < 4; lag++) {
                int dec, lv;
                ctrl_event(0);
                check(ctrl_settled(), "settled before the load");
                agcm_ctrl_step(CTRL_INST, lag == 0, lag == 0, 0, CTRL_TARGET + dead_band, 1, 0,
                               CTRL_TARGET, 1, 40);
                dec = agcm_ctrl_decision(CTRL_INST);
                lv = (agcm_ctrl_out(CTRL_INST) >> 19) & 1;
                check((agcm_ctrl_out(CTRL_INST) & 63) == 40 && !ctrl_settled() && ctrl_acq_win(),
                      "load: gain 40, settled_o low, acquisition window");
                if (lag > 0) {
                    int k;
                    for (k = 1; k < lag; k++)
                        ctrl_clock(0, 0, 0, 0);
                    dec = ctrl_clock(1, 1, 0, CTRL_TARGET + dead_band);
                    lv = (agcm_ctrl_out(CTRL_INST) >> 19) & 1;
                }
                snprintf(msg, sizeof msg, "event %d clocks after a load: decision %d level_valid %d",
                         lag, dec, lv);
                check(lag < 3 ? (dec == AGCM_DEC_NONE && !lv)
                              : (dec == AGCM_DEC_INBAND && lv),
                      msg);
                cases++;
            }
        }
    }
    return cases;
}

static double level_error(uint64_t energy, int win_log2)
{
    double exact = 10.0 * log10((double)energy / (double)(1ull << win_log2));
    return agcm_level((long long)energy, win_log2) / 16.0 - exact;
}

int main(void)
{
    int idx, win_log2, octave, mant;
    double worst = 0.0, worst_random = 0.0;
    long long edges = 0, randoms = 0;
    char msg[200];

    for (idx = 0; idx < 24; idx++) {
        snprintf(msg, sizeof msg, "DB_EXP[%d] = %d, printed %d", idx, agcm_db_exp(idx), spec_exp[idx]);
        check(agcm_db_exp(idx) == spec_exp[idx], msg);
    }
    for (idx = 0; idx < 16; idx++) {
        snprintf(msg, sizeof msg, "DB_MANT[%d] = %d, printed %d", idx, agcm_db_mant(idx), spec_mant[idx]);
        check(agcm_db_mant(idx) == spec_mant[idx], msg);
    }

    for (win_log2 = 6; win_log2 <= 12; win_log2++) {
        uint64_t window = 1ull << win_log2;
        uint64_t e_max = window << 23;
        int prev_level = 0;
        check(agcm_level(0, win_log2) == 0, "zero energy gives level 0");
        check(agcm_level((long long)(window - 1), win_log2) == 0, "E < N gives level 0");
        for (octave = 0; octave < 24; octave++) {
            for (mant = 0; mant < 16; mant++) {
                int pos = octave + win_log2;
                uint64_t low = (uint64_t)(16 + mant) << (pos - 4);
                uint64_t high = ((uint64_t)(17 + mant) << (pos - 4)) - 1;
                double err_low = fabs(level_error(low, win_log2));
                double err_high = fabs(level_error(high, win_log2));
                edges += 2;
                if (err_low > worst)
                    worst = err_low;
                if (err_high > worst)
                    worst = err_high;
                snprintf(msg, sizeof msg, "k %d o %d j %d: edge errors %.4f %.4f dB", win_log2, octave,
                         mant, err_low, err_high);
                check(err_low < BOUND_DB && err_high < BOUND_DB, msg);
                check(agcm_level((long long)low, win_log2) >= prev_level, "level monotone in E");
                check(agcm_level((long long)low, win_log2) == agcm_level((long long)high, win_log2),
                      "level constant within a cell");
                prev_level = agcm_level((long long)high, win_log2);
            }
        }
        check(agcm_level((long long)e_max, win_log2) <= 1110, "level within 0 .. 1110");
        for (idx = 0; idx < RANDOM_PER_K; idx++) {
            /* log-uniform from N to N * 2^23 */
            int bits = win_log2 + (int)(draw() % 24);
            uint64_t e = (1ull << bits) | (draw() & ((1ull << bits) - 1));
            double err;
            if (e > e_max)
                e = e_max;
            err = fabs(level_error(e, win_log2));
            randoms++;
            if (err > worst_random)
                worst_random = err;
            check(err < BOUND_DB, "random E within the bound");
        }
    }
    check(agcm_level(1ll << 35, 12) == 1110, "largest level 1110");
    printf("converter: %lld cell edges, worst %.4f dB; %lld random E, worst %.4f dB (bound %.3f)\n",
           edges, worst, randoms, worst_random, BOUND_DB);

    /* Meter: random samples, gates and restarts; every event's energy against the direct
     * sum of the samples the meter counted since its window began. */
    {
        int configs[3][3] = {{6, 0, 0}, {8, 3, 10}, {10, 4, 64}}; /* win_log2, clip_max, blank */
        int cfg_idx;
        long long events = 0, win_ends = 0, clip_events = 0;
        for (cfg_idx = 0; cfg_idx < 3; cfg_idx++) {
            int inst = cfg_idx;
            int window = 1 << configs[cfg_idx][0];
            int clip_max = configs[cfg_idx][1];
            uint64_t direct = 0;
            int counted = 0, clips = 0, gap = 0, clip_fired = 0, pending_restart = 0;
            long clk;
            agcm_config(inst, 8, configs[cfg_idx][0], configs[cfg_idx][2], 0, 63, 32, 24, 8, 6, 2, 6,
                        clip_max, 16, 48, 14, 40, 0, -512);
            for (clk = 0; clk < METER_CLOCKS; clk++) {
                int strobe = gap == 0;
                int enable = (draw() % 1000) != 0;
                int hold = (draw() % 2000) == 0;
                int restart = 0;
                int smp_i = 0, smp_q = 0, fs = 0, flags;
                long long energy;
                if (strobe) {
                    int full = (draw() % 50) == 0;
                    smp_i = full ? -2048 : (int)(draw() % 4095) - 2047;
                    smp_q = (int)(draw() % 4095) - 2047;
                    fs = full;
                    gap = 8 + (int)(draw() % 4);
                }
                gap--;
                if (!strobe && pending_restart && gap > 0) {
                    restart = 1;
                    pending_restart = 0;
                }
                agcm_meter_step(inst, strobe, smp_i, smp_q, fs, enable, hold, restart);
                if (strobe) {
                    if (agcm_meter_kind(inst) == 2) {
                        if (counted == 0) {
                            direct = 0;
                            clips = 0;
                            clip_fired = 0;
                        }
                        direct += (uint64_t)(smp_i * smp_i) + (uint64_t)(smp_q * smp_q);
                        counted++;
                        if (fs)
                            clips++;
                    } else {
                        counted = 0;
                    }
                }
                if (restart)
                    counted = 0;
                /* four clocks later the event is on meas_o: step the idle clocks and look */
                if (strobe && agcm_meter_kind(inst) == 2) {
                    int step, valid;
                    int expect_end = counted == window;
                    int expect_clip = fs && clips == clip_max + 1 && !clip_fired;
                    for (step = 1; step < 4; step++) {
                        agcm_meter_step(inst, 0, 0, 0, 0, enable, hold, 0);
                        clk++;
                        gap--;
                    }
                    valid = agcm_meter_meas(inst, &flags, &energy);
                    snprintf(msg, sizeof msg, "meter event: valid %d flags %d, expected end %d clip %d",
                             valid, flags, expect_end, expect_clip);
                    check(valid == (expect_end || expect_clip) &&
                              (!valid || flags == (expect_end | expect_clip << 1)),
                          msg);
                    if (valid) {
                        events++;
                        snprintf(msg, sizeof msg, "meter energy %lld, direct %llu", energy,
                                 (unsigned long long)direct);
                        check((uint64_t)energy == direct, msg);
                        if (expect_end)
                            win_ends++;
                        if (expect_clip) {
                            clip_events++;
                            clip_fired = 1;
                        }
                        if ((draw() % 4) == 0)
                            pending_restart = 1;
                    }
                    if (expect_end)
                        counted = 0;
                }
            }
        }
        printf("meter: %lld events (%lld window ends, %lld clip events) against direct sums\n",
               events, win_ends, clip_events);
        check(win_ends > 100 && clip_events > 100, "meter exercised both kinds of event");
    }

    {
        int cases = check_decisions();
        printf("decisions: %d cases (err = +-D, +-(D + 1), +-(D + hyst), +-(D + hyst + 1), "
               "+-A, +-(A + 1), far; settled, in an acquisition window, after a low window and "
               "none of these; enable, "
               "hold, loads) over 7 configurations\n",
               cases);
        check(cases == 7 * (4 * 14 + 2 + 4), "every decision case ran");
    }
    check_prop();

    if (errors) {
        printf("TEST FAILED: %d errors\n", errors);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}

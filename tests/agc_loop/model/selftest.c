/* agc_loop reference model self test: the converter's tables against the printed ones, its
 * level against double precision on every cell edge and on random E for every window size
 * (bound 0.170 dB), monotony, the meter's energy and window ends against direct sums, and
 * the controller's decision at the edges of the band, settled (D + hyst) and not (D). */
#include <math.h>
#include <stdint.h>
#include <stdio.h>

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

/* One controller clock with enable high and hold low; the decision it took. */
static int ctrl_clock(int valid, int win_end, int clip_over, int level)
{
    agcm_ctrl_step(CTRL_INST, valid, win_end, clip_over, level, 1, 0, CTRL_TARGET);
    return agcm_ctrl_decision(CTRL_INST);
}

static int ctrl_settled(void)
{
    return (agcm_ctrl_out(CTRL_INST) >> 7) & 1;
}

/* A window end at error err, seven idle clocks before it as the meter spaces its events. */
static int ctrl_event(int err)
{
    int idle;
    for (idle = 0; idle < 7; idle++)
        ctrl_clock(0, 0, 0, 0);
    return ctrl_clock(1, 1, 0, CTRL_TARGET + err);
}

/* The decision rule of section "Control law", written out here: band = D + hyst while
 * settled_o (left by the previous decision) is high, D otherwise; attack above the band,
 * decay below it, in band otherwise. Each edge case starts from the settled state it needs
 * (an in-band window at err 0 to settle, a clip event to leave it) and checks the decision
 * and the settled_o it leaves. Returns the number of cases. */
static int check_decisions(void)
{
    static const int configs[][2] = {{24, 8}, {0, 0}, {1, 5}, {255, 0}, {8, 16}, {40, 48}, {0, 7}};
    int cfg_idx, cases = 0;
    char msg[200];
    for (cfg_idx = 0; cfg_idx < (int)(sizeof configs / sizeof configs[0]); cfg_idx++) {
        int dead_band = configs[cfg_idx][0], hyst = configs[cfg_idx][1];
        int errs[8], state, idx;
        errs[0] = dead_band;
        errs[1] = -dead_band;
        errs[2] = dead_band + 1;
        errs[3] = -dead_band - 1;
        errs[4] = dead_band + hyst;
        errs[5] = -dead_band - hyst;
        errs[6] = dead_band + hyst + 1;
        errs[7] = -dead_band - hyst - 1;
        check(agcm_config(CTRL_INST, 16, 10, 64, 0, 63, 32, dead_band, hyst, 6, 2, 6, 4),
              "decision configuration legal");
        agcm_ctrl_step(CTRL_INST, 0, 0, 0, 0, 0, 0, CTRL_TARGET);
        ctrl_clock(0, 0, 0, 0); /* enable edge: the target is latched */
        for (state = 0; state < 2; state++) {
            for (idx = 0; idx < 8; idx++) {
                int band = state ? dead_band + hyst : dead_band;
                int err = errs[idx];
                int expect = err > band ? AGCM_DEC_ATTACK
                                        : err < -band ? AGCM_DEC_DECAY : AGCM_DEC_INBAND;
                int got, settled_before;
                if (state)
                    ctrl_event(0);
                else
                    ctrl_clock(1, 0, 1, 0); /* clip event: settled_o low */
                settled_before = ctrl_settled();
                got = ctrl_event(err);
                snprintf(msg, sizeof msg,
                         "D %d hyst %d settled %d err %d: decision %d, expected %d, settled_o %d",
                         dead_band, hyst, settled_before, err, got, expect, ctrl_settled());
                check(settled_before == state && got == expect &&
                          ctrl_settled() == (expect == AGCM_DEC_INBAND),
                      msg);
                cases++;
            }
        }
        /* enable low clears settled_o: after it the narrow band applies again */
        ctrl_event(0);
        agcm_ctrl_step(CTRL_INST, 0, 0, 0, 0, 0, 0, CTRL_TARGET);
        check(!ctrl_settled(), "settled_o low with enable low");
        ctrl_clock(0, 0, 0, 0);
        snprintf(msg, sizeof msg, "D %d hyst %d: band after an enable low period", dead_band, hyst);
        check(ctrl_event(dead_band + 1) == AGCM_DEC_ATTACK, msg);
        cases++;
        /* hold: no decision, settled_o kept */
        ctrl_event(0);
        agcm_ctrl_step(CTRL_INST, 1, 1, 0, CTRL_TARGET + dead_band + hyst + 1, 1, 1, CTRL_TARGET);
        check(agcm_ctrl_decision(CTRL_INST) == AGCM_DEC_NONE && ctrl_settled(),
              "hold: no decision, settled_o kept");
        cases++;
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
                        clip_max);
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
        printf("decisions: %d band edge cases (err = +-D, +-(D + 1), +-(D + hyst), +-(D + hyst + "
               "1), settled and not) over 7 configurations\n",
               cases);
        check(cases == 7 * 18, "every decision case ran");
    }

    if (errors) {
        printf("TEST FAILED: %d errors\n", errors);
        return 1;
    }
    printf("TEST PASSED\n");
    return 0;
}

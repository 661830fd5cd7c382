/* agc_loop reference model: the DPI-C interface (agc_loop specification, "Verification").
 * Clock-stepped, bit-true units and block, the bench's analog gain stage and ADC, and the
 * seeded test signal. Instances are numbered 0 .. AGCM_INST_N-1, each with its own
 * configuration. DPI-C types: int is int, longint is long long, real is double. */
#ifndef AGCM_H
#define AGCM_H

#ifdef __cplusplus
extern "C" {
#endif

#define AGCM_INST_N 16

/* Decisions of the controller (agc_dec_e). */
#define AGCM_DEC_NONE    0
#define AGCM_DEC_CLIP    1
#define AGCM_DEC_ATTACK  2
#define AGCM_DEC_DECAY   3
#define AGCM_DEC_INBAND  4
#define AGCM_DEC_ACQUIRE 5

/* Configuration of an instance (agc_cfg_t, its fields in order); returns 1 when the fields
 * are legal (ranges and constraints of section "Configuration"). */
int agcm_config(int inst, int clks_per_sample, int win_log2, int blank_len, int gain_min,
                int gain_max, int gain_init, int dead_band, int hyst, int attack_step,
                int decay_step, int clip_step, int clip_max, int db_per_code, int acq_thresh,
                int acq_gain, int acq_max_step, int hold_max, int rssi_offset);
/* acq_recip = round(2^10 * acq_gain / (16 * db_per_code)) */
int agcm_acq_recip(int acq_gain, int db_per_code);
/* Asynchronous reset of every unit of an instance. */
void agcm_reset(int inst);

/* Level converter: level of energy E over a window of 2^win_log2, 1/16 dB. */
int agcm_level(long long energy, int win_log2);
int agcm_db_exp(int octave);
int agcm_db_mant(int mantissa);

/* Front end alone: one clock; outputs of the clock after it. */
void agcm_front_step(int inst, int clear, int smp_valid, int smp_i, int smp_q);
/* valid[0] full_scale[1] clip[2] overrun[3] i[15:4] q[27:16] */
int agcm_front_out(int inst);

/* Hold timeout alone: one clock with the front end's sample valid of that clock; the
 * effective hold of the clock being driven (combinational), the sticky flag after the last
 * step, the count of samples under the current hold. */
void agcm_hold_step(int inst, int clear, int smp_valid, int hold);
int agcm_hold_eff(int inst, int hold);
int agcm_hold_tmo(int inst);
int agcm_hold_count(int inst);

/* Meter and level converter: one clock with the front end's sample of that clock; hold is
 * the effective hold, restart the controller's restart_o of that clock. */
void agcm_meter_step(int inst, int smp_valid, int smp_i, int smp_q, int full_scale, int enable,
                     int hold, int restart);
/* multiplier request: valid[0] a[12:1] b[24:13] (a, b as 12-bit two's complement) */
int agcm_meter_req(int inst);
/* meas_o: returns valid; flags win_end[0] clip_over[1] */
int agcm_meter_meas(int inst, int *flags, long long *energy);
/* lvl_o: returns valid; flags win_end[0] clip_over[1] */
int agcm_meter_lvl(int inst, int *flags, int *level);
/* classification of the last accepted sample (agc_kind_e), -1 before the first */
int agcm_meter_kind(int inst);

/* Controller alone: one clock with lvl_i of that clock (hold: the effective hold). */
int agcm_ctrl_clear(int inst, int enable);                     /* clear_o of the clock driven */
int agcm_ctrl_restart(int inst, int enable, int hold, int load); /* restart_o of it */
void agcm_ctrl_step(int inst, int lvl_valid, int win_end, int clip_over, int level, int enable,
                    int hold, int target, int load, int load_gain);
/* gain[5:0] gain_upd[6] settled[7] level[18:8] level_valid[19] at_min[20] at_max[21] */
int agcm_ctrl_out(int inst);
/* rssi_valid[13] load_clamp[14]; model state: acq_win[16], the window of the last
 * level_valid held a full-scale sample[17], low_q[20]; bits 12:0 are 0 */
int agcm_ctrl_out_ext(int inst);
/* rssi of the last level_valid, exact (1/16 dB, signed); the block's as well */
int agcm_ctrl_rssi(int inst);
int agcm_ctrl_decision(int inst); /* decision of the last stepped clock (AGCM_DEC_*) */
int agcm_ctrl_delta(int inst);    /* its code change, registered for the commit clock */
/* the proportional step of an error (1/16 dB) in the instance's configuration */
int agcm_prop_step(int inst, int err);

/* The whole block: one clock with the block's inputs; outputs of the clock after it.
 * Returns the decision taken in that clock (AGCM_DEC_*). */
int agcm_top_step(int inst, int smp_valid, int smp_i, int smp_q, int enable, int hold,
                  int target, int load, int load_gain);
/* agcm_ctrl_out's layout, plus clip[22] overrun[23], and front end's sample valid[24] (the
 * clock presented is frame cycle 0 of an accepted sample) */
int agcm_top_out(int inst);
/* agcm_ctrl_out_ext's layout plus hold_tmo[15]; restart_o[18] and the effective hold[19] of
 * the last stepped clock */
int agcm_top_out_ext(int inst);
int agcm_top_decision(int inst);

/* Seeds: 32-bit FNV-1a of a name. */
unsigned int agcm_seed(const char *name);

/* Analog gain stage and ADC of section "Control law" plus the seeded test signal: a
 * complex tone of seeded frequency and phase with white noise snr_db below it, at
 * level_db (mean power in dB re 1 LSB^2 at the ADC at gain code 32). */
void agcm_chan_init(unsigned int seed, double gain_err, int gain_code, double level_db,
                    double snr_db);
void agcm_chan_level(double level_db);           /* input level from the next sample on */
void agcm_chan_gain(int gain_code);              /* gain_upd_o with this code */
int agcm_chan_sample(void);                      /* next ADC sample, {Q[11:0], I[11:0]} */
/* an outside sample, offset_db above the stage's input, through the stage and the ADC */
int agcm_chan_sample_of(int smp_i, int smp_q, double offset_db);
double agcm_chan_gain_db(int gain_code);         /* G(code) - G(32) */
double agcm_chan_now_db(void);                   /* the stage's gain now, re code 32 */
double agcm_chan_true_db(void);                  /* true mean power at the ADC now */
double agcm_chan_settled_db(int gain_code);      /* true power at the ADC at a settled code */
int agcm_chan_moving(void);                      /* the stage is inside a transition */

/* Noise-like signals in place of the tone (after agcm_chan_init, which selects the tone):
 * returns 0 for an unknown kind. The level stays the signal's mean power. */
#define AGCM_SIG_TONE  0 /* complex tone, white noise snr_db below it */
#define AGCM_SIG_NOISE 1 /* complex white Gaussian noise */
#define AGCM_SIG_OFDM  2 /* OFDM-like frames back to back, white noise snr_db below them */
int agcm_chan_signal(int kind);
/* Mains switching transients on top of the signal, one every period samples (+-8; 0 none),
 * their peak levels over the signal's mean power shifted by offset_db. */
void agcm_chan_transients(int period, double offset_db);
/* The classes drawn from (bit 0 impulse, bit 1 ringing, bit 2 burst; all three by default,
 * and after agcm_chan_init). */
void agcm_chan_transient_classes(int mask);
int agcm_chan_in_transient(void);                /* the last sample carried a transient */
#define AGCM_COUNT_FRAMES     0
#define AGCM_COUNT_SYMBOLS    1
#define AGCM_COUNT_TRANSIENTS 2
#define AGCM_COUNT_IMPULSES   3
#define AGCM_COUNT_RINGINGS   4
#define AGCM_COUNT_BURSTS     5
long long agcm_chan_count(int what);             /* frames, symbols, transients sent */

#ifdef __cplusplus
}
#endif

#endif

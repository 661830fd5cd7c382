/* volley-sync reference model: the DPI-C interface (specification, "Reference model").
 * Frame and channel generator, bit-true estimator, double-precision scorer.
 * DPI-C types: int is int, int unsigned is unsigned int, longint is long long,
 * real is double, string is const char *. */
#ifndef VSM_H
#define VSM_H

#ifdef __cplusplus
extern "C" {
#endif

/* Event mask of a sample; the comment gives the frame cycle the RTL shows it in. */
#define VSM_EV_DET_RISE (1u << 0) /* det_o rises, cycle 36 */
#define VSM_EV_DET_FALL (1u << 1) /* det_o falls, cycle 36 */
#define VSM_EV_CFO      (1u << 2) /* cfo_valid_o rises, cycle 70 */
#define VSM_EV_FREEZE   (1u << 3) /* frozen_o rises, cycle 5 */
#define VSM_EV_SYM      (1u << 4) /* sym_start_o pulse, cycle 1 */
#define VSM_EV_TIMEOUT  (1u << 5)
#define VSM_EV_REJECT   (1u << 6)
#define VSM_EV_RAN      (1u << 7)
#define VSM_EV_RESTART  (1u << 8)
#define VSM_EV_CLIP     (1u << 9)
#define VSM_EV_EDGE     (1u << 10) /* an edge rejection was counted on this result */

/* Seeds and generator */
unsigned int vsm_seed(const char *name);
int vsm_gen_frame(unsigned int seed, double snr_db, double cfo_spacings, double rms, int lead_in,
                  int n_payload, int n_taps);
int vsm_gen_noise(unsigned int seed, double rms, int n);
int vsm_gen_tone(double cfo_spacings, double rms, int n);
/* the short section alone, then noise: coarse triggers, the fine check must fail */
int vsm_gen_short_only(unsigned int seed, double snr_db, double cfo_spacings, double rms, int lead_in,
                       int tail);
/* mains switching transients: a train of count transients of class cls (0 impulse,
 * 1 ringing, 2 burst, 3 none: plain noise of the same length) on noise of rms per
 * component; a frame after one transient whose last sample lies gap samples before
 * the short section, its level over the frame's noise floor */
int vsm_gen_transients(unsigned int seed, int cls, int count, double rms, int lead_in);
int vsm_gen_frame_after(unsigned int seed, double snr_db, double cfo_spacings, double rms, int lead_in,
                        int n_payload, int n_taps, int cls, int gap);
/* truth of transient k of the stream; returns its class, -1 if there is none */
int vsm_gen_transient_info(int k, int *start, int *len, double *level_db, double *tau, double *freq);
int vsm_gen_sample(int k); /* {Q[11:0], I[11:0]} in bits 23..0 */
/* Fixed preamble, off by default: with on != 0 every later frame takes its short
 * symbol and element C from preamble_seed (the same for every frame) and its
 * payload, taps and noise from its own seed. */
void vsm_gen_fixed_preamble(int on, unsigned int preamble_seed);
/* Truth of the latest frame: the QPSK symbol at bin (0 .. 511) of element C (part 0)
 * or of payload symbol part (1 ..): bit 0 the sign of I, bit 1 of Q (1 = negative),
 * -1 off the used subcarriers; the tap at delay d (0 .. 7). */
int vsm_gen_symbol(int part, int bin);
void vsm_gen_tap(int d, double *re, double *im);
int vsm_gen_boundary(void);
double vsm_gen_cfo(void);

/* Bit-true estimator */
void vsm_est_reset(void);
void vsm_est_arm(int thresh);
void vsm_est_overrun(void);
int vsm_est_push(int i, int q);
int vsm_est_events(int idx);
int vsm_est_sums(int idx, long long *p_re, long long *p_im, long long *r);
int vsm_est_result(int idx, long long *mag, int *ang, long long *thr, long long *rsc, int *cmp);
int vsm_est_state(void);
int vsm_est_cfo(void);
int vsm_est_boundary(void);
int vsm_est_peak(void);
int vsm_est_last(void);
int vsm_est_nbytes(void);
int vsm_est_byte(int k);

/* CORDIC, bit-true */
void vsm_cordic_vec(long long x, long long y, long long *mag, long long *yres, int *ang);
void vsm_cordic_rot(long long x, long long y, int ang, long long *xo, long long *yo, int *zres);
int vsm_thk(int thresh);

/* Double-precision Schmidl-Cox scorer on the current generated stream */
int vsm_score(int thresh, double *b_est, double *cfo_est);

#ifdef __cplusplus
}
#endif

#endif

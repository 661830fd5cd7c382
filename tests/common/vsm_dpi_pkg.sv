// DPI-C imports of the C reference model (specification, "Reference model").
// Angles are 16-bit values in the low bits of an int; samples are {Q, I}.

package vsm_dpi_pkg;

  localparam int unsigned VSM_EV_DET_RISE = 32'h001;
  localparam int unsigned VSM_EV_DET_FALL = 32'h002;
  localparam int unsigned VSM_EV_CFO = 32'h004;
  localparam int unsigned VSM_EV_FREEZE = 32'h008;
  localparam int unsigned VSM_EV_SYM = 32'h010;
  localparam int unsigned VSM_EV_TIMEOUT = 32'h020;
  localparam int unsigned VSM_EV_REJECT = 32'h040;
  localparam int unsigned VSM_EV_RAN = 32'h080;
  localparam int unsigned VSM_EV_RESTART = 32'h100;
  localparam int unsigned VSM_EV_CLIP = 32'h200;
  localparam int unsigned VSM_EV_EDGE = 32'h400;

  // Transient classes of vsm_gen_transients and vsm_gen_frame_after.
  localparam int VSM_TR_IMPULSE = 0;
  localparam int VSM_TR_RINGING = 1;
  localparam int VSM_TR_BURST = 2;
  localparam int VSM_TR_NONE = 3;

  import "DPI-C" function int unsigned vsm_seed(input string name);
  import "DPI-C" function int vsm_gen_frame(
    input int unsigned seed,
    input real snr_db,
    input real cfo_spacings,
    input real rms,
    input int lead_in,
    input int n_payload,
    input int n_taps
  );
  import "DPI-C" function int vsm_gen_noise(
    input int unsigned seed,
    input real rms,
    input int n
  );
  import "DPI-C" function int vsm_gen_tone(
    input real cfo_spacings,
    input real rms,
    input int  n
  );
  import "DPI-C" function int vsm_gen_short_only(
    input int unsigned seed,
    input real snr_db,
    input real cfo_spacings,
    input real rms,
    input int lead_in,
    input int tail
  );
  import "DPI-C" function int vsm_gen_transients(
    input int unsigned seed,
    input int cls,
    input int count,
    input real rms,
    input int lead_in
  );
  import "DPI-C" function int vsm_gen_frame_after(
    input int unsigned seed,
    input real snr_db,
    input real cfo,
    input real rms,
    input int lead_in,
    input int n_payload,
    input int n_taps,
    input int cls,
    input int gap
  );
  import "DPI-C" function int vsm_gen_transient_info(
    input  int  k,
    output int  start,
    output int  len,
    output real level_db,
    output real tau,
    output real freq
  );
  import "DPI-C" function int vsm_gen_sample(input int k);
  import "DPI-C" function int vsm_gen_boundary();
  import "DPI-C" function real vsm_gen_cfo();

  import "DPI-C" function void vsm_est_reset();
  import "DPI-C" function void vsm_est_arm(input int thresh);
  import "DPI-C" function void vsm_est_overrun();
  import "DPI-C" function int vsm_est_push(
    input int i,
    input int q
  );
  import "DPI-C" function int vsm_est_events(input int idx);
  import "DPI-C" function int vsm_est_sums(
    input int idx,
    output longint p_re,
    output longint p_im,
    output longint r
  );
  import "DPI-C" function int vsm_est_result(
    input int idx,
    output longint mag,
    output int ang,
    output longint thr,
    output longint rsc,
    output int cmp
  );
  import "DPI-C" function int vsm_est_state();
  import "DPI-C" function int vsm_est_cfo();
  import "DPI-C" function int vsm_est_boundary();
  import "DPI-C" function int vsm_est_peak();
  import "DPI-C" function int vsm_est_last();
  import "DPI-C" function int vsm_est_nbytes();
  import "DPI-C" function int vsm_est_byte(input int k);

  import "DPI-C" function void vsm_cordic_vec(
    input longint x,
    input longint y,
    output longint mag,
    output longint yres,
    output int ang
  );
  import "DPI-C" function void vsm_cordic_rot(
    input longint x,
    input longint y,
    input int ang,
    output longint xo,
    output longint yo,
    output int zres
  );
  import "DPI-C" function int vsm_thk(input int thresh);

  import "DPI-C" function int vsm_score(
    input  int  thresh,
    output real b_est,
    output real cfo_est
  );

endpackage

// DPI-C imports of the agc_loop reference model (agc_loop specification, "Verification"):
// the clock-stepped units and block, the analog gain stage with its ADC, and seeds; and
// the configuration of a model instance from an agc_cfg_t.

package agcm_dpi_pkg;
  import agc_pkg::*;

  localparam int AGCM_DEC_NONE = 0;
  localparam int AGCM_DEC_CLIP = 1;
  localparam int AGCM_DEC_ATTACK = 2;
  localparam int AGCM_DEC_DECAY = 3;
  localparam int AGCM_DEC_INBAND = 4;
  localparam int AGCM_DEC_ACQUIRE = 5;

  // Test signals of the analog stage's model (agcm.h).
  localparam int AGCM_SIG_TONE = 0;
  localparam int AGCM_SIG_NOISE = 1;
  localparam int AGCM_SIG_OFDM = 2;
  localparam int AGCM_COUNT_FRAMES = 0;
  localparam int AGCM_COUNT_SYMBOLS = 1;
  localparam int AGCM_COUNT_TRANSIENTS = 2;
  localparam int AGCM_COUNT_IMPULSES = 3;
  localparam int AGCM_TR_IMPULSE = 1;  // class masks of agcm_chan_transient_classes
  localparam int AGCM_TR_RINGING = 2;
  localparam int AGCM_TR_BURST = 4;

  import "DPI-C" function int agcm_config(
    input int inst,
    input int clks_per_sample,
    input int win_log2,
    input int blank_len,
    input int gain_min,
    input int gain_max,
    input int gain_init,
    input int dead_band,
    input int hyst,
    input int attack_step,
    input int decay_step,
    input int clip_step,
    input int clip_max,
    input int db_per_code,
    input int acq_thresh,
    input int acq_gain,
    input int acq_max_step,
    input int hold_max,
    input int rssi_offset
  );
  import "DPI-C" function int agcm_acq_recip(
    input int acq_gain,
    input int db_per_code
  );
  import "DPI-C" function void agcm_reset(input int inst);
  import "DPI-C" function int agcm_level(
    input longint energy,
    input int win_log2
  );

  import "DPI-C" function void agcm_front_step(
    input int inst,
    input int clear,
    input int smp_valid,
    input int smp_i,
    input int smp_q
  );
  import "DPI-C" function int agcm_front_out(input int inst);

  import "DPI-C" function void agcm_hold_step(
    input int inst,
    input int clear,
    input int smp_valid,
    input int hold
  );
  import "DPI-C" function int agcm_hold_eff(
    input int inst,
    input int hold
  );
  import "DPI-C" function int agcm_hold_tmo(input int inst);
  import "DPI-C" function int agcm_hold_count(input int inst);

  import "DPI-C" function void agcm_meter_step(
    input int inst,
    input int smp_valid,
    input int smp_i,
    input int smp_q,
    input int full_scale,
    input int enable,
    input int hold,
    input int restart
  );
  import "DPI-C" function int agcm_meter_req(input int inst);
  import "DPI-C" function int agcm_meter_meas(
    input int inst,
    output int flags,
    output longint energy
  );
  import "DPI-C" function int agcm_meter_lvl(
    input  int inst,
    output int flags,
    output int level
  );
  import "DPI-C" function int agcm_meter_kind(input int inst);

  import "DPI-C" function int agcm_ctrl_clear(
    input int inst,
    input int enable
  );
  import "DPI-C" function int agcm_ctrl_restart(
    input int inst,
    input int enable,
    input int hold,
    input int load
  );
  import "DPI-C" function void agcm_ctrl_step(
    input int inst,
    input int lvl_valid,
    input int win_end,
    input int clip_over,
    input int level,
    input int enable,
    input int hold,
    input int target,
    input int load,
    input int load_gain
  );
  import "DPI-C" function int agcm_ctrl_out(input int inst);
  import "DPI-C" function int agcm_ctrl_out_ext(input int inst);
  import "DPI-C" function int agcm_ctrl_rssi(input int inst);
  import "DPI-C" function int agcm_ctrl_decision(input int inst);
  import "DPI-C" function int agcm_ctrl_delta(input int inst);
  import "DPI-C" function int agcm_prop_step(
    input int inst,
    input int err
  );

  import "DPI-C" function int agcm_top_step(
    input int inst,
    input int smp_valid,
    input int smp_i,
    input int smp_q,
    input int enable,
    input int hold,
    input int target,
    input int load,
    input int load_gain
  );
  import "DPI-C" function int agcm_top_out(input int inst);
  import "DPI-C" function int agcm_top_out_ext(input int inst);
  import "DPI-C" function int agcm_top_decision(input int inst);

  import "DPI-C" function int unsigned agcm_seed(input string name);

  import "DPI-C" function void agcm_chan_init(
    input int unsigned seed,
    input real gain_err,
    input int gain_code,
    input real level_db,
    input real snr_db
  );
  import "DPI-C" function void agcm_chan_level(input real level_db);
  import "DPI-C" function void agcm_chan_gain(input int gain_code);
  import "DPI-C" function int agcm_chan_sample();
  import "DPI-C" function int agcm_chan_sample_of(
    input int  smp_i,
    input int  smp_q,
    input real offset_db
  );
  import "DPI-C" function real agcm_chan_gain_db(input int gain_code);
  import "DPI-C" function real agcm_chan_now_db();
  import "DPI-C" function real agcm_chan_true_db();
  import "DPI-C" function real agcm_chan_settled_db(input int gain_code);
  import "DPI-C" function int agcm_chan_moving();
  import "DPI-C" function int agcm_chan_signal(input int kind);
  import "DPI-C" function void agcm_chan_transients(
    input int  period,
    input real offset_db
  );
  import "DPI-C" function void agcm_chan_transient_classes(input int mask);
  import "DPI-C" function int agcm_chan_in_transient();
  import "DPI-C" function longint agcm_chan_count(input int what);

  // Configure model instance inst with every field of cfg; 1 when the model finds it legal.
  function automatic int model_config(input int inst, input agc_cfg_t cfg);
    return agcm_config(
        inst,
        int'(cfg.clks_per_sample),
        int'(cfg.win_log2),
        int'(cfg.blank_len),
        int'(cfg.gain_min),
        int'(cfg.gain_max),
        int'(cfg.gain_init),
        int'(cfg.dead_band),
        int'(cfg.hyst),
        int'(cfg.attack_step),
        int'(cfg.decay_step),
        int'(cfg.clip_step),
        int'(cfg.clip_max),
        int'(cfg.db_per_code),
        int'(cfg.acq_thresh),
        int'(cfg.acq_gain),
        int'(cfg.acq_max_step),
        int'(cfg.hold_max),
        cfg.rssi_offset
    );
  endfunction

endpackage

// DPI-C imports of the agc_loop reference model (agc_loop specification, "Verification"):
// the clock-stepped units and block, the analog gain stage with its ADC, and seeds.

package agcm_dpi_pkg;

  localparam int AGCM_DEC_NONE = 0;
  localparam int AGCM_DEC_CLIP = 1;
  localparam int AGCM_DEC_ATTACK = 2;
  localparam int AGCM_DEC_DECAY = 3;
  localparam int AGCM_DEC_INBAND = 4;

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
    input int clip_max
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
  import "DPI-C" function void agcm_ctrl_step(
    input int inst,
    input int lvl_valid,
    input int win_end,
    input int clip_over,
    input int level,
    input int enable,
    input int hold,
    input int target
  );
  import "DPI-C" function int agcm_ctrl_out(input int inst);
  import "DPI-C" function int agcm_ctrl_decision(input int inst);

  import "DPI-C" function int agcm_top_step(
    input int inst,
    input int smp_valid,
    input int smp_i,
    input int smp_q,
    input int enable,
    input int hold,
    input int target
  );
  import "DPI-C" function int agcm_top_out(input int inst);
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

endpackage

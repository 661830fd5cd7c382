// agc_loop package: the configuration struct and its default, the structs passed
// between units as type parameters, the enums, the frame cycles of the pipeline,
// the level converter's tables and the proportional step's reciprocal
// (specification, "Configuration", "Energy meter and level", "Control law").

package agc_pkg;

  // ---------------------------------------------------------------- configuration
  typedef struct packed {
    int unsigned clks_per_sample;
    int unsigned win_log2;
    int unsigned blank_len;
    int unsigned gain_min;
    int unsigned gain_max;
    int unsigned gain_init;
    int unsigned dead_band;
    int unsigned hyst;
    int unsigned attack_step;
    int unsigned decay_step;
    int unsigned clip_step;
    int unsigned clip_max;
    int unsigned db_per_code;
    int unsigned acq_thresh;
    int unsigned acq_gain;
    int unsigned acq_max_step;
    int unsigned hold_max;
    int          rssi_offset;
  } agc_cfg_t;

  localparam agc_cfg_t AGC_CFG_DEFAULT = '{
      clks_per_sample: 16,
      win_log2: 10,
      blank_len: 64,
      gain_min: 0,
      gain_max: 63,
      gain_init: 32,
      dead_band: 36,
      hyst: 32,
      attack_step: 2,
      decay_step: 2,
      clip_step: 10,
      clip_max: 8,
      db_per_code: 16,
      acq_thresh: 48,
      acq_gain: 14,
      acq_max_step: 40,
      hold_max: 0,
      rssi_offset: -512
  };

  // ---------------------------------------------------------------- widths
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned SQ_W = 23;  // one square, at most 2^22, unsigned
  localparam int unsigned ENERGY_W = 36;  // 2^12 samples of at most 2^23
  localparam int unsigned POS_W = 6;
  localparam int unsigned OCT_W = 5;
  localparam int unsigned MANT_W = 4;
  localparam int unsigned LVL_W = 11;
  localparam int unsigned ERR_W = 12;
  localparam int unsigned GAIN_W = 6;
  localparam int unsigned CNT_W = 12;
  localparam int unsigned CLIP_CNT_W = 13;
  localparam int unsigned BLANK_W = 12;
  localparam int unsigned OCT_N = 24;
  localparam int unsigned MANT_N = 16;
  localparam int unsigned LVL_MAX = 1110;
  localparam int unsigned RECIP_F = 10;
  localparam int unsigned RECIP_W = 9;
  localparam int unsigned PROP_W = 22;
  localparam int unsigned STEP_W = 8;
  localparam int unsigned HOLD_W = 16;
  localparam int unsigned RSSI_W = 14;
  localparam int unsigned GDB_W = 14;

  // Legal ranges of the configuration (specification, "Configuration").
  localparam int unsigned WIN_LOG2_MIN = 6;
  localparam int unsigned WIN_LOG2_MAX = 12;
  localparam int unsigned CLKS_MIN = 8;
  localparam int unsigned CLKS_MAX = 255;
  localparam int unsigned STEP_MAX = 15;
  localparam int unsigned GAIN_CODE_MAX = 63;
  localparam int unsigned DEAD_BAND_MAX = 255;
  localparam int unsigned HYST_MAX = 255;
  localparam int unsigned COUNT_MAX = 4095;
  localparam int unsigned DBPC_MIN = 4;
  localparam int unsigned DBPC_MAX = 64;
  localparam int unsigned ACQ_THRESH_MAX = 255;
  localparam int unsigned ACQ_GAIN_MAX = 16;
  localparam int unsigned ACQ_STEP_MAX = 63;
  localparam int unsigned HOLD_MAX_MAX = 65535;
  localparam int RSSI_OFFSET_MIN = -1024;
  localparam int RSSI_OFFSET_MAX = 1023;

  // ---------------------------------------------------------------- frame cycles
  localparam int unsigned CYC_MUL_I = 1;
  localparam int unsigned CYC_MUL_Q = 2;
  localparam int unsigned CYC_MEAS = 4;
  localparam int unsigned CYC_DECIDE = 6;
  localparam int unsigned CYC_OUT = 7;
  localparam int unsigned CYC_GAIN = 8;

  // ---------------------------------------------------------------- level tables
  // DB_EXP[o] = round(160 * log10(2) * o): o octaves of mean power in 1/16 dB.
  localparam logic [LVL_W-1:0] DB_EXP[OCT_N] = '{
      11'd0,
      11'd48,
      11'd96,
      11'd144,
      11'd193,
      11'd241,
      11'd289,
      11'd337,
      11'd385,
      11'd433,
      11'd482,
      11'd530,
      11'd578,
      11'd626,
      11'd674,
      11'd722,
      11'd771,
      11'd819,
      11'd867,
      11'd915,
      11'd963,
      11'd1011,
      11'd1060,
      11'd1108
  };

  // DB_MANT[j] = round(80 * (log10(1 + j/16) + log10(1 + (j+1)/16))): the dB
  // midpoint of the mantissas whose four bits below the leading one are j.
  localparam logic [LVL_W-1:0] DB_MANT[MANT_N] = '{
      11'd2,
      11'd6,
      11'd10,
      11'd14,
      11'd17,
      11'd21,
      11'd24,
      11'd27,
      11'd30,
      11'd32,
      11'd35,
      11'd38,
      11'd40,
      11'd43,
      11'd45,
      11'd47
  };

  // ---------------------------------------------------------------- enums
  typedef enum logic [1:0] {
    KIND_BLANK = 2'd0,
    KIND_IDLE  = 2'd1,
    KIND_COUNT = 2'd2
  } agc_kind_e;

  typedef enum logic [2:0] {
    DEC_NONE = 3'd0,
    DEC_CLIP = 3'd1,
    DEC_ATTACK = 3'd2,
    DEC_DECAY = 3'd3,
    DEC_INBAND = 3'd4,
    DEC_ACQUIRE = 3'd5
  } agc_dec_e;

  // ---------------------------------------------------------------- structs
  // Accepted sample, valid in frame cycle 0; data held until the next one.
  typedef struct packed {
    logic                       valid;
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    logic                       full_scale;
  } agc_smp_t;

  typedef struct packed {
    logic                       valid;
    logic signed [SAMPLE_W-1:0] a;
    logic signed [SAMPLE_W-1:0] b;
  } agc_mul_req_t;

  typedef struct packed {
    logic                     valid;
    logic signed [PROD_W-1:0] prod;
  } agc_mul_rsp_t;

  // Meter event, frame cycle 4: the window ended, or its clip count exceeded clip_max.
  typedef struct packed {
    logic                valid;
    logic                win_end;
    logic                clip_over;
    logic [ENERGY_W-1:0] energy;
  } agc_meas_t;

  // The same event with its level, frame cycle 6.
  typedef struct packed {
    logic             valid;
    logic             win_end;
    logic             clip_over;
    logic [LVL_W-1:0] level;
  } agc_lvl_t;

  // ---------------------------------------------------------------- derived constants
  // Reciprocal of the proportional step, round(2^RECIP_F * acq_gain / (16 * db_per_code)),
  // computed at elaboration: the hardware multiplies by it with shifts and adds.
  function automatic int unsigned agc_acq_recip(int unsigned acq_gain, int unsigned db_per_code);
    int unsigned den;
    den = 16 * db_per_code;
    if (den == 0) begin
      return 0;
    end
    return ((acq_gain << RECIP_F) + den / 2) / den;
  endfunction

  // ---------------------------------------------------------------- checks
  function automatic bit agc_cfg_legal(agc_cfg_t cfg);
    int unsigned recip;
    recip = agc_acq_recip(cfg.acq_gain, cfg.db_per_code);
    return (cfg.clks_per_sample >= CLKS_MIN) && (cfg.clks_per_sample <= CLKS_MAX) &&
        (cfg.win_log2 >= WIN_LOG2_MIN) && (cfg.win_log2 <= WIN_LOG2_MAX) &&
        (cfg.blank_len <= COUNT_MAX) && (cfg.gain_max <= GAIN_CODE_MAX) &&
        (cfg.gain_min <= cfg.gain_init) && (cfg.gain_init <= cfg.gain_max) &&
        (cfg.dead_band <= DEAD_BAND_MAX) && (cfg.hyst <= HYST_MAX) &&
        (cfg.attack_step >= 1) && (cfg.attack_step <= STEP_MAX) &&
        (cfg.decay_step >= 1) && (cfg.decay_step <= cfg.attack_step) &&
        (cfg.clip_step >= 1) && (cfg.clip_step <= STEP_MAX) && (cfg.clip_max <= COUNT_MAX) &&
        (cfg.db_per_code >= DBPC_MIN) && (cfg.db_per_code <= DBPC_MAX) &&
        (cfg.acq_thresh <= ACQ_THRESH_MAX) && (cfg.acq_gain >= 1) &&
        (cfg.acq_gain <= ACQ_GAIN_MAX) && (cfg.acq_max_step >= 1) &&
        (cfg.acq_max_step <= ACQ_STEP_MAX) && (cfg.hold_max <= HOLD_MAX_MAX) &&
        (cfg.rssi_offset >= RSSI_OFFSET_MIN) && (cfg.rssi_offset <= RSSI_OFFSET_MAX) &&
        (recip >= 1) && ((cfg.dead_band + 1) * recip > (1 << (RECIP_F - 1)));
  endfunction

endpackage

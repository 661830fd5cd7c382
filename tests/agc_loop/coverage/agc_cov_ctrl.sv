// Cover points of the controller, bound into every agc_ctrl: each kind of decision,
// the proportional step at its clamps and in its acquisition window, hysteresis,
// commits clamped at the limits or dropped, loads in every mode (specification,
// "Control law", "Interface").

module agc_cov_ctrl
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG   = AGC_CFG_DEFAULT,
    parameter type      LVL_T = agc_lvl_t
) (
    input logic                     clk,
    input logic                     rst_n,
    input LVL_T                     lvl_i,
    input logic                     enable_i,
    input logic                     hold_i,
    input logic                     load_i,
    input logic                     en_q,
    input logic        [       1:0] load_q,
    input logic                     discard,
    input agc_dec_e                 decision,
    input logic                     settled_q,
    input logic                     acq_win_q,
    input logic                     low_q,
    input logic                     low,
    input logic signed [ ERR_W-1:0] err,
    input logic signed [PROP_W-1:0] neg_prop,
    input logic signed [STEP_W-1:0] delta_q,
    input logic signed [STEP_W-1:0] gain_sum,
    input logic                     commit,
    input logic        [GAIN_W-1:0] gain_q,
    input logic                     load_low,
    input logic                     load_high,
    input logic                     rssi_valid_o,
    input logic signed [RSSI_W-1:0] rssi_o
);

  localparam logic signed [PROP_W-1:0] ACQ_MAX = PROP_W'(CFG.acq_max_step);
  localparam logic signed [PROP_W-1:0] ACQ_MIN = -PROP_W'(CFG.acq_max_step);
  localparam logic signed [ERR_W-1:0] BAND = ERR_W'(CFG.dead_band);
  localparam logic signed [STEP_W-1:0] GAIN_MIN = STEP_W'(CFG.gain_min);
  localparam logic signed [STEP_W-1:0] GAIN_MAX = STEP_W'(CFG.gain_max);

  typedef enum logic [2:0] {
    KIND_CLIP = 3'd0,
    KIND_INBAND = 3'd1,
    KIND_ACQ_UP = 3'd2,
    KIND_ACQ_DOWN = 3'd3,
    KIND_ATTACK = 3'd4,
    KIND_DECAY = 3'd5,
    KIND_OTHER = 3'd6
  } dec_kind_e;

  dec_kind_e kind;
  logic      en_prev_q;

  always_comb begin
    unique case (decision)
      DEC_CLIP:    kind = KIND_CLIP;
      DEC_INBAND:  kind = KIND_INBAND;
      DEC_ACQUIRE: kind = (err < 0) ? KIND_ACQ_UP : KIND_ACQ_DOWN;
      DEC_ATTACK:  kind = KIND_ATTACK;
      DEC_DECAY:   kind = KIND_DECAY;
      default:     kind = KIND_OTHER;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) en_prev_q <= 1'b0;
    else en_prev_q <= en_q;
  end

  covergroup cg_agc_decision;
    cp_kind: coverpoint kind {
      bins clip = {KIND_CLIP};
      bins inband = {KIND_INBAND};
      bins acquire_up = {KIND_ACQ_UP};
      bins acquire_down = {KIND_ACQ_DOWN};
      bins attack = {KIND_ATTACK};
      bins decay = {KIND_DECAY};
    }
  endgroup

  cg_agc_decision decision_cg = new();

  always @(posedge clk) begin
    if (rst_n && (decision != DEC_NONE)) decision_cg.sample();
  end

  // Proportional step: clamped both ways, in the acquisition window, and upward only
  // on the second low window (the first takes a decay).
  c_acq_clamp_up :
  cover property (@(posedge clk) disable iff (!rst_n) decision == DEC_ACQUIRE && neg_prop > ACQ_MAX);
  c_acq_clamp_down :
  cover property (@(posedge clk) disable iff (!rst_n) decision == DEC_ACQUIRE && neg_prop < ACQ_MIN);
  c_acq_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) decision == DEC_ACQUIRE && acq_win_q);
  c_acq_up_second_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      decision == DEC_ACQUIRE && !acq_win_q && low_q && err < 0);
  c_decay_first_low :
  cover property (@(posedge clk) disable iff (!rst_n) decision == DEC_DECAY && low && !low_q);
  // Hysteresis: a settled loop keeps a window beyond the dead band in band.
  c_inband_by_hysteresis :
  cover property (@(posedge clk) disable iff (!rst_n)
      decision == DEC_INBAND && settled_q && (err > BAND || err < -BAND));
  c_decision_after_enable_edge :
  cover property (@(posedge clk) disable iff (!rst_n) decision != DEC_NONE && en_q && !en_prev_q);
  // Commits clamped at the limits, or dropped by hold, disable or a load.
  c_commit_clamped_min :
  cover property (@(posedge clk) disable iff (!rst_n) commit && gain_sum < GAIN_MIN);
  c_clip_at_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      decision == DEC_CLIP && gain_q == GAIN_W'(CFG.gain_min));
  c_commit_clamped_max :
  cover property (@(posedge clk) disable iff (!rst_n) commit && gain_sum > GAIN_MAX);
  c_commit_dropped_hold :
  cover property (@(posedge clk) disable iff (!rst_n) delta_q != '0 && hold_i && !load_i);
  c_commit_dropped_disable :
  cover property (@(posedge clk) disable iff (!rst_n) delta_q != '0 && !enable_i && !load_i);
  c_commit_dropped_load :
  cover property (@(posedge clk) disable iff (!rst_n) delta_q != '0 && load_i);
  c_event_under_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      lvl_i.valid && lvl_i.win_end && hold_i && enable_i && en_q && !discard);
  // Loads with the loop running, in manual mode, under hold, in bursts, clamped, and
  // the events they discard.
  c_load_enabled :
  cover property (@(posedge clk) disable iff (!rst_n) load_i && enable_i && en_q && !hold_i);
  c_load_manual :
  cover property (@(posedge clk) disable iff (!rst_n) load_i && !enable_i);
  c_load_under_hold :
  cover property (@(posedge clk) disable iff (!rst_n) load_i && hold_i);
  c_load_burst :
  cover property (@(posedge clk) disable iff (!rst_n) load_i && load_q[0]);
  c_load_clamp_low :
  cover property (@(posedge clk) disable iff (!rst_n) load_i && load_low);
  c_load_clamp_high :
  cover property (@(posedge clk) disable iff (!rst_n) load_i && load_high);
  c_event_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) lvl_i.valid && discard && !load_i);
  c_rssi_negative :
  cover property (@(posedge clk) disable iff (!rst_n) rssi_valid_o && rssi_o < 0);

endmodule

bind agc_ctrl agc_cov_ctrl #(
    .CFG  (CFG),
    .LVL_T(LVL_T)
) u_cov_ctrl (
    .clk         (clk),
    .rst_n       (rst_n),
    .lvl_i       (lvl_i),
    .enable_i    (enable_i),
    .hold_i      (hold_i),
    .load_i      (load_i),
    .en_q        (en_q),
    .load_q      (load_q),
    .discard     (discard),
    .decision    (decision),
    .settled_q   (settled_q),
    .acq_win_q   (acq_win_q),
    .low_q       (low_q),
    .low         (low),
    .err         (err),
    .neg_prop    (neg_prop),
    .delta_q     (delta_q),
    .gain_sum    (gain_sum),
    .commit      (commit),
    .gain_q      (gain_q),
    .load_low    (load_low),
    .load_high   (load_high),
    .rssi_valid_o(rssi_valid_o),
    .rssi_o      (rssi_o)
);

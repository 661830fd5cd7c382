// agc_loop top level: automatic gain control of the analog front end from the
// energy of the I/Q sample stream, with host gain loads, a hold timeout and an RSSI.
// Instances and wiring only; see the specification, chapter "agc_loop", "Units".

module agc_loop
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG = AGC_CFG_DEFAULT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       smp_valid_i,
    input  logic signed [SAMPLE_W-1:0] smp_i_i,
    input  logic signed [SAMPLE_W-1:0] smp_q_i,
    input  logic                       enable_i,
    input  logic                       hold_i,
    input  logic        [   LVL_W-1:0] target_i,
    input  logic                       load_i,
    input  logic        [  GAIN_W-1:0] load_gain_i,
    output logic        [  GAIN_W-1:0] gain_o,
    output logic                       gain_upd_o,
    output logic                       settled_o,
    output logic        [   LVL_W-1:0] level_o,
    output logic                       level_valid_o,
    output logic signed [  RSSI_W-1:0] rssi_o,
    output logic                       rssi_valid_o,
    output logic                       at_min_o,
    output logic                       at_max_o,
    output logic                       clip_o,
    output logic                       overrun_o,
    output logic                       load_clamp_o,
    output logic                       hold_tmo_o
);

  // An illegal configuration stops elaboration (specification, "Configuration").
  if (!agc_cfg_legal(CFG)) begin : g_cfg_check
    $error("agc_loop: configuration outside its legal range");
  end

  logic         clear;
  logic         restart;
  logic         hold;
  agc_smp_t     smp;
  agc_mul_req_t mul_req;
  agc_mul_rsp_t mul_rsp;
  agc_meas_t    meas;
  agc_lvl_t     lvl;

  agc_front #(
      .CFG  (CFG),
      .SMP_T(agc_smp_t)
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear),
      .smp_valid_i(smp_valid_i),
      .smp_i_i    (smp_i_i),
      .smp_q_i    (smp_q_i),
      .smp_o      (smp),
      .clip_o     (clip_o),
      .overrun_o  (overrun_o)
  );

  agc_hold #(
      .CFG(CFG)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear),
      .smp_valid_i(smp.valid),
      .hold_i     (hold_i),
      .hold_o     (hold),
      .tmo_o      (hold_tmo_o)
  );

  agc_meter #(
      .CFG   (CFG),
      .SMP_T (agc_smp_t),
      .MREQ_T(agc_mul_req_t),
      .MRSP_T(agc_mul_rsp_t),
      .MEAS_T(agc_meas_t)
  ) u_meter (
      .clk      (clk),
      .rst_n    (rst_n),
      .smp_i    (smp),
      .enable_i (enable_i),
      .hold_i   (hold),
      .restart_i(restart),
      .mul_req_o(mul_req),
      .mul_rsp_i(mul_rsp),
      .meas_o   (meas)
  );

  agc_mul #(
      .MREQ_T(agc_mul_req_t),
      .MRSP_T(agc_mul_rsp_t)
  ) u_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(mul_req),
      .rsp_o(mul_rsp)
  );

  agc_log #(
      .CFG   (CFG),
      .MEAS_T(agc_meas_t),
      .LVL_T (agc_lvl_t)
  ) u_log (
      .clk   (clk),
      .rst_n (rst_n),
      .meas_i(meas),
      .lvl_o (lvl)
  );

  agc_ctrl #(
      .CFG  (CFG),
      .LVL_T(agc_lvl_t)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .lvl_i        (lvl),
      .enable_i     (enable_i),
      .hold_i       (hold),
      .target_i     (target_i),
      .load_i       (load_i),
      .load_gain_i  (load_gain_i),
      .clear_o      (clear),
      .restart_o    (restart),
      .gain_o       (gain_o),
      .gain_upd_o   (gain_upd_o),
      .settled_o    (settled_o),
      .level_o      (level_o),
      .level_valid_o(level_valid_o),
      .rssi_o       (rssi_o),
      .rssi_valid_o (rssi_valid_o),
      .at_min_o     (at_min_o),
      .at_max_o     (at_max_o),
      .load_clamp_o (load_clamp_o)
  );

  // ---- assertions
`ifndef SYNTHESIS
  // A change by the loop (a restart without a load) never comes while the meter is
  // blanking: every event comes from a counted sample, and a change restarts the
  // meter before the next one is classified.
  a_change_outside_blanking :
  assert property (@(posedge clk) disable iff (!rst_n) restart && !load_i |-> u_meter.blank_q == '0)
  else $error("agc_loop: gain change by the loop during blanking");
`endif

endmodule

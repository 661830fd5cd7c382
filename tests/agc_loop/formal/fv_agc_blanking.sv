// Proof harness of the whole agc_loop: a change by the loop never comes while the
// meter blanks, the blanking covers exactly blank_len accepted samples after every
// change or load, and no change while held (agc_loop, "Proofs"). Inputs are free.

module fv_agc_blanking
  import agc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       smp_valid_i,
    input logic signed [SAMPLE_W-1:0] smp_i_i,
    input logic signed [SAMPLE_W-1:0] smp_q_i,
    input logic                       enable_i,
    input logic                       hold_i,
    input logic        [   LVL_W-1:0] target_i,
    input logic                       load_i,
    input logic        [  GAIN_W-1:0] load_gain_i
);

  localparam agc_cfg_t CFG = AGC_CFG_DEFAULT;
  localparam logic [BLANK_W-1:0] BLANK_LEN = BLANK_W'(CFG.blank_len);
  localparam int unsigned PACE_W = $clog2(CFG.clks_per_sample + 1);

  logic        [GAIN_W-1:0] gain;
  logic                     gain_upd;
  logic                     settled;
  logic        [ LVL_W-1:0] level;
  logic                     level_valid;
  logic signed [RSSI_W-1:0] rssi;
  logic                     rssi_valid;
  logic                     at_min;
  logic                     at_max;
  logic                     clip;
  logic                     overrun;
  logic                     load_clamp;
  logic                     hold_tmo;

  agc_loop #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid_i  (smp_valid_i),
      .smp_i_i      (smp_i_i),
      .smp_q_i      (smp_q_i),
      .enable_i     (enable_i),
      .hold_i       (hold_i),
      .target_i     (target_i),
      .load_i       (load_i),
      .load_gain_i  (load_gain_i),
      .gain_o       (gain),
      .gain_upd_o   (gain_upd),
      .settled_o    (settled),
      .level_o      (level),
      .level_valid_o(level_valid),
      .rssi_o       (rssi),
      .rssi_valid_o (rssi_valid),
      .at_min_o     (at_min),
      .at_max_o     (at_max),
      .clip_o       (clip),
      .overrun_o    (overrun),
      .load_clamp_o (load_clamp),
      .hold_tmo_o   (hold_tmo)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- reference
  // Blanking: blank_len accepted samples after every meter restart; the last clock's
  // inputs and gain.
  logic [BLANK_W-1:0] ref_blank_q;
  logic               started_q;
  logic               hold1_q;
  logic               ld1_q;
  logic [ GAIN_W-1:0] gain_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_blank_q <= '0;
      started_q   <= 1'b0;
      hold1_q     <= 1'b0;
      ld1_q       <= 1'b0;
      gain_prev_q <= GAIN_W'(CFG.gain_init);
    end else begin
      if (dut.restart) ref_blank_q <= BLANK_LEN;
      else if (dut.smp.valid && (ref_blank_q != '0)) ref_blank_q <= ref_blank_q - 1'b1;
      started_q   <= 1'b1;
      hold1_q     <= hold_i;
      ld1_q       <= load_i;
      gain_prev_q <= gain;
    end
  end

  // ---------------------------------------------------------------- properties
  // A change by the loop (a meter restart without a load) never comes while the
  // meter blanks.
  a_change_outside_blanking :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut.restart && !load_i && (dut.u_meter.blank_q != '0)));
  // No sample is measured within blank_len accepted samples of a restart.
  a_no_count_while_blanking :
  assert property (@(posedge clk) disable iff (!rst_n) !(dut.u_meter.counted && (ref_blank_q != '0)));
  // No change but by a load while hold_i is high (no timeout configured).
  a_no_change_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && hold1_q && !ld1_q && (gain != gain_prev_q)));
  a_gain_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(gain) >= int'(CFG.gain_min)) && (int'(gain) <= int'(CFG.gain_max)));

  // ---------------------------------------------------------------- strengthening
  // The sample frame: the pacing counter counts the clocks of the frame in flight,
  // the meter's stages, the converter's two and the commit clock follow it, and a
  // counted sample in flight means no restart since it was counted.
  a_inv_blank :
  assert property (@(posedge clk) disable iff (!rst_n) dut.u_meter.blank_q == ref_blank_q);
  a_inv_pace_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut.smp.valid && (dut.u_front.pace_q != PACE_W'(1))));
  a_inv_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.u_meter.stage_q == '0) ||
       ((dut.u_meter.stage_q == 4'b0001) && (dut.u_front.pace_q == PACE_W'(2))) ||
       ((dut.u_meter.stage_q == 4'b0010) && (dut.u_front.pace_q == PACE_W'(3))) ||
       ((dut.u_meter.stage_q == 4'b0100) && (dut.u_front.pace_q == PACE_W'(4))) ||
       ((dut.u_meter.stage_q == 4'b1000) && (dut.u_front.pace_q == PACE_W'(5)))) &&
      ((dut.u_meter.stage_q == '0) || (dut.u_meter.blank_q == '0)));
  a_inv_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut.mul_req.valid && (dut.u_meter.stage_q[1] == 1'b0) && (dut.u_meter.stage_q[2] == 1'b0)));
  a_inv_log1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut.u_log.s1_valid_q && ((dut.u_front.pace_q != PACE_W'(6)) ||
      ((dut.u_meter.blank_q != '0) && !dut.u_ctrl.load_q[0]))));
  a_inv_log2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut.u_log.s2_valid_q && ((dut.u_front.pace_q != PACE_W'(7)) ||
      ((dut.u_meter.blank_q != '0) && (dut.u_ctrl.load_q == '0)))));
  a_inv_delta :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((dut.u_ctrl.delta_q != '0) && ((dut.u_front.pace_q != PACE_W'(8)) ||
      (dut.u_meter.blank_q != '0) || (dut.u_ctrl.load_q != '0))));

endmodule

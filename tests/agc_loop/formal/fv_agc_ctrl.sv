// Proof harness of agc_ctrl: a reference of the control law's rules kept on the
// ports (enable edge and target, loads, settled state, events) and the controller's
// key properties in one-expression form for SymbiYosys (agc_loop, "Proofs").

module fv_agc_ctrl
  import agc_pkg::*;
#(
    // 0: the shipped configuration; 1: narrowed limits, small steps, another stage;
    // 2: the largest gain in dB of the legal range (db_per_code 64, rssi_offset 1023).
    parameter int unsigned CFG_SEL = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              lvl_valid_i,
    input logic              lvl_win_end_i,
    input logic              lvl_clip_over_i,
    input logic [ LVL_W-1:0] lvl_level_i,
    input logic              enable_i,
    input logic              hold_i,
    input logic [ LVL_W-1:0] target_i,
    input logic              load_i,
    input logic [GAIN_W-1:0] load_gain_i
);

  function automatic agc_cfg_t make_cfg();
    agc_cfg_t cfg;
    cfg = AGC_CFG_DEFAULT;
    if (CFG_SEL == 1) begin
      cfg.gain_min     = 8;
      cfg.gain_max     = 56;
      cfg.gain_init    = 20;
      cfg.dead_band    = 20;
      cfg.hyst         = 10;
      cfg.attack_step  = 3;
      cfg.decay_step   = 1;
      cfg.clip_step    = 5;
      cfg.db_per_code  = 24;
      cfg.acq_thresh   = 40;
      cfg.acq_gain     = 16;
      cfg.acq_max_step = 6;
      cfg.rssi_offset  = 100;
    end else if (CFG_SEL == 2) begin
      cfg.db_per_code = 64;
      cfg.rssi_offset = 1023;
    end
    return cfg;
  endfunction

  localparam agc_cfg_t CFG = make_cfg();
  localparam int RECIP = int'(agc_acq_recip(CFG.acq_gain, CFG.db_per_code));
  localparam int GMIN = int'(CFG.gain_min);
  localparam int GMAX = int'(CFG.gain_max);
  localparam int ACQ_MAX = int'(CFG.acq_max_step);
  localparam int FIXED_MAX = (CFG.attack_step > CFG.decay_step) ? int'(CFG.attack_step) :
      int'(CFG.decay_step);
  // A window (not a clip) moves the gain by a tracking step or a proportional one.
  localparam int WIN_STEP_MAX = (ACQ_MAX > FIXED_MAX) ? ACQ_MAX : FIXED_MAX;
  localparam int CLIP_STEP = int'(CFG.clip_step);
  localparam int BAND = int'(CFG.dead_band);
  localparam int BAND_SETTLED = int'(CFG.dead_band + CFG.hyst);
  localparam int DBPC = int'(CFG.db_per_code);
  localparam int OFFSET = CFG.rssi_offset;
  localparam int NEG_ROUND = (1 << (RECIP_F - 1)) - 1;

  agc_lvl_t                 lvl;
  logic                     clear;
  logic                     restart;
  logic        [GAIN_W-1:0] gain;
  logic                     gain_upd;
  logic                     settled;
  logic        [ LVL_W-1:0] level;
  logic                     level_valid;
  logic signed [RSSI_W-1:0] rssi;
  logic                     rssi_valid;
  logic                     at_min;
  logic                     at_max;
  logic                     load_clamp;

  always_comb begin
    lvl           = '0;
    lvl.valid     = lvl_valid_i;
    lvl.win_end   = lvl_win_end_i;
    lvl.clip_over = lvl_clip_over_i;
    lvl.level     = lvl_level_i;
  end

  agc_ctrl #(
      .CFG  (CFG),
      .LVL_T(agc_lvl_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lvl_i        (lvl),
      .enable_i     (enable_i),
      .hold_i       (hold_i),
      .target_i     (target_i),
      .load_i       (load_i),
      .load_gain_i  (load_gain_i),
      .clear_o      (clear),
      .restart_o    (restart),
      .gain_o       (gain),
      .gain_upd_o   (gain_upd),
      .settled_o    (settled),
      .level_o      (level),
      .level_valid_o(level_valid),
      .rssi_o       (rssi),
      .rssi_valid_o (rssi_valid),
      .at_min_o     (at_min),
      .at_max_o     (at_max),
      .load_clamp_o (load_clamp)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- reference
  logic started_q;
  logic en1_q;  // enable_i one, two and three clocks back
  logic en2_q;
  logic en3_q;
  logic hold1_q;
  logic hold2_q;
  logic ld1_q;  // load_i one to four clocks back
  logic ld2_q;
  logic ld3_q;
  logic ld4_q;
  logic [GAIN_W-1:0] ldcode1_q;
  logic clipev1_q;  // clip and window events one and two clocks back
  logic clipev2_q;
  logic winev1_q;
  logic winev2_q;
  logic acq1_q;  // a proportional decision one and two clocks back
  logic acq2_q;
  logic restart1_q;
  logic [GAIN_W-1:0] gain_prev_q;
  logic [LVL_W-1:0] tgt_q;
  logic ref_settled_q;
  logic ref_clamp_q;
  logic seen_win_q;
  logic [GAIN_W-1:0] win_gain_q;

  logic edge_now;
  logic discard;
  logic allowed;
  int err;
  int band;
  int abs_err;
  logic dec_clip;
  logic dec_inband;
  logic dec_beyond;
  logic ref_settled_next;
  logic load_clamped;
  int load_clamp_code;
  int gain_diff;
  int prop;
  int acq_ref;
  int term_ref;
  int gain_db_ref;
  int rssi_ref;

  assign edge_now = enable_i && !en1_q;
  assign discard = load_i || ld1_q || ld2_q;
  assign allowed = enable_i && en1_q && !hold_i && !discard;
  assign err = int'(lvl_level_i) - int'(tgt_q);
  assign abs_err = (err < 0) ? -err : err;
  assign band = ref_settled_q ? BAND_SETTLED : BAND;
  assign dec_clip = lvl_valid_i && allowed && lvl_clip_over_i;
  assign dec_inband = lvl_valid_i && allowed && !lvl_clip_over_i && lvl_win_end_i && (abs_err <= band);
  assign dec_beyond = lvl_valid_i && allowed && !lvl_clip_over_i && lvl_win_end_i && (abs_err > band);
  assign ref_settled_next = (!enable_i || load_i) ? 1'b0 : dec_inband ? 1'b1 :
      (dec_clip || dec_beyond) ? 1'b0 : ref_settled_q;
  assign load_clamped = (int'(load_gain_i) < GMIN) || (int'(load_gain_i) > GMAX);
  assign load_clamp_code = (int'(ldcode1_q) < GMIN) ? GMIN : (int'(ldcode1_q) > GMAX) ? GMAX :
      int'(ldcode1_q);
  assign gain_diff = (gain > gain_prev_q) ? int'(gain) - int'(gain_prev_q) :
      int'(gain_prev_q) - int'(gain);
  // The proportional law: prop = floor((err * recip + 2^(F-1)) / 2^F), the change is
  // -prop clamped to acq_max_step.
  assign prop = (err * RECIP + (1 << (RECIP_F - 1))) >>> RECIP_F;
  assign acq_ref = (-prop > ACQ_MAX) ? ACQ_MAX : (-prop < -ACQ_MAX) ? -ACQ_MAX : -prop;
  assign term_ref = NEG_ROUND + int'(tgt_q) * RECIP;
  assign gain_db_ref = int'(gain) * DBPC + OFFSET;
  assign rssi_ref = int'(level) - (int'(win_gain_q) * DBPC + OFFSET);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q     <= 1'b0;
      en1_q         <= 1'b0;
      en2_q         <= 1'b0;
      en3_q         <= 1'b0;
      hold1_q       <= 1'b0;
      hold2_q       <= 1'b0;
      ld1_q         <= 1'b0;
      ld2_q         <= 1'b0;
      ld3_q         <= 1'b0;
      ld4_q         <= 1'b0;
      ldcode1_q     <= '0;
      clipev1_q     <= 1'b0;
      clipev2_q     <= 1'b0;
      winev1_q      <= 1'b0;
      winev2_q      <= 1'b0;
      acq1_q        <= 1'b0;
      acq2_q        <= 1'b0;
      restart1_q    <= 1'b0;
      gain_prev_q   <= GAIN_W'(CFG.gain_init);
      tgt_q         <= '0;
      ref_settled_q <= 1'b0;
      ref_clamp_q   <= 1'b0;
      seen_win_q    <= 1'b0;
      win_gain_q    <= '0;
    end else begin
      started_q     <= 1'b1;
      en1_q         <= enable_i;
      en2_q         <= en1_q;
      en3_q         <= en2_q;
      hold1_q       <= hold_i;
      hold2_q       <= hold1_q;
      ld1_q         <= load_i;
      ld2_q         <= ld1_q;
      ld3_q         <= ld2_q;
      ld4_q         <= ld3_q;
      ldcode1_q     <= load_gain_i;
      clipev1_q     <= lvl_valid_i && lvl_clip_over_i;
      clipev2_q     <= clipev1_q;
      winev1_q      <= lvl_valid_i && !lvl_clip_over_i && lvl_win_end_i;
      winev2_q      <= winev1_q;
      acq1_q        <= (dut.decision == DEC_ACQUIRE);
      acq2_q        <= acq1_q;
      restart1_q    <= restart;
      gain_prev_q   <= gain;
      ref_settled_q <= ref_settled_next;
      ref_clamp_q   <= (ref_clamp_q && !edge_now) || (load_i && load_clamped);
      if (edge_now) tgt_q <= target_i;
      if (lvl_valid_i && lvl_win_end_i && !discard) begin
        seen_win_q <= 1'b1;
        win_gain_q <= gain;
      end
    end
  end

  // ---------------------------------------------------------------- properties
  // Gain within limits, in every clock, loads included.
  a_gain_in_limits :
  assert property (@(posedge clk) disable iff (!rst_n) (int'(gain) >= GMIN) && (int'(gain) <= GMAX));
  // No change by the loop with the hold high in the decision or the commit clock.
  a_no_change_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && (hold1_q || hold2_q) && !ld1_q && (gain != gain_prev_q)));
  // No change by the loop unless enabled through the decision and the commit clock
  // and not at the enable edge.
  a_no_change_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && !(en1_q && en2_q && en3_q) && !ld1_q && (gain != gain_prev_q)));
  // A change by the loop comes from an event two clocks before, with a restart of the
  // meter in the commit clock; a restart without a load changes the gain.
  a_change_from_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && !ld1_q && (gain != gain_prev_q) && !(clipev2_q || winev2_q)));
  a_change_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && !ld1_q && (gain != gain_prev_q) && !restart1_q));
  a_restart_is_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && restart1_q && !ld1_q && (gain == gain_prev_q)));
  // Step bound: a window moves the gain by at most the larger of the tracking steps
  // and acq_max_step, a proportional decision by at most acq_max_step, a clip by at
  // most clip_step.
  a_step_bound_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && !ld1_q && winev2_q && (gain_diff > WIN_STEP_MAX)));
  a_step_bound_acq :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && !ld1_q && acq2_q && (gain_diff > ACQ_MAX)));
  a_step_bound_clip :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && !ld1_q && clipev2_q && (gain_diff > CLIP_STEP)));
  // The proportional step is the law's rounded, clamped value, and never zero.
  a_acq_value :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((dut.decision == DEC_ACQUIRE) && (int'(dut.acq_delta) != acq_ref)));
  a_acq_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((dut.decision == DEC_ACQUIRE) && (dut.acq_delta == '0)));
  // Load rule: the clamped code in the next clock, the clamp flag exactly when
  // clamped (sticky until the enable edge), a meter restart, settled_o low, and the
  // events of the load's clock and the two after discarded.
  a_load_sets_gain :
  assert property (@(posedge clk) disable iff (!rst_n) !(ld1_q && (int'(gain) != load_clamp_code)));
  a_load_clamp_flag :
  assert property (@(posedge clk) disable iff (!rst_n) load_clamp == ref_clamp_q);
  a_load_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_i && !restart));
  a_load_unsettles :
  assert property (@(posedge clk) disable iff (!rst_n) !(ld1_q && settled));
  a_discard_level :
  assert property (@(posedge clk) disable iff (!rst_n) !(level_valid && (ld1_q || ld2_q || ld3_q)));
  a_discard_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && !ld1_q && (ld2_q || ld3_q || ld4_q) && (gain != gain_prev_q)));
  // Settled rule: set by a window in the band of the current state, cleared by a clip
  // or a window beyond it, by a load and while disabled.
  a_settled_rule :
  assert property (@(posedge clk) disable iff (!rst_n) settled == ref_settled_q);
  a_settled_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !(started_q && !en1_q && settled));
  // Outputs that follow the gain: update strobe, limit flags; RSSI of the window.
  a_update_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) gain_upd == (gain != gain_prev_q));
  a_limit_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (at_min == (int'(gain) == GMIN)) && (at_max == (int'(gain) == GMAX)));
  a_rssi :
  assert property (@(posedge clk) disable iff (!rst_n) !(rssi_valid && (int'(rssi) != rssi_ref)));

  // ---------------------------------------------------------------- strengthening
  // The controller's state against the reference: enable and target latch, load
  // history, band, change in flight, gain in dB, RSSI of the last window.
  a_inv_en :
  assert property (@(posedge clk) disable iff (!rst_n) dut.en_q == en1_q);
  a_inv_target :
  assert property (@(posedge clk) disable iff (!rst_n) dut.target_q == tgt_q);
  a_inv_target_term :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dut.target_term_q) == term_ref);
  a_inv_load :
  assert property (@(posedge clk) disable iff (!rst_n) dut.load_q == {ld2_q, ld1_q});
  a_inv_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(dut.band_hi_q) == (ref_settled_q ? BAND_SETTLED : BAND)) &&
      (int'(dut.band_lo_q) == -(ref_settled_q ? BAND_SETTLED : BAND)));
  a_inv_delta :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((dut.delta_q == '0) || clipev1_q || winev1_q) &&
      (!clipev1_q || (dut.delta_q == '0) || (int'(dut.delta_q) == -CLIP_STEP)) &&
      (!winev1_q || ((int'(dut.delta_q) <= WIN_STEP_MAX) && (int'(dut.delta_q) >= -WIN_STEP_MAX))) &&
      (!acq1_q || ((int'(dut.delta_q) <= ACQ_MAX) && (int'(dut.delta_q) >= -ACQ_MAX))));
  a_inv_delta_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((dut.delta_q != '0) && (hold1_q || !en1_q || !en2_q || ld1_q || ld2_q || ld3_q)));
  a_inv_gain_db :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dut.gain_db_q) == gain_db_ref);
  a_inv_rssi :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seen_win_q && (int'(dut.rssi_q) != rssi_ref)));
  a_inv_rssi_gain :
  assert property (@(posedge clk) disable iff (!rst_n) !(level_valid && (win_gain_q != gain_prev_q)));
  a_inv_rssi_seen :
  assert property (@(posedge clk) disable iff (!rst_n) !(level_valid && !seen_win_q));

endmodule

// agc_loop controller: the decision on each meter event (clip step, attack, decay or
// in band) against the target latched at the enable edge and a dead band widened by
// the hysteresis while settled, the gain code with its limits and update strobe, the
// settled flag and the observed level (specification, "Control law").

module agc_ctrl
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG   = AGC_CFG_DEFAULT,
    parameter type      LVL_T = agc_lvl_t
) (
    input  logic              clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic              rst_n,
    // verilator lint_on SYNCASYNCNET
    input  LVL_T              lvl_i,
    input  logic              enable_i,
    input  logic              hold_i,
    input  logic [ LVL_W-1:0] target_i,
    output logic              clear_o,
    output logic              restart_o,
    output logic [GAIN_W-1:0] gain_o,
    output logic              gain_upd_o,
    output logic              settled_o,
    output logic [ LVL_W-1:0] level_o,
    output logic              level_valid_o,
    output logic              at_min_o,
    output logic              at_max_o
);

  // Gain arithmetic one bit wider than the code, so that code - step and
  // code + step never wrap before the limit compare.
  localparam int unsigned GW = GAIN_W + 1;
  localparam logic [GW-1:0] GAIN_MIN = GW'(CFG.gain_min);
  localparam logic [GW-1:0] GAIN_MAX = GW'(CFG.gain_max);
  localparam logic [GAIN_W-1:0] GAIN_INIT = GAIN_W'(CFG.gain_init);
  localparam logic [GW-1:0] ATTACK = GW'(CFG.attack_step);
  localparam logic [GW-1:0] DECAY = GW'(CFG.decay_step);
  localparam logic [GW-1:0] CLIP = GW'(CFG.clip_step);
  localparam logic signed [ERR_W-1:0] BAND_HI = ERR_W'(CFG.dead_band);
  localparam logic signed [ERR_W-1:0] BAND_LO = -ERR_W'(CFG.dead_band);
  localparam logic signed [ERR_W-1:0] BAND_HI_SETTLED = ERR_W'(CFG.dead_band + CFG.hyst);
  localparam logic signed [ERR_W-1:0] BAND_LO_SETTLED = -ERR_W'(CFG.dead_band + CFG.hyst);
  localparam logic AT_MIN_INIT = (CFG.gain_init == CFG.gain_min);
  localparam logic AT_MAX_INIT = (CFG.gain_init == CFG.gain_max);

  logic                     en_q;
  logic        [ LVL_W-1:0] target_q;
  logic        [GAIN_W-1:0] gain_q;
  logic                     upd_q;
  logic                     settled_q;
  logic signed [ ERR_W-1:0] band_hi_q;
  logic signed [ ERR_W-1:0] band_lo_q;
  logic                     at_min_q;
  logic                     at_max_q;
  logic        [ LVL_W-1:0] level_q;
  logic                     level_valid_q;

  logic                     en_edge;
  logic                     allowed;
  logic signed [ ERR_W-1:0] err;
  agc_dec_e                 decision;
  logic        [    GW-1:0] gain_wide;
  logic        [    GW-1:0] gain_new;
  logic                     settled_next;

  assign en_edge = enable_i && !en_q;
  // No decision in the enable edge clock: the new target is latched at its end.
  assign allowed = enable_i && en_q && !hold_i;
  assign err = $signed({1'b0, lvl_i.level}) - $signed({1'b0, target_q});
  assign gain_wide = GW'(gain_q);

  always_comb begin
    decision = DEC_NONE;
    if (lvl_i.valid && allowed) begin
      if (lvl_i.clip_over) begin
        decision = DEC_CLIP;
      end else if (lvl_i.win_end) begin
        if (err > band_hi_q) begin
          decision = DEC_ATTACK;
        end else if (err < band_lo_q) begin
          decision = DEC_DECAY;
        end else begin
          decision = DEC_INBAND;
        end
      end
    end
  end

  always_comb begin
    gain_new = gain_wide;
    unique case (decision)
      DEC_CLIP:   gain_new = (gain_wide < GAIN_MIN + CLIP) ? GAIN_MIN : gain_wide - CLIP;
      DEC_ATTACK: gain_new = (gain_wide < GAIN_MIN + ATTACK) ? GAIN_MIN : gain_wide - ATTACK;
      DEC_DECAY:  gain_new = (gain_wide + DECAY > GAIN_MAX) ? GAIN_MAX : gain_wide + DECAY;
      DEC_NONE:   gain_new = gain_wide;
      DEC_INBAND: gain_new = gain_wide;
    endcase
  end

  // Enable edge and the target latched with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q     <= 1'b0;
      target_q <= '0;
    end else begin
      en_q <= enable_i;
      if (en_edge) begin
        target_q <= target_i;
      end
    end
  end

  // Gain code, its strobe and limit flags: control state, reset to gain_init.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q   <= GAIN_INIT;
      upd_q    <= 1'b0;
      at_min_q <= AT_MIN_INIT;
      at_max_q <= AT_MAX_INIT;
    end else begin
      gain_q   <= GAIN_W'(gain_new);
      upd_q    <= (gain_new != gain_wide);
      at_min_q <= (gain_new == GAIN_MIN);
      at_max_q <= (gain_new == GAIN_MAX);
    end
  end

  // Settled: set by a window in band, cleared by any step decision and while disabled.
  always_comb begin
    settled_next = settled_q;
    if (!enable_i) begin
      settled_next = 1'b0;
    end else if (decision == DEC_INBAND) begin
      settled_next = 1'b1;
    end else if (decision != DEC_NONE) begin
      settled_next = 1'b0;
    end
  end

  // The band of the next decision is registered with the settled state it depends
  // on, so the decision clock compares the error against flops, not behind a select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
      band_hi_q <= BAND_HI;
      band_lo_q <= BAND_LO;
    end else begin
      settled_q <= settled_next;
      band_hi_q <= settled_next ? BAND_HI_SETTLED : BAND_HI;
      band_lo_q <= settled_next ? BAND_LO_SETTLED : BAND_LO;
    end
  end

  // Observed level of every completed window, whatever the decision.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q       <= '0;
      level_valid_q <= 1'b0;
    end else begin
      level_valid_q <= lvl_i.valid && lvl_i.win_end;
      if (lvl_i.valid && lvl_i.win_end) begin
        level_q <= lvl_i.level;
      end
    end
  end

  assign clear_o       = en_edge;
  assign restart_o     = upd_q;
  assign gain_o        = gain_q;
  assign gain_upd_o    = upd_q;
  assign settled_o     = settled_q;
  assign level_o       = level_q;
  assign level_valid_o = level_valid_q;
  assign at_min_o      = at_min_q;
  assign at_max_o      = at_max_q;

  // ---- assertions
`ifndef SYNTHESIS
  localparam logic [GAIN_W-1:0] STEP_MAX_CODES = GAIN_W'(
      (CFG.attack_step > CFG.clip_step) ?
      ((CFG.attack_step > CFG.decay_step) ? CFG.attack_step : CFG.decay_step) :
      ((CFG.clip_step > CFG.decay_step) ? CFG.clip_step : CFG.decay_step));

  logic        [GAIN_W-1:0] chk_prev_q;
  logic        [GAIN_W-1:0] chk_gain_diff;
  logic signed [ ERR_W-1:0] chk_band_hi;
  logic signed [ ERR_W-1:0] chk_band_lo;
  logic                     chk_step_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prev_q <= GAIN_INIT;
    end else begin
      chk_prev_q <= gain_o;
    end
  end

  assign chk_gain_diff = (gain_o > chk_prev_q) ? gain_o - chk_prev_q : chk_prev_q - gain_o;
  // The band of the current settled state, from the specification's definition.
  assign chk_band_hi = settled_o ? BAND_HI_SETTLED : BAND_HI;
  assign chk_band_lo = settled_o ? BAND_LO_SETTLED : BAND_LO;
  // An event that may step the gain or clear settled_o: clipping, or a window
  // whose error lies beyond the band of the current settled state.
  assign chk_step_event = lvl_i.valid &&
      (lvl_i.clip_over || (lvl_i.win_end && ((err > chk_band_hi) || (err < chk_band_lo))));

  // The gain moves only across an edge where hold_i is low and enable_i was high
  // in this clock and the one before (blanking is checked in agc_meter).
  a_no_change_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_i |=> gain_o == $past(gain_o))
  else $error("agc_ctrl: gain changed while hold_i was high");
  a_no_change_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !(enable_i && en_q) |=> gain_o == $past(
      gain_o
  ))
  else $error("agc_ctrl: gain changed while disabled or at the enable edge");
  a_change_from_event :
  assert property (@(posedge clk) disable iff (!rst_n) !lvl_i.valid |=> gain_o == $past(gain_o))
  else $error("agc_ctrl: gain changed without a meter event");
  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) chk_gain_diff <= STEP_MAX_CODES)
  else $error("agc_ctrl: gain step larger than the configured step");
  a_within_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(gain_o) >= int'(CFG.gain_min)) && (int'(gain_o) <= int'(CFG.gain_max)))
  else $error("agc_ctrl: gain outside its limits");
  a_upd_when_changed :
  assert property (@(posedge clk) disable iff (!rst_n) gain_upd_o == (gain_o != chk_prev_q))
  else $error("agc_ctrl: update strobe and gain change disagree");
  a_limit_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (at_min_o == (gain_o == GAIN_W'(CFG.gain_min))) &&
      (at_max_o == (gain_o == GAIN_W'(CFG.gain_max))))
  else $error("agc_ctrl: limit flags disagree with the gain");
  a_settled_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |=> !settled_o)
  else $error("agc_ctrl: settled_o high after a disabled clock");
  a_band_of_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (band_hi_q == chk_band_hi) && (band_lo_q == chk_band_lo))
  else $error("agc_ctrl: registered band disagrees with settled_o");
  a_down_only_above_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lvl_i.valid && (lvl_i.clip_over || (err > chk_band_hi))) |=> gain_o >= $past(
      gain_o
  ))
  else $error("agc_ctrl: gain stepped down without clipping or an error above the band");
  a_up_only_below_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(lvl_i.valid && !lvl_i.clip_over && (err < chk_band_lo)) |=> gain_o <= $past(
      gain_o
  ))
  else $error("agc_ctrl: gain stepped up without an error below the band");
  a_settled_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_o && enable_i && !chk_step_event |=> settled_o)
  else $error("agc_ctrl: settled_o fell without clipping or an error beyond the band");
`endif

endmodule

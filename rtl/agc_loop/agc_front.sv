// agc_loop sample front end: strobe pacing (accept or discard as early), full-scale
// detect, sticky clip and overrun flags, and the frame-cycle-0 sample register
// (specification, "Interface", "Pacing, clip and overrun").

module agc_front
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG   = AGC_CFG_DEFAULT,
    parameter type      SMP_T = agc_smp_t
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       clear_i,
    input  logic                       smp_valid_i,
    input  logic signed [SAMPLE_W-1:0] smp_i_i,
    input  logic signed [SAMPLE_W-1:0] smp_q_i,
    output SMP_T                       smp_o,
    output logic                       clip_o,
    output logic                       overrun_o
);

  // The pacing counter holds the clocks since the last accepted strobe and
  // saturates at clks_per_sample, so a long idle never wraps it; the saturated
  // value also stands for "no accepted strobe since reset".
  localparam int unsigned PACE_W = $clog2(CFG.clks_per_sample + 1);
  localparam logic [PACE_W-1:0] PACE_FULL = PACE_W'(CFG.clks_per_sample);
  localparam logic [PACE_W-1:0] PACE_ONE = PACE_W'(1);
  localparam logic signed [SAMPLE_W-1:0] SMP_MAX = $signed({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam logic signed [SAMPLE_W-1:0] SMP_MIN = $signed({1'b1, {(SAMPLE_W - 1) {1'b0}}});

  logic        [  PACE_W-1:0] pace_q;
  logic                       out_valid_q;
  logic signed [SAMPLE_W-1:0] out_i_q;
  logic signed [SAMPLE_W-1:0] out_q_q;
  logic                       out_fs_q;
  logic                       clip_q;
  logic                       overrun_q;

  logic                       accept;
  logic                       early;
  logic                       full_scale;

  assign accept = smp_valid_i && (pace_q == PACE_FULL);
  assign early = smp_valid_i && !accept;
  assign full_scale = (smp_i_i == SMP_MAX) || (smp_i_i == SMP_MIN) ||
                      (smp_q_i == SMP_MAX) || (smp_q_i == SMP_MIN);

  // Pacing: control state, reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_q      <= PACE_FULL;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= accept;
      if (accept) begin
        pace_q <= PACE_ONE;
      end else if (pace_q != PACE_FULL) begin
        pace_q <= pace_q + PACE_ONE;
      end
    end
  end

  // Sticky flags: cleared by the enable edge; an event in the same clock sets them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_q    <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      clip_q    <= (clip_q && !clear_i) || (accept && full_scale);
      overrun_q <= (overrun_q && !clear_i) || early;
    end
  end

  // Sample register, loaded on every accepted strobe and held until the next one
  // (the meter reads Q in frame cycle 1). Reset as well, so smp_o is always known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_i_q  <= '0;
      out_q_q  <= '0;
      out_fs_q <= 1'b0;
    end else if (accept) begin
      out_i_q  <= smp_i_i;
      out_q_q  <= smp_q_i;
      out_fs_q <= full_scale;
    end
  end

  always_comb begin
    smp_o            = '0;
    smp_o.valid      = out_valid_q;
    smp_o.i          = out_i_q;
    smp_o.q          = out_q_q;
    smp_o.full_scale = out_fs_q;
  end

  assign clip_o    = clip_q;
  assign overrun_o = overrun_q;

  // ---- assertions
`ifndef SYNTHESIS
  // An independent reference for the pacing rule, kept on the output strobe:
  // chk_gap_q counts clocks since the last smp_o.valid (saturating), chk_fresh_q
  // is set while no sample was accepted since reset.
  logic [PACE_W-1:0] chk_gap_q;
  logic              chk_fresh_q;
  logic [PACE_W-1:0] chk_since;
  logic              chk_early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_gap_q   <= PACE_FULL;
      chk_fresh_q <= 1'b1;
    end else begin
      if (smp_o.valid) begin
        chk_gap_q   <= PACE_ONE;
        chk_fresh_q <= 1'b0;
      end else if (chk_gap_q != PACE_FULL) begin
        chk_gap_q <= chk_gap_q + PACE_ONE;
      end
    end
  end

  // Clocks from the last accepted strobe to the clock before this one.
  assign chk_since = smp_o.valid ? '0 : chk_gap_q;
  assign chk_early = smp_valid_i && !(chk_fresh_q && !smp_o.valid) &&
                     ({1'b0, chk_since} + 1'b1 < {1'b0, PACE_FULL});

  a_early_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) chk_early |=> !smp_o.valid && overrun_o)
  else $error("agc_front: an early strobe was accepted");
  a_timely_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid_i && !chk_early |=> smp_o.valid)
  else $error("agc_front: a timely strobe was discarded");
  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_o.valid && !chk_fresh_q |-> chk_gap_q >= PACE_FULL)
  else $error("agc_front: accepted strobes closer than clks_per_sample");
  a_valid_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid |=> !smp_o.valid)
  else $error("agc_front: sample strobe longer than one clock");
  a_clip_set :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid && smp_o.full_scale |-> clip_o)
  else $error("agc_front: full-scale sample without clip_o");
  a_clip_rise_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(clip_o) |-> smp_o.valid)
  else $error("agc_front: clip_o rose without a full-scale sample");
  a_overrun_rise_on_early :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      overrun_o
  ) |-> $past(
      smp_valid_i
  ) && !smp_o.valid)
  else $error("agc_front: overrun_o rose without an early strobe");
  a_clear_clears :
  assert property (@(posedge clk) disable iff (!rst_n) clear_i && !early |=> !overrun_o)
  else $error("agc_front: overrun_o not cleared by the enable edge");
`endif

endmodule

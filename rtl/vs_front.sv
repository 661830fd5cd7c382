// Sample front end: strobe pacing (accept or discard as early), accepted-sample
// index, full-scale and overrun flags, and the frame-cycle-0 sample register
// (specification, "Interface" and "Detection").

module vs_front
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG   = VS_CFG_DEFAULT,
    parameter type     SMP_T = vs_smp_t
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       arm_i,
    input  logic                       smp_valid_i,
    input  logic signed [SAMPLE_W-1:0] smp_i_i,
    input  logic signed [SAMPLE_W-1:0] smp_q_i,
    output SMP_T                       smp_o,
    output logic                       clip_o,
    output logic                       overrun_o
);

  // The pacing counter holds the clocks since the last accepted strobe and
  // saturates at clks_per_sample, so a long idle never wraps it; the saturated
  // value also stands for "no accepted strobe since reset or arm".
  localparam int unsigned PACE_W = $clog2(CFG.clks_per_sample + 1);
  localparam logic [PACE_W-1:0] PACE_FULL = PACE_W'(CFG.clks_per_sample);
  localparam logic [PACE_W-1:0] PACE_ONE = PACE_W'(1);
  localparam logic [IDX_W-1:0] IDX_ONE = IDX_W'(1);
  localparam logic signed [SAMPLE_W-1:0] SMP_MAX = $signed({1'b0, {(SAMPLE_W - 1) {1'b1}}});
  localparam logic signed [SAMPLE_W-1:0] SMP_MIN = $signed({1'b1, {(SAMPLE_W - 1) {1'b0}}});

  logic        [  PACE_W-1:0] pace_q;
  logic        [   IDX_W-1:0] next_idx_q;
  logic                       out_valid_q;
  logic        [   IDX_W-1:0] out_idx_q;
  logic signed [SAMPLE_W-1:0] out_i_q;
  logic signed [SAMPLE_W-1:0] out_q_q;
  logic                       clip_q;
  logic                       overrun_q;

  logic                       accept;
  logic                       early;
  logic                       full_scale;
  logic        [   IDX_W-1:0] this_idx;

  // A strobe in the arm-pulse clock is the first of the new capture.
  assign accept = smp_valid_i && (arm_i || (pace_q == PACE_FULL));
  assign early = smp_valid_i && !accept;
  assign full_scale = (smp_i_i == SMP_MAX) || (smp_i_i == SMP_MIN) ||
                      (smp_q_i == SMP_MAX) || (smp_q_i == SMP_MIN);
  assign this_idx = arm_i ? '0 : next_idx_q;

  // Pacing and index: control state, reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_q      <= PACE_FULL;
      next_idx_q  <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= accept;
      if (accept) begin
        pace_q     <= PACE_ONE;
        next_idx_q <= this_idx + IDX_ONE;
      end else begin
        if (arm_i || (pace_q == PACE_FULL)) begin
          pace_q <= PACE_FULL;
        end else begin
          pace_q <= pace_q + PACE_ONE;
        end
        if (arm_i) begin
          next_idx_q <= '0;
        end
      end
    end
  end

  // Sticky flags: cleared by the arm pulse, a same-clock accepted sample still sets clip.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clip_q    <= 1'b0;
      overrun_q <= 1'b0;
    end else begin
      clip_q    <= (clip_q && !arm_i) || (accept && full_scale);
      overrun_q <= (overrun_q && !arm_i) || early;
    end
  end

  // Sample register, loaded on every accepted strobe. Reset as well: every
  // SG13G2 flop has a reset pin, so it costs nothing and keeps smp_o known.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_idx_q <= '0;
      out_i_q   <= '0;
      out_q_q   <= '0;
    end else if (accept) begin
      out_idx_q <= this_idx;
      out_i_q   <= smp_i_i;
      out_q_q   <= smp_q_i;
    end
  end

  always_comb begin
    smp_o       = '0;
    smp_o.valid = out_valid_q;
    smp_o.idx   = out_idx_q;
    smp_o.i     = out_i_q;
    smp_o.q     = out_q_q;
  end

  assign clip_o    = clip_q;
  assign overrun_o = overrun_q;

  // ---- assertions
`ifndef SYNTHESIS
  // An independent reference for the pacing rule, kept on the output strobe:
  // chk_gap_q counts clocks since the last smp_o.valid (saturating), chk_fresh_q
  // is set while no sample was accepted since reset or the last arm pulse.
  logic [PACE_W-1:0] chk_gap_q;
  logic              chk_fresh_q;
  logic [ IDX_W-1:0] chk_next_idx_q;
  logic [PACE_W-1:0] chk_since;
  logic              chk_fresh;
  logic              chk_early;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_gap_q      <= PACE_FULL;
      chk_fresh_q    <= 1'b1;
      chk_next_idx_q <= '0;
    end else begin
      if (smp_o.valid) begin
        chk_gap_q <= PACE_ONE;
      end else if (chk_gap_q != PACE_FULL) begin
        chk_gap_q <= chk_gap_q + PACE_ONE;
      end
      if (arm_i) begin
        chk_fresh_q    <= 1'b1;
        chk_next_idx_q <= '0;
      end else if (smp_o.valid) begin
        chk_fresh_q    <= 1'b0;
        chk_next_idx_q <= smp_o.idx + IDX_ONE;
      end
    end
  end

  // Distance, in clocks, from the strobe of the last accepted sample to the
  // clock before this one (a strobe now is chk_since + 1 clocks after it).
  assign chk_since = smp_o.valid ? '0 : chk_gap_q;
  assign chk_fresh = chk_fresh_q && !smp_o.valid;
  assign chk_early = smp_valid_i && !arm_i && !chk_fresh &&
                     ({1'b0, chk_since} + 1'b1 < {1'b0, PACE_FULL});

  a_early_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) chk_early |=> !smp_o.valid && overrun_o);
  a_timely_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid_i && !chk_early |=> smp_o.valid);
  a_valid_from_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid |-> $past(smp_valid_i));
  // Accepted strobes are at least clks_per_sample apart, except across an arm pulse.
  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_o.valid && !chk_fresh_q |-> chk_gap_q >= PACE_FULL);
  // One clock wide: back-to-back strobes only when the second is the arm-clock strobe.
  a_valid_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid && !arm_i |=> !smp_o.valid);
  a_index_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid |-> smp_o.idx == ($past(
      arm_i
  ) ? '0 : chk_next_idx_q));
  a_clip_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_o.valid && ((smp_o.i == SMP_MAX) || (smp_o.i == SMP_MIN) ||
                      (smp_o.q == SMP_MAX) || (smp_o.q == SMP_MIN)) |-> clip_o);
  a_clip_rise_with_sample :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(clip_o) |-> smp_o.valid);
  a_overrun_rise_on_early :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      overrun_o
  ) |-> $past(
      smp_valid_i
  ) && !smp_o.valid);
  // Sticky until arm: a flag falls only in the clock after an arm pulse.
  a_clip_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(clip_o) |-> $past(arm_i));
  a_overrun_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(overrun_o) |-> $past(arm_i));
  a_arm_clears :
  assert property (@(posedge clk) disable iff (!rst_n) arm_i |=> !overrun_o && (clip_o == $past(
      smp_valid_i && full_scale
  )));
`endif

endmodule

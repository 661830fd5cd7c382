// Proof harness of vs_front: an independent reference of the pacing rule kept on
// the ports, and the control properties of the specification ("Interface",
// "Detection") in one-expression form for SymbiYosys.

module fv_front
  import vs_pkg::*;
#(
    parameter int unsigned CLKS_PER_SAMPLE = VS_CFG_DEFAULT.clks_per_sample
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       arm_i,
    input logic                       smp_valid_i,
    input logic signed [SAMPLE_W-1:0] smp_i_i,
    input logic signed [SAMPLE_W-1:0] smp_q_i
);

  function automatic vs_cfg_t make_cfg();
    vs_cfg_t cfg;
    cfg = VS_CFG_DEFAULT;
    cfg.clks_per_sample = CLKS_PER_SAMPLE;
    return cfg;
  endfunction

  localparam vs_cfg_t CFG = make_cfg();
  localparam int unsigned GAP_W = 9;  // holds clks_per_sample up to 255, saturating
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(CLKS_PER_SAMPLE);
  localparam logic [IDX_W-1:0] IDX_ONE = IDX_W'(1);
  localparam logic signed [SAMPLE_W-1:0] SMP_MAX = 12'sd2047;
  localparam logic signed [SAMPLE_W-1:0] SMP_MIN = -12'sd2048;

  vs_smp_t smp;
  logic    clip;
  logic    overrun;

  vs_front #(
      .CFG  (CFG),
      .SMP_T(vs_smp_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm_i),
      .smp_valid_i(smp_valid_i),
      .smp_i_i    (smp_i_i),
      .smp_q_i    (smp_q_i),
      .smp_o      (smp),
      .clip_o     (clip),
      .overrun_o  (overrun)
  );

  // ---------------------------------------------------------------- environment
  // The arm pulse is the registered edge of the synchronized arm_i: one clock long.
  logic arm_q;
  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_q <= 1'b0;
    else arm_q <= arm_i;
  end

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  m_arm_one_clock :
  assume property (@(posedge clk) !(arm_q && arm_i));

  // ---------------------------------------------------------------- reference
  // gap_q: clocks from the last accepted strobe to this clock (saturating);
  // fresh_q: no strobe accepted since reset or the last arm pulse.
  logic [GAP_W-1:0] gap_q;
  logic fresh_q;
  logic ref_accept;
  logic ref_early;
  logic ref_full_scale;
  logic acc_q;  // a strobe was accepted in the clock before
  logic early_q;  // an early strobe came in the clock before
  logic [IDX_W-1:0] next_idx_q;
  logic [IDX_W-1:0] exp_idx_q;
  logic ref_clip_q;
  logic ref_overrun_q;
  logic clip_prev_q;
  logic overrun_prev_q;

  assign ref_accept = smp_valid_i && (arm_i || fresh_q || (gap_q >= GAP_FULL));
  assign ref_early = smp_valid_i && !ref_accept;
  assign ref_full_scale = (smp_i_i == SMP_MAX) || (smp_i_i == SMP_MIN) ||
                          (smp_q_i == SMP_MAX) || (smp_q_i == SMP_MIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q          <= '0;
      fresh_q        <= 1'b1;
      acc_q          <= 1'b0;
      early_q        <= 1'b0;
      next_idx_q     <= '0;
      exp_idx_q      <= '0;
      ref_clip_q     <= 1'b0;
      ref_overrun_q  <= 1'b0;
      clip_prev_q    <= 1'b0;
      overrun_prev_q <= 1'b0;
      started_q      <= 1'b0;
    end else begin
      started_q      <= 1'b1;
      acc_q          <= ref_accept;
      early_q        <= ref_early;
      clip_prev_q    <= clip;
      overrun_prev_q <= overrun;
      if (ref_accept) begin
        gap_q      <= GAP_W'(1);
        fresh_q    <= 1'b0;
        exp_idx_q  <= arm_i ? '0 : next_idx_q;
        next_idx_q <= (arm_i ? '0 : next_idx_q) + IDX_ONE;
      end else begin
        if (gap_q != GAP_FULL) gap_q <= gap_q + 1'b1;
        if (arm_i) begin
          fresh_q    <= 1'b1;
          next_idx_q <= '0;
        end
      end
      ref_clip_q    <= (ref_clip_q && !arm_i) || (ref_accept && ref_full_scale);
      ref_overrun_q <= (ref_overrun_q && !arm_i) || ref_early;
    end
  end

  // Spacing on the output strobe, kept apart from the reference above.
  logic [GAP_W-1:0] out_gap_q;
  logic out_fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_gap_q   <= GAP_FULL;
      out_fresh_q <= 1'b1;
    end else begin
      if (smp.valid) out_gap_q <= GAP_W'(1);
      else if (out_gap_q != GAP_FULL) out_gap_q <= out_gap_q + 1'b1;
      if (arm_i) out_fresh_q <= 1'b1;
      else if (smp.valid) out_fresh_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- properties
  // Accepted strobes at least clks_per_sample apart, except across the arm pulse.
  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(smp.valid && !out_fresh_q && (out_gap_q < GAP_FULL)));
  // An early strobe is discarded (not accepted) and sets overrun_o.
  a_early_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) !(early_q && (smp.valid || !overrun)));
  // Acceptance is exactly the rule of the specification.
  a_accept_rule :
  assert property (@(posedge clk) disable iff (!rst_n) smp.valid == acc_q);
  // Not counted: the index of every accepted sample is the count of the accepted
  // samples before it since arm.
  a_index_counts_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) !smp.valid || (smp.idx == exp_idx_q));
  // Sticky until arm: a flag falls only in the clock after an arm pulse.
  a_clip_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) !(started_q && clip_prev_q && !clip && !arm_q));
  a_overrun_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && overrun_prev_q && !overrun && !arm_q));
  // Flag values: clip from accepted full-scale samples, overrun from early strobes,
  // both since the last arm pulse.
  a_clip_value :
  assert property (@(posedge clk) disable iff (!rst_n) clip == ref_clip_q);
  a_overrun_value :
  assert property (@(posedge clk) disable iff (!rst_n) overrun == ref_overrun_q);


  // ---------------------------------------------------------------- strengthening
  // Invariants on the unit's own state that make the properties above inductive:
  // its index and pacing counters agree with the reference.
  a_inv_next_idx :
  assert property (@(posedge clk) disable iff (!rst_n) dut.next_idx_q == next_idx_q);
  a_inv_gap_range :
  assert property (@(posedge clk) disable iff (!rst_n) (gap_q <= GAP_FULL) && (out_gap_q <= GAP_FULL));
  a_inv_pace :
  assert property (@(posedge clk) disable iff (!rst_n)
      GAP_W'(dut.pace_q) == ((fresh_q || (gap_q >= GAP_FULL)) ? GAP_FULL : gap_q));
  // The output strobe trails the reference acceptance by one clock.
  a_inv_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !fresh_q || out_fresh_q);
  a_inv_out_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_q || fresh_q || out_fresh_q ||
      ((gap_q < GAP_FULL) ? (out_gap_q == gap_q - 1'b1) : (out_gap_q >= GAP_FULL - 1'b1)));

endmodule

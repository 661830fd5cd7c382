// fft_framer front end: strobe pacing (accept, or discard as early), the
// framer's own accepted-sample index and the frame-cycle-0 sample register
// (specification, fft_framer, "Interface").

module ff_front
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG   = FF_CFG_DEFAULT,
    parameter type     SMP_T = ff_smp_t
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       smp_valid_i,
    input  logic signed [SAMPLE_W-1:0] smp_i_i,
    input  logic signed [SAMPLE_W-1:0] smp_q_i,
    output SMP_T                       smp_o,
    output logic                       early_o
);

  // The pacing counter holds the clocks since the last accepted strobe and
  // saturates at clks_per_sample; the saturated value also stands for "no
  // accepted strobe since reset", so the first strobe is always accepted.
  localparam int unsigned PACE_W = $clog2(CFG.clks_per_sample + 1);
  localparam logic [PACE_W-1:0] PACE_FULL = PACE_W'(CFG.clks_per_sample);
  localparam logic [PACE_W-1:0] PACE_ONE = PACE_W'(1);
  localparam logic [IDX_W-1:0] IDX_ONE = IDX_W'(1);

  logic        [  PACE_W-1:0] pace_q;
  logic        [   IDX_W-1:0] next_idx_q;
  logic                       out_valid_q;
  logic        [   IDX_W-1:0] out_idx_q;
  logic signed [SAMPLE_W-1:0] out_i_q;
  logic signed [SAMPLE_W-1:0] out_q_q;
  logic                       accept;

  assign accept  = smp_valid_i && (pace_q == PACE_FULL);
  assign early_o = smp_valid_i && !accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_q      <= PACE_FULL;
      next_idx_q  <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= accept;
      if (accept) begin
        pace_q     <= PACE_ONE;
        next_idx_q <= next_idx_q + IDX_ONE;
      end else if (pace_q != PACE_FULL) begin
        pace_q <= pace_q + PACE_ONE;
      end
    end
  end

  // Sample register, loaded on every accepted strobe; reset so that smp_o is
  // known from reset on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_idx_q <= '0;
      out_i_q   <= '0;
      out_q_q   <= '0;
    end else if (accept) begin
      out_idx_q <= next_idx_q;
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

  // ---- assertions
`ifndef SYNTHESIS
  // An independent reference of the pacing rule on the output strobe.
  logic [PACE_W-1:0] chk_gap_q;
  logic              chk_fresh_q;
  logic [ IDX_W-1:0] chk_next_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_gap_q      <= PACE_FULL;
      chk_fresh_q    <= 1'b1;
      chk_next_idx_q <= '0;
    end else begin
      if (smp_o.valid) begin
        chk_gap_q      <= PACE_ONE;
        chk_fresh_q    <= 1'b0;
        chk_next_idx_q <= smp_o.idx + IDX_ONE;
      end else if (chk_gap_q != PACE_FULL) begin
        chk_gap_q <= chk_gap_q + PACE_ONE;
      end
    end
  end

  a_accept_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      smp_o.valid && !chk_fresh_q |-> chk_gap_q >= PACE_FULL);
  a_early_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) early_o |=> !smp_o.valid);
  a_early_only_when_paced :
  assert property (@(posedge clk) disable iff (!rst_n) early_o |-> !chk_fresh_q || smp_o.valid);
  a_valid_from_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid |-> $past(smp_valid_i));
  a_valid_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid |=> !smp_o.valid);
  a_index_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) smp_o.valid |-> smp_o.idx == chk_next_idx_q);
`endif

endmodule

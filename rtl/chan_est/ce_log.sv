// chan_est leading-one log converter: LG(x) ~ 160 log10(x) in 1/16 dB from the
// position of the leading one and the six bits below it, two registered stages,
// no divider (specification, chan_est, "Bit-true arithmetic", log converter).

module ce_log
  import ce_pkg::*;
#(
    parameter type LG_REQ_T = ce_lg_req_t,
    parameter type LG_RSP_T = ce_lg_rsp_t
) (
    input  logic    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  LG_REQ_T req_i,
    output LG_RSP_T rsp_o
);

  localparam int unsigned POS_W = 6;  // leading-one position, 0 .. 41

  logic   [    POS_W-1:0] lead_pos;
  logic   [    SUM_W-1:0] norm;
  logic                   s1_valid_q;
  logic                   s1_zero_q;
  logic   [    POS_W-1:0] s1_pos_q;
  logic   [LG_MANT_W-1:0] s1_mant_q;
  logic                   s2_valid_q;
  logic                   s2_zero_q;
  ce_lg_t                 s2_lg_q;
  logic   [    POS_W-1:0] pos_idx;

  // Stage 1: the leading one and the mantissa bits below it (zeros shifted in
  // below bit 0 when the leading one is in bits 0 .. 5).
  always_comb begin
    lead_pos = '0;
    for (int bit_pos = 0; bit_pos < int'(SUM_W); bit_pos++) begin
      if (req_i.x[bit_pos]) begin
        lead_pos = POS_W'(unsigned'(bit_pos));
      end
    end
  end

  assign norm = req_i.x << (POS_W'(SUM_W - 1) - lead_pos);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= req_i.valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Datapath registers: loaded with their valid, read only with it.
  always_ff @(posedge clk) begin
    if (req_i.valid) begin
      s1_zero_q <= (req_i.x == '0);
      s1_pos_q  <= lead_pos;
      s1_mant_q <= norm[SUM_W-2-:LG_MANT_W];
    end
    if (s1_valid_q) begin
      s2_zero_q <= s1_zero_q;
      s2_lg_q   <= DBP[pos_idx] + DBM[s1_mant_q];
    end
  end

  // A position above the table cannot occur (x < 2^42); the index is limited so
  // that the lookup stays in range.
  assign pos_idx = (32'(s1_pos_q) >= LG_POS_N) ? POS_W'(LG_POS_N - 1) : s1_pos_q;

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = s2_valid_q;
    rsp_o.zero  = s2_zero_q;
    rsp_o.lg    = s2_lg_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  a_result_two_clocks_later :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> ##2 rsp_o.valid);
  a_leading_one :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid && req_i.x != '0 |-> norm[SUM_W-1])
  else $error("ce_log: normalization lost the leading one");
  a_position_range :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> 32'(s1_pos_q) < LG_POS_N);
`endif

endmodule

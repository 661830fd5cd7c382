// agc_mul: the block's one 12 x 12 signed multiplier. The meter's request register
// drives it in frame cycles 1 and 2; the product is registered here and valid one
// clock later (specification, "Energy meter and level", "The sample frame").

module agc_mul
  import agc_pkg::*;
#(
    parameter type MREQ_T = agc_mul_req_t,
    parameter type MRSP_T = agc_mul_rsp_t
) (
    input  logic  clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  MREQ_T req_i,
    output MRSP_T rsp_o
);

  logic signed [SAMPLE_W-1:0] operand_a;
  logic signed [SAMPLE_W-1:0] operand_b;
  logic                       rsp_valid_q;
  logic signed [  PROD_W-1:0] prod_q;

  assign operand_a = req_i.a;
  assign operand_b = req_i.b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_i.valid;
    end
  end

  // Datapath: the product register loads only with a request and is read only
  // with its valid, so it needs no reset.
  always_ff @(posedge clk) begin
    if (req_i.valid) begin
      prod_q <= PROD_W'(operand_a) * PROD_W'(operand_b);
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.prod  = prod_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  a_rsp_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |=> rsp_o.valid)
  else $error("agc_mul: request without a response one clock later");
  a_no_rsp_without_req :
  assert property (@(posedge clk) disable iff (!rst_n) !req_i.valid |=> !rsp_o.valid)
  else $error("agc_mul: response without a request one clock before");
`endif

endmodule

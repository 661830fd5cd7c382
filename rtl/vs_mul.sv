// vs_mul: the one shared 12 x 12 signed multiplier of the slot table. The request
// register of the scheduler drives it in multiplier slot m; the product and its
// accumulate tag are registered here and valid in m+1 (specification, "Sample frame
// and slot table", "RAM and multiplier timing"). The arm pulse flushes the response.

module vs_mul
  import vs_pkg::*;
#(
    parameter type MUL_REQ_T = vs_mul_req_t,
    parameter type MUL_RSP_T = vs_mul_rsp_t
) (
    input  logic     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic     flush_i,
    input  MUL_REQ_T req_i,
    output MUL_RSP_T rsp_o
);

  logic signed [SAMPLE_W-1:0] operand_a;
  logic signed [SAMPLE_W-1:0] operand_b;
  logic                       rsp_valid_q;
  vs_acc_cmd_t                rsp_tag_q;
  logic signed [  PROD_W-1:0] prod_q;

  assign operand_a = req_i.a;
  assign operand_b = req_i.b;

  // Control: the response valid and its tag follow the request by one clock; the arm
  // pulse cancels the product of a request issued before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_tag_q   <= '0;
    end else if (flush_i || !req_i.valid) begin
      rsp_valid_q <= 1'b0;
      rsp_tag_q   <= '0;
    end else begin
      rsp_valid_q <= 1'b1;
      rsp_tag_q   <= req_i.tag;
    end
  end

  // Datapath: the product register only loads with a request (no reset needed, it
  // is read only with its valid).
  always_ff @(posedge clk) begin
    if (req_i.valid) begin
      prod_q <= PROD_W'(operand_a) * PROD_W'(operand_b);
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.prod  = prod_q;
    rsp_o.tag   = rsp_tag_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  // A response follows every request by exactly one clock, unless the arm pulse
  // flushed it; there is no response without a request.
  a_rsp_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid && !flush_i |=> rsp_o.valid)
  else $error("vs_mul: request without a response one clock later");

  a_no_rsp_without_req :
  assert property (@(posedge clk) disable iff (!rst_n) !(req_i.valid && !flush_i) |=> !rsp_o.valid)
  else $error("vs_mul: response without a request one clock before");

  a_tag_only_with_rsp :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.tag.valid |-> rsp_o.valid)
  else $error("vs_mul: accumulate tag valid without a response");
`endif

endmodule

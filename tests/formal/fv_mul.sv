// Proof harness of vs_mul: a response with its tag and the exact product one clock
// after every request, none without one, none after a flush (specification,
// "Sample frame and slot table", multiplier timing), for SymbiYosys.

module fv_mul
  import vs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        flush_i,
    input vs_mul_req_t req_i
);

  vs_mul_rsp_t rsp;

  vs_mul #(
      .MUL_REQ_T(vs_mul_req_t),
      .MUL_RSP_T(vs_mul_rsp_t)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(flush_i),
      .req_i  (req_i),
      .rsp_o  (rsp)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // Reference: the request of the clock before and its product.
  logic                     issued_q;
  vs_acc_cmd_t              tag_q;
  logic signed [PROD_W-1:0] prod_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued_q <= 1'b0;
    else issued_q <= req_i.valid && !flush_i;
  end

  always_ff @(posedge clk) begin
    tag_q <= req_i.tag;
    if (req_i.valid) prod_q <= PROD_W'(req_i.a) * PROD_W'(req_i.b);
  end

  a_rsp_follows_req :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid == issued_q);
  a_tag_travels :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.tag == (issued_q ? tag_q : '0));
  a_product :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp.valid || (rsp.prod == prod_q));

endmodule

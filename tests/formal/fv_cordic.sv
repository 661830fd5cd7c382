// Proof harness of vs_cordic: the request/answer timing and the flush of the
// specification ("Bit-true arithmetic", CORDIC; "Interface", the arm edge) in
// one-expression form for SymbiYosys. Requests and flushes are unconstrained.

module fv_cordic
  import vs_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           flush_i,
    input vs_cordic_req_t req_i
);

  localparam int unsigned LATENCY = CORDIC_ITERS;  // request in k, answer in k+16

  logic           ready;
  vs_cordic_rsp_t rsp;

  vs_cordic #(
      .CREQ_T(vs_cordic_req_t),
      .CRSP_T(vs_cordic_rsp_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flush_i),
      .req_i      (req_i),
      .req_ready_o(ready),
      .rsp_o      (rsp)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- reference
  // due_q[j]: a request was accepted j+1 clocks ago and no flush came since.
  logic                          accepted;
  logic            [LATENCY-1:0] due_q;
  vs_cordic_mode_e               mode_q;
  logic                          in_flight;

  assign accepted  = req_i.valid && ready;
  assign in_flight = |due_q[LATENCY-2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) due_q <= '0;
    else if (flush_i) due_q <= '0;
    else due_q <= {due_q[LATENCY-2:0], accepted};
  end

  always_ff @(posedge clk) begin
    if (accepted) mode_q <= req_i.mode;
  end

  // ---------------------------------------------------------------- properties
  // An answer exactly 16 clocks after acceptance, and only then; a flush cancels
  // the operation in flight (no answer after a flush for a request before it).
  a_answer_at_16 :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid == (due_q[LATENCY-1] && !flush_i));
  // Ready exactly when idle or in the answer clock, never in a flush clock.
  a_ready_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ready == (!in_flight && !flush_i));
  // The answer carries the mode of its request.
  a_answer_mode :
  assert property (@(posedge clk) disable iff (!rst_n) !rsp.valid || (rsp.mode == mode_q));

  // ---------------------------------------------------------------- strengthening
  // The unit's iteration counter and busy flag follow the reference.
  a_inv_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) ((due_q & (due_q - 1'b1)) == '0));
  a_inv_busy :
  assert property (@(posedge clk) disable iff (!rst_n) dut.busy_q == in_flight);
  a_inv_rsp_valid :
  assert property (@(posedge clk) disable iff (!rst_n) dut.rsp_valid_q == due_q[LATENCY-1]);
  a_inv_mode :
  assert property (@(posedge clk) disable iff (!rst_n) !(|due_q) || (dut.mode_q == mode_q));
  for (genvar j = 0; j < LATENCY - 1; j++) begin : g_iter
    a_inv_iter :
    assert property (@(posedge clk) disable iff (!rst_n) !due_q[j] || (32'(dut.iter_q) == j + 1));
  end

endmodule

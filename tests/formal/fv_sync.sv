// Proof harness of vs_sync: the level two clocks after the pin and the registered
// one-clock rising-edge pulse (specification, "Interface"), for SymbiYosys.

module fv_sync (
    input logic clk,
    input logic rst_n,
    input logic async_i
);

  logic sync;
  logic rise;

  vs_sync #(
      .RESET_VALUE(1'b0)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(async_i),
      .sync_o (sync),
      .rise_o (rise)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // Reference: the pin delayed by one to four clocks.
  logic pin_d1_q;
  logic pin_d2_q;
  logic pin_d3_q;
  logic pin_d4_q;
  logic rise_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_d1_q    <= 1'b0;
      pin_d2_q    <= 1'b0;
      pin_d3_q    <= 1'b0;
      pin_d4_q    <= 1'b0;
      rise_prev_q <= 1'b0;
    end else begin
      pin_d1_q    <= async_i;
      pin_d2_q    <= pin_d1_q;
      pin_d3_q    <= pin_d2_q;
      pin_d4_q    <= pin_d3_q;
      rise_prev_q <= rise;
    end
  end

  // The level is the pin two clocks late; the pulse marks its first high clock,
  // one clock later, and is one clock wide.
  a_level_two_clocks :
  assert property (@(posedge clk) disable iff (!rst_n) sync == pin_d2_q);
  a_rise_on_edge :
  assert property (@(posedge clk) disable iff (!rst_n) rise == (pin_d3_q && !pin_d4_q));
  a_rise_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) !(rise && rise_prev_q));

endmodule

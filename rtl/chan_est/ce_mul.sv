// chan_est multiplier: one signed product of two registered operands, itself
// registered, loaded only in clocks with its enable (the stream's advance), so
// that a stalled pipeline keeps its products (specification, chan_est,
// "Schedule", multipliers).

module ce_mul #(
    parameter int unsigned A_W = 17,
    parameter int unsigned B_W = 14
) (
    input  logic                      clk,
    input  logic                      en_i,
    input  logic signed [    A_W-1:0] a_i,
    input  logic signed [    B_W-1:0] b_i,
    output logic signed [A_W+B_W-1:0] p_o
);

  logic signed [A_W+B_W-1:0] product;
  logic signed [A_W+B_W-1:0] p_q;

  assign product = (A_W + B_W)'(a_i) * (A_W + B_W)'(b_i);

  // Datapath register: read only with the item that loaded it, no reset.
  always_ff @(posedge clk) begin
    if (en_i) begin
      p_q <= product;
    end
  end

  assign p_o = p_q;

  // ---- assertions
`ifndef SYNTHESIS
  a_enable_known :
  assert property (@(posedge clk) !$isunknown(en_i));
`endif

endmodule

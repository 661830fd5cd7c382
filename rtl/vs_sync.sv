// Two-flop synchronizer for an asynchronous pin, with a registered rising-edge
// pulse. The only synchronizer in the design (specification, "Interface").

module vs_sync #(
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic async_i,
    output logic sync_o,
    output logic rise_o
);

  logic meta_q;  // first stage: may go metastable, resolves within one clock
  logic sync_q;  // second stage: safe to use
  logic sync_prev_q;
  logic rise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q      <= RESET_VALUE;
      sync_q      <= RESET_VALUE;
      sync_prev_q <= RESET_VALUE;
      rise_q      <= 1'b0;
    end else begin
      meta_q      <= async_i;
      sync_q      <= meta_q;
      sync_prev_q <= sync_q;
      rise_q      <= sync_q & ~sync_prev_q;
    end
  end

  assign sync_o = sync_q;
  assign rise_o = rise_q;

  // ---- assertions
`ifndef SYNTHESIS
  // The pulse follows the first clock of a high synchronized level, one clock wide.
  a_rise_after_edge :
  assert property (@(posedge clk) disable iff (!rst_n) rise_o |-> $past(
      sync_o
  ) && !$past(
      sync_o, 2
  ));
  a_rise_on_every_edge :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(sync_o) |=> rise_o);
  a_rise_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) rise_o |=> !rise_o);
`endif

endmodule

// chan_est input stage: a two-entry skid buffer on the framer's stream with a
// registered ready; its head is stage S0, taken by the sequencer (specification,
// chan_est, "Interface" and "Schedule").

module ce_in
  import ce_pkg::*;
#(
    parameter type IN_T = ce_in_t
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic signed [  DATA_W-1:0] in_i_i,
    input  logic signed [  DATA_W-1:0] in_q_i,
    input  logic        [   BIN_W-1:0] in_bin_i,
    input  logic                       in_last_i,
    input  logic                       in_kind_i,
    input  logic        [   IDX_W-1:0] in_index_i,
    input  logic        [IN_EXP_W-1:0] in_exp_i,
    output IN_T                        head_o,
    input  logic                       pop_i,
    output logic                       busy_o
);

  IN_T  in_value;
  IN_T  head_q;
  IN_T  skid_q;
  logic skid_valid_q;
  logic skid_valid_d;
  logic ready_q;
  logic take_head;
  logic accept;

  always_comb begin
    in_value          = '0;
    in_value.valid    = in_valid_i;
    in_value.x.i      = in_i_i;
    in_value.x.q      = in_q_i;
    in_value.bin      = in_bin_i;
    in_value.last     = in_last_i;
    in_value.kind     = in_kind_i;
    in_value.index    = in_index_i;
    in_value.exponent = in_exp_i;
  end

  // The framer sees a ready from its own flop: high while the skid entry is free
  // (low in reset).
  assign accept = in_valid_i && ready_q;
  assign take_head = !head_q.valid || pop_i;

  always_comb begin
    if (take_head) begin
      skid_valid_d = 1'b0;
    end else begin
      skid_valid_d = skid_valid_q || accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d;
      if (take_head) begin
        if (skid_valid_q) begin
          head_q <= skid_q;
        end else if (accept) begin
          head_q <= in_value;
        end else begin
          head_q.valid <= 1'b0;
        end
      end
    end
  end

  // Skid data: written before it is read (skid_valid_q), no reset.
  always_ff @(posedge clk) begin
    if (accept && !take_head) begin
      skid_q <= in_value;
    end
  end

  assign in_ready_o = ready_q;
  assign head_o = head_q;
  assign busy_o = head_q.valid || skid_valid_q;

  // ---- assertions
`ifndef SYNTHESIS
  // Bin order is checked from the first window end after reset: a reset may cut
  // the window in flight.
  logic             chk_synced_q;
  logic [BIN_W-1:0] chk_next_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_synced_q   <= 1'b0;
      chk_next_bin_q <= '0;
    end else if (in_valid_i && in_ready_o) begin
      chk_next_bin_q <= in_last_i ? '0 : in_bin_i + 1'b1;
      if (in_last_i) begin
        chk_synced_q <= 1'b1;
      end
    end
  end

  a_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i && !in_ready_o |=>
      in_valid_i && $stable(
      {in_i_i, in_q_i, in_bin_i, in_last_i, in_kind_i, in_index_i, in_exp_i}
  ))
  else $error("ce_in: the producer did not hold a value that was not taken");
  a_bins_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i && chk_synced_q |-> in_bin_i == chk_next_bin_q)
  else $error("ce_in: bins out of order");
  a_last_on_final_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i |-> in_last_i == (in_bin_i == BIN_W'(FFT_N - 1)))
  else $error("ce_in: last not on bin 511");
  a_exponent_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i |-> 32'(in_exp_i) <= IN_EXP_MAX)
  else $error("ce_in: block exponent above its range");
  localparam ce_data_t BOUND = ce_data_t'(STORE_MAX);
  a_component_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid_i |->
      in_i_i <= BOUND && in_i_i >= -BOUND && in_q_i <= BOUND && in_q_i >= -BOUND)
  else $error("ce_in: bin component beyond the framer's bound");
  a_ready_is_skid_free :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready_o |-> !skid_valid_q);
  a_no_value_lost :
  assert property (@(posedge clk) disable iff (!rst_n) accept && !take_head |-> !skid_valid_q)
  else $error("ce_in: a value accepted with the skid entry full");
`endif

endmodule

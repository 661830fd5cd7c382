// Twiddle ROM of the transform engine: W^e = C_e - jS_e for e = 0 .. 255 from
// the package's quarter-wave table (ff_pkg::ff_coef, evaluated at elaboration),
// looked up in cycles c1 and c2 of a butterfly and held for its two
// multiplier cycles (specification, fft_framer, "Schedule", butterfly).

module ff_fft_twiddle
  import ff_pkg::*;
(
    input  logic                   clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                   start_i,  // a butterfly reads in this clock (c0)
    input  logic     [BANK_AW-1:0] idx_i,    // its twiddle index e, from a flop
    output ff_coef_t               coef_o    // C_e, S_e in cycles c3 and c4
);

  // Control pipeline: a butterfly in c1, in c2 (reset).
  logic                   in_c1_q;
  logic                   in_c2_q;
  // Datapath, written before read: index in c1 .. c2, coefficients in c3 .. c4.
  logic     [BANK_AW-1:0] idx_q;
  ff_coef_t               coef_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_c1_q <= 1'b0;
      in_c2_q <= 1'b0;
    end else begin
      in_c1_q <= start_i;
      in_c2_q <= in_c1_q;
    end
  end

  // Butterflies come every BFLY_PERIOD clocks, so each register holds its
  // value for the two clocks its consumer needs it.
  always_ff @(posedge clk) begin
    if (start_i) begin
      idx_q <= idx_i;
    end
    if (in_c2_q) begin
      coef_q <= ff_coef({1'b0, idx_q});
    end
  end

  assign coef_o = coef_q;

  // ---- assertions
`ifndef SYNTHESIS
  a_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start_i));
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |=> !start_i);
  a_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> !$isunknown(idx_i));
`endif

endmodule

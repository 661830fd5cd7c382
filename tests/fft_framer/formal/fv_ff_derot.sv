// Proof harness of ff_derot: its fixed latency and the flush by an abandon
// (specification, fft_framer, "Schedule", derotator, and "Units and ports"), for
// SymbiYosys. The rotation's values are checked against the model in the benches.

module fv_ff_derot
  import ff_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input ff_rot_t rot_i,
    input logic    abandon_i
);

  ff_ld_t ld;
  logic   last;

  ff_derot #(
      .CFG  (FF_CFG_DEFAULT),
      .ROT_T(ff_rot_t),
      .LD_T (ff_ld_t)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .rot_i    (rot_i),
      .abandon_i(abandon_i),
      .ld_o     (ld),
      .last_o   (last)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- reference
  // What entered DEROT_LAT clocks ago, unless an abandon came in that clock or in
  // one of the DEROT_LAT - 1 after it.
  logic     [DEROT_LAT-1:0] ref_valid_q;
  logic     [DEROT_LAT-1:0] ref_first_q;
  logic     [DEROT_LAT-1:0] ref_last_q;
  ff_meta_t [DEROT_LAT-1:0] ref_meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_valid_q <= '0;
      ref_first_q <= '0;
      ref_last_q  <= '0;
    end else begin
      ref_valid_q <= {ref_valid_q[DEROT_LAT-2:0], rot_i.valid} & {DEROT_LAT{!abandon_i}};
      ref_first_q <= {ref_first_q[DEROT_LAT-2:0], rot_i.valid && rot_i.first} & {DEROT_LAT{!abandon_i}};
      ref_last_q  <= {ref_last_q[DEROT_LAT-2:0], rot_i.valid && rot_i.last} & {DEROT_LAT{!abandon_i}};
    end
  end

  always_ff @(posedge clk) ref_meta_q <= {ref_meta_q[DEROT_LAT-2:0], rot_i.meta};

  // ---------------------------------------------------------------- properties
  // ld_o follows rot_i by exactly DEROT_LAT clocks with its first, last and meta;
  // an abandon flushes what entered in its clock and the three before.
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ld.valid == ref_valid_q[DEROT_LAT-1]) && (ld.first == ref_first_q[DEROT_LAT-1]) &&
      (ld.last == ref_last_q[DEROT_LAT-1]) && (!ld.valid || (ld.meta == ref_meta_q[DEROT_LAT-1])));
  a_last_o :
  assert property (@(posedge clk) disable iff (!rst_n) last == (ld.valid && ld.last));

  // ---------------------------------------------------------------- strengthening
  a_inv_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dut.valid_q == ref_valid_q) && (dut.first_q == ref_first_q) && (dut.last_q == ref_last_q) &&
      ((ref_first_q & ~ref_valid_q) == '0) && ((ref_last_q & ~ref_valid_q) == '0) &&
      ((dut.meta_q[DEROT_LAT-1] == ref_meta_q[DEROT_LAT-1]) || !ref_valid_q[DEROT_LAT-1]) &&
      ((dut.meta_q[DEROT_LAT-2] == ref_meta_q[DEROT_LAT-2]) || !ref_valid_q[DEROT_LAT-2]) &&
      ((dut.meta_q[DEROT_LAT-3] == ref_meta_q[DEROT_LAT-3]) || !ref_valid_q[DEROT_LAT-3]) &&
      ((dut.meta_q[0] == ref_meta_q[0]) || !ref_valid_q[0]));

endmodule

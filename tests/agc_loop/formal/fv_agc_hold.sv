// Proof harness of agc_hold: an independent count of the accepted samples under
// hold, and the hold timeout's rules in one-expression form for SymbiYosys
// (agc_loop, "Proofs").

module fv_agc_hold
  import agc_pkg::*;
#(
    parameter int unsigned HOLD_MAX = AGC_CFG_DEFAULT.hold_max
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic smp_valid_i,
    input logic hold_i
);

  function automatic agc_cfg_t make_cfg();
    agc_cfg_t cfg;
    cfg = AGC_CFG_DEFAULT;
    cfg.hold_max = HOLD_MAX;
    return cfg;
  endfunction

  localparam agc_cfg_t CFG = make_cfg();
  localparam int unsigned CNT_W = HOLD_W + 1;
  localparam logic [CNT_W-1:0] CNT_MAX = CNT_W'(HOLD_MAX);

  logic hold;
  logic tmo;

  agc_hold #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear_i),
      .smp_valid_i(smp_valid_i),
      .hold_i     (hold_i),
      .hold_o     (hold),
      .tmo_o      (tmo)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- reference
  // count_q: accepted samples with hold_i high since hold_i was last low, saturating
  // at hold_max; the hold is effective while it is below hold_max.
  logic [CNT_W-1:0] count_q;
  logic             release_ref;
  logic             tmo_ref_q;

  assign release_ref = (HOLD_MAX != 0) && hold_i && smp_valid_i && (count_q == CNT_MAX - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q   <= '0;
      tmo_ref_q <= 1'b0;
    end else begin
      if (!hold_i) count_q <= '0;
      else if (smp_valid_i && (count_q != CNT_MAX)) count_q <= count_q + 1'b1;
      tmo_ref_q <= (tmo_ref_q && !clear_i) || release_ref;
    end
  end

  // ---------------------------------------------------------------- properties
  // No timeout configured: the effective hold is hold_i and the flag stays low.
  // With one: the hold is effective exactly until the hold_max-th accepted sample
  // under it has passed (released from the next clock), until hold_i falls.
  a_hold_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold == (hold_i && ((HOLD_MAX == 0) || (count_q < CNT_MAX))));
  // hold_tmo_o rises in the clock after the release, is sticky and is cleared by the
  // enable edge (a release in the same clock sets it again).
  a_tmo_flag :
  assert property (@(posedge clk) disable iff (!rst_n) tmo == tmo_ref_q);

  // ---------------------------------------------------------------- strengthening
  if (HOLD_MAX != 0) begin : g_inv
    a_inv_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        (dut.g_timeout.released_q == (count_q == CNT_MAX)) &&
        ((count_q == CNT_MAX) ? (CNT_W'(dut.g_timeout.count_q) == CNT_MAX - 1'b1) :
        (CNT_W'(dut.g_timeout.count_q) == count_q)));
  end
  a_inv_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CNT_MAX);

endmodule

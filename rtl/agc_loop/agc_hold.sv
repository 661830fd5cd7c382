// agc_loop hold timeout: counts the accepted samples under hold_i and releases a hold
// that lasts hold_max of them until hold_i falls, with a sticky flag; the effective
// hold goes to the meter and the controller (specification, "Interface").

module agc_hold
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG = AGC_CFG_DEFAULT
) (
    input  logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic clear_i,
    input  logic smp_valid_i,
    input  logic hold_i,
    output logic hold_o,
    output logic tmo_o
);

  localparam logic [HOLD_W-1:0] HOLD_LAST = HOLD_W'(CFG.hold_max - 1);
  localparam logic [HOLD_W-1:0] HOLD_ONE = HOLD_W'(1);

  logic released;
  logic release_now;
  logic tmo_q;

  if (CFG.hold_max == 0) begin : g_no_timeout
    // No timeout configured: the hold is hold_i itself and there is no counter.
    assign released    = 1'b0;
    assign release_now = 1'b0;
  end else begin : g_timeout
    logic [HOLD_W-1:0] count_q;
    logic              released_q;

    // The hold_max-th accepted sample under this hold releases it at the end of its
    // frame cycle 0.
    assign release_now = hold_i && !released_q && smp_valid_i && (count_q == HOLD_LAST);

    // Samples under the current hold, and the release; both start again in any
    // clock in which hold_i is low.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q    <= '0;
        released_q <= 1'b0;
      end else if (!hold_i) begin
        count_q    <= '0;
        released_q <= 1'b0;
      end else if (release_now) begin
        released_q <= 1'b1;
      end else if (smp_valid_i && !released_q) begin
        count_q <= count_q + HOLD_ONE;
      end
    end

    assign released = released_q;

`ifndef SYNTHESIS
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= HOLD_LAST)
    else $error("agc_hold: sample count beyond hold_max - 1");
`endif
  end

  // Sticky flag: cleared by the enable edge; a release in the same clock sets it again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmo_q <= 1'b0;
    end else begin
      tmo_q <= (tmo_q && !clear_i) || release_now;
    end
  end

  assign hold_o = hold_i && !released;
  assign tmo_o  = tmo_q;

  // ---- assertions
`ifndef SYNTHESIS
  // An independent count of the accepted samples under hold since hold_i was last
  // low, saturating at hold_max: the hold is effective exactly while it is below.
  localparam int unsigned CHK_W = HOLD_W + 1;
  localparam logic [CHK_W-1:0] CHK_MAX = CHK_W'(CFG.hold_max);
  logic [CHK_W-1:0] chk_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_count_q <= '0;
    end else if (!hold_i) begin
      chk_count_q <= '0;
    end else if (smp_valid_i && (chk_count_q != CHK_MAX)) begin
      chk_count_q <= chk_count_q + 1'b1;
    end
  end

  a_hold_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) hold_o |-> hold_i)
  else $error("agc_hold: effective hold without hold_i");
  a_release_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_o == (hold_i && ((CFG.hold_max == 0) || (chk_count_q < CHK_MAX))))
  else $error("agc_hold: hold released at the wrong sample count");
  a_tmo_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) release_now |=> tmo_o)
  else $error("agc_hold: release without hold_tmo_o");
  a_tmo_rise_on_release :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(tmo_o) |-> $past(release_now))
  else $error("agc_hold: hold_tmo_o rose without a release");
  a_tmo_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear_i && !release_now |=> !tmo_o)
  else $error("agc_hold: hold_tmo_o not cleared by the enable edge");
`endif

endmodule

// Lookback ring wrapper: a logical 2,048 x 24-bit single-port ring on one IHP
// SG13G2 macro RM_IHPSG13_1P_1024x64_c2_bm_bist, two samples a 64-bit word; a
// write stores one lane, a read returns both lanes in the next clock
// (specification, fft_framer, "Windows, ring and buffers").

module ff_ring_ram
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG        = FF_CFG_DEFAULT,
    parameter type     RING_REQ_T = ff_ring_req_t,
    parameter type     RING_RSP_T = ff_ring_rsp_t
) (
    input  logic      clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  RING_REQ_T req_i,
    output RING_RSP_T rsp_o
);

  localparam int unsigned MACRO_W = 64;
  localparam int unsigned LANE0_LSB = 0;
  localparam int unsigned LANE1_LSB = 32;
  localparam int unsigned LANE_PAD_W = LANE1_LSB - SMP_WORD_W;

  logic                    macro_men;
  logic                    macro_wen;
  logic                    macro_ren;
  logic [RING_WORD_AW-1:0] macro_addr;
  logic [     MACRO_W-1:0] macro_din;
  logic [     MACRO_W-1:0] macro_bm;
  // verilator lint_off UNUSEDSIGNAL
  // Bits 31..24 and 63..56 are the padding above each 24-bit lane, never read.
  logic [     MACRO_W-1:0] macro_dout;
  // verilator lint_on UNUSEDSIGNAL
  logic                    rsp_valid_q;

  // Pins straight from the loader's request flops: wiring and one gate each.
  assign macro_men = req_i.valid;
  assign macro_wen = req_i.write;
  assign macro_ren = !req_i.write;
  assign macro_addr = req_i.addr[RING_AW-1:1];
  assign macro_din = {{LANE_PAD_W{1'b0}}, req_i.wdata, {LANE_PAD_W{1'b0}}, req_i.wdata};
  assign macro_bm = {
    {LANE_PAD_W{1'b0}},
    {SMP_WORD_W{req_i.addr[0]}},
    {LANE_PAD_W{1'b0}},
    {SMP_WORD_W{!req_i.addr[0]}}
  };

  RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (macro_men),
      .A_WEN      (macro_wen),
      .A_REN      (macro_ren),
      .A_ADDR     (macro_addr),
      .A_DIN      (macro_din),
      .A_DLY      (1'b1),
      .A_DOUT     (macro_dout),
      .A_BM       (macro_bm),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_i.valid && !req_i.write;
    end
  end

  // Both lanes, no mux: the macro's clock-to-out (7.35 ns slow corner) sees
  // only the loader's capture flop.
  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.rdata = {macro_dout[LANE1_LSB+:SMP_WORD_W], macro_dout[LANE0_LSB+:SMP_WORD_W]};
  end

  // ---- assertions
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_i.valid));
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> !$isunknown(
      {req_i.write, req_i.addr}
  ));
  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> 32'(req_i.addr) < CFG.ring_depth);
  a_read_xor_write :
  assert property (@(posedge clk) disable iff (!rst_n) macro_men |-> macro_wen != macro_ren);
  a_write_mask_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) macro_men && macro_wen |-> $countones(
      macro_bm
  ) == int'(SMP_WORD_W));
  a_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.valid |-> $past(
      req_i.valid && !req_i.write
  ));
`endif

endmodule

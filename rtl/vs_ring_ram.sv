// Ring RAM wrapper: a logical depth x 24-bit single-port ring on one IHP SG13G2
// macro RM_IHPSG13_1P_2048x64_c2_bm_bist, two samples per 64-bit word, one access
// per clock, read data in the next clock (specification, "Units", the SRAM macro).

module vs_ring_ram
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG       = VS_CFG_DEFAULT,
    parameter type     RAM_REQ_T = vs_ram_req_t,
    parameter type     RAM_RSP_T = vs_ram_rsp_t
) (
    input  logic     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  RAM_REQ_T req_i,
    output RAM_RSP_T rsp_o
);

  // Macro geometry: word = addr[ADDR_W-1:1], lane = addr[0].
  localparam int unsigned MACRO_W = 64;
  localparam int unsigned MACRO_AW = ADDR_W - 1;
  localparam int unsigned LANE0_LSB = 0;
  localparam int unsigned LANE1_LSB = 32;
  localparam int unsigned LANE_PAD_W = LANE1_LSB - WORD_W;

  logic                macro_men;
  logic                macro_wen;
  logic                macro_ren;
  logic [MACRO_AW-1:0] macro_addr;
  logic [ MACRO_W-1:0] macro_din;
  logic [ MACRO_W-1:0] macro_bm;
  // verilator lint_off UNUSEDSIGNAL
  // Bits 31..24 and 63..56 are the padding above each 24-bit lane, never read.
  logic [ MACRO_W-1:0] macro_dout;
  // verilator lint_on UNUSEDSIGNAL
  logic                lane_sel_q;
  logic                rsp_valid_q;
  logic                is_read;

  // Pins straight from the scheduler's request flops: wiring and one gate each,
  // so the macro's setup is met with the whole clock.
  assign macro_men = req_i.valid;
  assign macro_wen = req_i.write;
  assign macro_ren = !req_i.write;
  assign macro_addr = req_i.addr[ADDR_W-1:1];
  assign macro_din = {{LANE_PAD_W{1'b0}}, req_i.wdata, {LANE_PAD_W{1'b0}}, req_i.wdata};
  assign macro_bm = {
    {LANE_PAD_W{1'b0}}, {WORD_W{req_i.addr[0]}}, {LANE_PAD_W{1'b0}}, {WORD_W{!req_i.addr[0]}}
  };

  RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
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

  // The lane select is a flop, so the macro's clock-to-out (9.05 ns slow corner)
  // sees only the lane mux before the requester's capture flop.
  assign is_read = req_i.valid && !req_i.write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sel_q  <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= is_read;
      if (is_read) begin
        lane_sel_q <= req_i.addr[0];
      end
    end
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.rdata = lane_sel_q ? macro_dout[LANE1_LSB+:WORD_W] : macro_dout[LANE0_LSB+:WORD_W];
  end

  // ---- assertions
`ifndef SYNTHESIS
  // Under SYNTHESIS the macro is the PDK's black box and nothing here is read.
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_i.valid));
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> !$isunknown(
      {req_i.write, req_i.addr}
  ));
  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> 32'(req_i.addr) < CFG.depth);
  a_read_xor_write :
  assert property (@(posedge clk) disable iff (!rst_n) macro_men |-> macro_wen != macro_ren);
  a_write_mask_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) macro_men && macro_wen |-> $countones(
      macro_bm
  ) == int'(WORD_W));
  a_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.valid |-> $past(
      req_i.valid && !req_i.write
  ));
`endif

endmodule

// chan_est RAM wrapper: the reciprocal table and the copy buffer as the two
// halves of one RM_IHPSG13_1P_512x64_c2_bm_bist, one word per bin, one access
// per clock, read data in the clock after the access (specification, chan_est,
// "Schedule", RAM port).

module ce_ram
  import ce_pkg::*;
#(
    parameter type RAM_REQ_T = ce_ram_req_t,
    parameter type RAM_RSP_T = ce_ram_rsp_t
) (
    input  logic     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  RAM_REQ_T req_i,
    input  logic     adv_i,
    output RAM_RSP_T rsp_o
);

  localparam logic [HALF_W-1:0] HALF_ONES = '1;
  localparam logic [HALF_W-1:0] HALF_ZEROS = '0;

  logic                   macro_men;
  logic                   macro_wen;
  logic                   macro_ren;
  logic      [RAM_AW-1:0] macro_addr;
  logic      [ RAM_W-1:0] macro_din;
  logic      [ RAM_W-1:0] macro_bm;
  logic      [ RAM_W-1:0] macro_dout;
  logic                   rsp_valid_q;
  ce_owner_e              rsp_owner_q;

  // Pins from the request register: one gate on the enable (the stream's
  // advance, itself a flop), wiring elsewhere. A write sets its half's mask.
  assign macro_men = req_i.valid && adv_i;
  assign macro_wen = req_i.write;
  assign macro_ren = !req_i.write;
  assign macro_addr = req_i.addr;
  assign macro_din = {req_i.wdata, req_i.wdata};
  assign macro_bm   = (req_i.half == CE_HALF_TABLE) ? {HALF_ONES, HALF_ZEROS} : {HALF_ZEROS, HALF_ONES};

  RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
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
      rsp_owner_q <= CE_OWNER_STREAM;
    end else begin
      rsp_valid_q <= macro_men && !req_i.write;
      rsp_owner_q <= req_i.owner;
    end
  end

  // The macro's output goes to its capture flops with no logic between
  // (6.48 ns clock-to-out at the slow corner). It holds while no read executes.
  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.owner = rsp_owner_q;
    rsp_o.rdata = macro_dout;
  end

  // ---- assertions
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req_i.valid, adv_i}));
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> !$isunknown(
      {req_i.write, req_i.half, req_i.owner, req_i.addr}
  ));
  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid && req_i.write |-> !$isunknown(
      req_i.wdata
  ));
  // One access per clock, read or write, never write-through.
  a_read_xor_write :
  assert property (@(posedge clk) disable iff (!rst_n) macro_men |-> macro_wen != macro_ren);
  a_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.valid |-> $past(
      macro_men && !req_i.write
  ));
  // A write never touches both halves: the table and the copy buffer stay apart.
  a_one_half :
  assert property (@(posedge clk) disable iff (!rst_n) macro_men && macro_wen |->
      (macro_bm[RAM_W-1:HALF_W] == '0) != (macro_bm[HALF_W-1:0] == '0));
`endif

endmodule

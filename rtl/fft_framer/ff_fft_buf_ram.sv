// Window buffer bank wrapper: one bank of 256 x 32-bit words ({Q, I}) on one
// IHP SG13G2 macro RM_IHPSG13_1P_256x32_c2_bm_bist; one access per clock, read
// data in the next clock (specification, fft_framer, "Windows, ring and
// buffers").

module ff_fft_buf_ram
  import ff_pkg::*;
#(
    parameter type BANK_REQ_T = ff_bank_req_t,
    parameter type BANK_RSP_T = ff_bank_rsp_t
) (
    input  logic      clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  BANK_REQ_T req_i,
    output BANK_RSP_T rsp_o
);

  logic                  macro_men;
  logic                  macro_wen;
  logic                  macro_ren;
  logic [   BANK_AW-1:0] macro_addr;
  logic [BUF_WORD_W-1:0] macro_din;
  logic [BUF_WORD_W-1:0] macro_dout;
  logic                  rsp_valid_q;

  // Pins straight from the engine's request flops: wiring and one gate each.
  // Whole words only, so the bit mask is tied to all ones.
  assign macro_men  = req_i.valid;
  assign macro_wen  = req_i.write;
  assign macro_ren  = !req_i.write;
  assign macro_addr = req_i.addr;
  assign macro_din  = req_i.wdata;

  RM_IHPSG13_1P_256x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (macro_men),
      .A_WEN      (macro_wen),
      .A_REN      (macro_ren),
      .A_ADDR     (macro_addr),
      .A_DIN      (macro_din),
      .A_DLY      (1'b1),
      .A_DOUT     (macro_dout),
      .A_BM       ('1),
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

  // The macro's clock-to-out (5.19 ns slow corner) goes to the engine's
  // capture flops through one buffer-and-bank mux only.
  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q;
    rsp_o.rdata = macro_dout;
  end

  // ---- assertions
`ifndef SYNTHESIS
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_i.valid));
  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> !$isunknown(
      {req_i.write, req_i.addr}
  ));
  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid && req_i.write |-> !$isunknown(
      req_i.wdata
  ));
  a_read_xor_write :
  assert property (@(posedge clk) disable iff (!rst_n) macro_men |-> macro_wen != macro_ren);
  a_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.valid |-> $past(
      req_i.valid && !req_i.write
  ));
`endif

endmodule

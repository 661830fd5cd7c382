// Proof harness of vs_ring_ram over a proof model of the SRAM macro: a read returns
// the last sample written to its ring address, in the next clock, for any address;
// one lane per write (specification, "Units", the SRAM macro), for SymbiYosys.

module fv_ring_ram
  import vs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input vs_ram_req_t req_i
);

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;

  vs_ram_rsp_t rsp;

  vs_ring_ram #(
      .CFG      (CFG),
      .RAM_REQ_T(vs_ram_req_t),
      .RAM_RSP_T(vs_ram_rsp_t)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(req_i),
      .rsp_o(rsp)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // Reference: one watched ring address, any of them (its word is the proof
  // model's probe word), and the sample last written there (the macro starts with
  // arbitrary contents, so only written data count).
  logic              watch_lane;  // a flop without reset that keeps its value
  logic [ADDR_W-1:0] watch_addr;
  logic              written_q;
  logic [WORD_W-1:0] watch_data_q;
  logic              read_q;  // a read of the watched address in the clock before
  logic              any_read_q;  // a read of any address in the clock before
  logic              hit;

  always_ff @(posedge clk) watch_lane <= watch_lane;
  assign watch_addr = {dut.u_macro.probe_addr, watch_lane};
  assign hit = req_i.valid && (req_i.addr == watch_addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q  <= 1'b0;
      read_q     <= 1'b0;
      any_read_q <= 1'b0;
    end else begin
      if (hit && req_i.write) written_q <= 1'b1;
      read_q     <= hit && !req_i.write;
      any_read_q <= req_i.valid && !req_i.write;
    end
  end

  always_ff @(posedge clk) begin
    if (hit && req_i.write) watch_data_q <= req_i.wdata;
  end

  // The ring is 4096 samples: every address a request may carry is in range.
  m_addr_in_range :
  assume property (@(posedge clk) !req_i.valid || (32'(req_i.addr) < CFG.depth));

  a_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rsp.valid == any_read_q);
  a_read_returns_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_q && written_q) || (rsp.rdata == watch_data_q));
  a_write_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(dut.macro_men && dut.macro_wen) || (dut.macro_bm[31:0] == '0) != (dut.macro_bm[63:32] == '0));
  a_read_xor_write :
  assert property (@(posedge clk) disable iff (!rst_n) !dut.macro_men || (dut.macro_wen != dut.macro_ren));

  // Strengthening: the macro word of the watched address holds the written sample.
  logic [63:0] watch_word;
  assign watch_word = dut.u_macro.probe_word;

  a_inv_store :
  assert property (@(posedge clk) disable iff (!rst_n)
      !written_q || ((watch_addr[0] ? watch_word[32+:WORD_W] : watch_word[0+:WORD_W]) == watch_data_q));

endmodule

// vs_corr with its reset tied off, as M01 connects it at the top level: its outputs
// against vs_corr's own show that vs_corr's logic does not read rst_n.

module corr_rst_tied
  import vs_pkg::*;
(
    input  logic                      clk,
    // verilator lint_off UNUSEDSIGNAL
    // The reset of the original port list, not connected on purpose.
    input  logic                      rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  vs_mul_rsp_t               mul_rsp_i,
    input  vs_frame_end_t             frame_end_i,
    output logic signed   [ACC_W-1:0] r_acc_o,
    output vs_corr_res_t              res_o
);

  vs_corr u_corr (
      .clk        (clk),
      .rst_n      (1'b1),
      .mul_rsp_i  (mul_rsp_i),
      .frame_end_i(frame_end_i),
      .r_acc_o    (r_acc_o),
      .res_o      (res_o)
  );

endmodule

// Cover points of the transform engine at its ports, bound into every ff_fft (a
// module of instances only): a whole window handed to the output stage, of each
// kind and both directions (specification, fft_framer, "Units and ports").

module ff_cov_fft
  import ff_pkg::*;
#(
    parameter type FOUT_T = ff_fout_t
) (
    input logic  clk,
    input logic  rst_n,
    input FOUT_T fout_o,
    input logic  fout_ready_i
);

  c_reference_window_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      fout_o.valid && fout_ready_i && fout_o.last && fout_o.meta.kind == FF_KIND_REF);

  c_payload_window_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      fout_o.valid && fout_ready_i && fout_o.last && fout_o.meta.kind == FF_KIND_PAY);

  c_inverse_window_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      fout_o.valid && fout_ready_i && fout_o.last && fout_o.meta.inverse);

endmodule

bind ff_fft ff_cov_fft #(
    .FOUT_T(FOUT_T)
) u_cov_fft (
    .clk         (clk),
    .rst_n       (rst_n),
    .fout_o      (fout_o),
    .fout_ready_i(fout_ready_i)
);

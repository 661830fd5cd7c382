// Cover points of the derotator, bound into every ff_derot: the table index in
// every quadrant and an abandon that flushes values in flight (specification,
// fft_framer, "Bit-true arithmetic", rotator, and "Units and ports").

module ff_cov_derot
  import ff_pkg::*;
#(
    parameter type ROT_T = ff_rot_t
) (
    input logic                 clk,
    input logic                 rst_n,
    input ROT_T                 rot_i,
    input logic                 abandon_i,
    input logic [   TAB_AW-1:0] tab_k,
    input logic [DEROT_LAT-1:0] valid_q
);

  covergroup cg_ff_derot_quadrant;
    cp_quadrant: coverpoint tab_k[TAB_AW-1:TAB_AW-2] {
      bins q0 = {0}; bins q1 = {1}; bins q2 = {2}; bins q3 = {3};
    }
  endgroup

  cg_ff_derot_quadrant quadrant_cg = new();

  always @(posedge clk) begin
    if (rst_n && rot_i.valid) quadrant_cg.sample();
  end

  c_abandon_flushes :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && (valid_q != '0));

endmodule

bind ff_derot ff_cov_derot #(
    .ROT_T(ROT_T)
) u_cov_derot (
    .clk      (clk),
    .rst_n    (rst_n),
    .rot_i    (rot_i),
    .abandon_i(abandon_i),
    .tab_k    (tab_k),
    .valid_q  (valid_q)
);

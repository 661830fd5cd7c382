// Cover points of the whole block, bound into agc_loop: a load while the meter
// blanks, a hold that spans a window end, the loop held at its highest code (tiny input) (specification, "Interface", error cases).

module agc_cov_loop
  import agc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic load_i,
    input logic hold,
    input logic restart,
    input logic at_max_o,
    input logic gain_upd_o,
    input logic settled_o,
    input logic [BLANK_W-1:0] blank_q
);

  c_load_while_blanking :
  cover property (@(posedge clk) disable iff (!rst_n) load_i && blank_q != '0);
  c_change_by_loop :
  cover property (@(posedge clk) disable iff (!rst_n) restart && !load_i);
  c_at_max :
  cover property (@(posedge clk) disable iff (!rst_n) at_max_o && !gain_upd_o);
  c_settled :
  cover property (@(posedge clk) disable iff (!rst_n) settled_o && !hold);

endmodule

bind agc_loop agc_cov_loop u_cov_loop (
    .clk       (clk),
    .rst_n     (rst_n),
    .load_i    (load_i),
    .hold      (hold),
    .restart   (restart),
    .at_max_o  (at_max_o),
    .gain_upd_o(gain_upd_o),
    .settled_o (settled_o),
    .blank_q   (u_meter.blank_q)
);

// Cover points of the block at its ports, bound into every fft_framer (a module of
// instances only): reset in operation, a window delivered while the next pulse is
// framed, every flag raised, and the payload index wrap at the ports
// (specification, fft_framer, "Interface" and "Framing", error cases).

module ff_cov_top
  import ff_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             sym_start_i,
    input logic             enable_i,
    input logic             busy_o,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic             out_last_o,
    input logic             out_kind_o,
    input logic [IDX_W-1:0] out_index_o,
    input logic             overrun_o,
    input logic             restart_o,
    input logic             drop_o,
    input logic             nocfo_o,
    input logic             abandon_o
);

  // Without a disable: the reset itself is the event.
  c_reset_in_operation :
  cover property (@(posedge clk) rst_n && busy_o ##1 !rst_n);

  c_window_delivered :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid_o && out_ready_i && out_last_o);

  c_pulse_while_delivering :
  cover property (@(posedge clk) disable iff (!rst_n) sym_start_i && enable_i && out_valid_o);

  c_payload_index_wrap_out :
  cover property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && out_ready_i && out_last_o && out_kind_o && out_index_o == '0);

  c_flag_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(overrun_o));

  c_flag_restart :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(restart_o));

  c_flag_drop :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(drop_o));

  c_flag_nocfo :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(nocfo_o));

  c_flag_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(abandon_o));

endmodule

bind fft_framer ff_cov_top u_cov_top (
    .clk        (clk),
    .rst_n      (rst_n),
    .sym_start_i(sym_start_i),
    .enable_i   (enable_i),
    .busy_o     (busy_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_last_o (out_last_o),
    .out_kind_o (out_kind_o),
    .out_index_o(out_index_o),
    .overrun_o  (overrun_o),
    .restart_o  (restart_o),
    .drop_o     (drop_o),
    .nocfo_o    (nocfo_o),
    .abandon_o  (abandon_o)
);

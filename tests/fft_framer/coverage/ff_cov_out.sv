// Cover points of the output stage, bound into every ff_out: the skid register in
// use, every event with clr_i in its clock, two windows abandoned by one pulse,
// and every count saturating (specification, fft_framer, "Interface" and "Framing").

module ff_cov_out
  import ff_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             accept,
    input logic             take_head,
    input logic             out_valid_o,
    input logic             out_ready_i,
    input logic             early_i,
    input logic             restart_i,
    input logic             drop_i,
    input logic             nocfo_i,
    input logic             abandon_load_i,
    input logic [      1:0] abandon_n,
    input logic             clr_i,
    input logic [CNT_W-1:0] overrun_cnt_o,
    input logic [CNT_W-1:0] restart_cnt_o,
    input logic [CNT_W-1:0] drop_cnt_o,
    input logic [CNT_W-1:0] abandon_cnt_o
);

  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  c_skid_used :
  cover property (@(posedge clk) disable iff (!rst_n) accept && !take_head);

  c_output_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid_o && !out_ready_i);

  c_clr_with_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) clr_i && early_i);

  c_clr_with_restart :
  cover property (@(posedge clk) disable iff (!rst_n) clr_i && restart_i);

  c_clr_with_drop :
  cover property (@(posedge clk) disable iff (!rst_n) clr_i && drop_i);

  c_clr_with_nocfo :
  cover property (@(posedge clk) disable iff (!rst_n) clr_i && nocfo_i);

  c_clr_with_abandon :
  cover property (@(posedge clk) disable iff (!rst_n) clr_i && abandon_n != '0);

  c_abandon_two :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_n == 2'd2);

  c_abandon_load_and_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_load_i && abandon_n == 2'd2);

  c_overrun_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_cnt_o == CNT_MAX && early_i && !clr_i);

  c_restart_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) restart_cnt_o == CNT_MAX && restart_i && !clr_i);

  c_drop_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) drop_cnt_o == CNT_MAX && drop_i && !clr_i);

  c_abandon_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      abandon_cnt_o >= CNT_MAX - 8'(abandon_n) + 1'b1 && abandon_n != '0 && !clr_i);

endmodule

bind ff_out ff_cov_out u_cov_out (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept        (accept),
    .take_head     (take_head),
    .out_valid_o   (out_valid_o),
    .out_ready_i   (out_ready_i),
    .early_i       (early_i),
    .restart_i     (restart_i),
    .drop_i        (drop_i),
    .nocfo_i       (nocfo_i),
    .abandon_load_i(abandon_load_i),
    .abandon_n     (abandon_n),
    .clr_i         (clr_i),
    .overrun_cnt_o (overrun_cnt_o),
    .restart_cnt_o (restart_cnt_o),
    .drop_cnt_o    (drop_cnt_o),
    .abandon_cnt_o (abandon_cnt_o)
);

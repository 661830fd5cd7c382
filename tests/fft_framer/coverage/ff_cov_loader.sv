// Cover points of the loader, bound into every ff_loader: windows starting on an
// even and an odd sample, a read held back by a sample write, the ring filling up,
// and abandons with a load and a read in flight (specification, fft_framer,
// "Schedule", ring port, and "Units and ports").

module ff_cov_loader
  import ff_pkg::*;
#(
    parameter type WIN_T = ff_win_t,
    parameter type SMP_T = ff_smp_t
) (
    input logic             clk,
    input logic             rst_n,
    input SMP_T             smp_i,
    input WIN_T             win_i,
    input logic             abandon_i,
    input logic             active_q,
    input logic             req_is_read,
    input logic             rd_pending,   // samples of the window left to read
    input logic [      2:0] fifo_cnt_q,
    input logic [RING_AW:0] fill_q
);

  localparam logic [RING_AW:0] FILL_FULL = (RING_AW + 1)'(1 << RING_AW);

  c_window_even_start :
  cover property (@(posedge clk) disable iff (!rst_n) win_i.valid && !win_i.start[0]);

  c_window_odd_start :
  cover property (@(posedge clk) disable iff (!rst_n) win_i.valid && win_i.start[0]);

  // The write wins the port: a read that the window wants waits for it.
  c_read_behind_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      active_q && !abandon_i && rd_pending && !req_is_read && smp_i.valid);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) fill_q != FILL_FULL ##1 fill_q == FILL_FULL);

  c_ring_address_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) smp_i.valid && smp_i.idx[RING_AW-1:0] == '0 &&
      fill_q == FILL_FULL);

  c_abandon_active_load :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && active_q && fifo_cnt_q != '0);

  // The answer of this read arrives in the next clock and is dropped.
  c_abandon_read_on_port :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && req_is_read);

endmodule

bind ff_loader ff_cov_loader #(
    .WIN_T(WIN_T),
    .SMP_T(SMP_T)
) u_cov_loader (
    .clk        (clk),
    .rst_n      (rst_n),
    .smp_i      (smp_i),
    .win_i      (win_i),
    .abandon_i  (abandon_i),
    .active_q   (active_q),
    .req_is_read(req_is_read),
    .rd_pending (rd_left_q != '0),
    .fifo_cnt_q (fifo_cnt_q),
    .fill_q     (fill_q)
);

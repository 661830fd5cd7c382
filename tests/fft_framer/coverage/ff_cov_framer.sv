// Cover points of the framing state machine, bound into every ff_framer: a pulse in
// every state and with every setting, pulses ignored, without an offset, in
// consecutive clocks and with a sample in the pulse clock, both drop causes, the
// ends of a list, the payload index wrap and reference 0 sent at the deadline
// (specification, fft_framer, "Framing").

module ff_cov_framer
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG = FF_CFG_DEFAULT
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sym_start_i,
    input logic                     enable_i,
    input logic                     cfo_valid_i,
    input logic         [      1:0] ref_windows_i,
    input logic         [IDX_W-1:0] sym_count_i,
    input logic                     smp_valid,
    input ff_fr_state_e             state_q,
    input logic                     pulse,
    input logic                     start,
    input logic                     drop,
    input logic                     advance,
    input logic                     has_next,
    input logic                     last_payload,
    input ff_kind_e                 nw_kind_q,
    input logic         [IDX_W-1:0] nw_index_q,
    input logic signed  [  IDX_W:0] win_dist,
    input logic                     abandon_load_q
);

  localparam logic signed [IDX_W:0] D_MAX = (IDX_W + 1)'(CFG.ring_depth - CFG.drop_margin);
  localparam logic [IDX_W-1:0] IDX_LAST = '1;

  covergroup cg_ff_pulse;
    cp_state: coverpoint state_q {
      bins idle = {FR_IDLE};
      bins wait_window = {FR_WAIT};
      bins load = {FR_LOAD};
      bins settle = {FR_SETTLE};
    }
    cp_ref_windows: coverpoint ref_windows_i {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three_as_two = {3};
    }
    cp_sym_count: coverpoint sym_count_i {
      bins until_disabled = {0}; bins one = {1}; bins many = {[2 : $]};
    }
  endgroup

  cg_ff_pulse pulse_cg = new();

  always @(posedge clk) begin
    if (rst_n && pulse) pulse_cg.sample();
  end

  c_pulse_ignored :
  cover property (@(posedge clk) disable iff (!rst_n) sym_start_i && !enable_i && state_q == FR_IDLE);

  c_pulse_without_offset :
  cover property (@(posedge clk) disable iff (!rst_n) pulse && !cfo_valid_i);

  c_pulses_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) pulse ##1 pulse);

  // w = 1: the sample presented in the pulse clock is written before the decision.
  c_pulse_with_sample :
  cover property (@(posedge clk) disable iff (!rst_n) pulse && smp_valid);

  c_pulse_stops_load :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_load_q);

  c_drop_past_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) drop && win_dist > D_MAX);

  c_drop_not_present :
  cover property (@(posedge clk) disable iff (!rst_n) drop && win_dist <= D_MAX);

  c_reference_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop && nw_kind_q == FF_KIND_REF);

  // Reference 0 sent with D at the deadline (cp_len + b = 495, a sample in the
  // pulse clock).
  c_reference0_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_n)
      start && nw_kind_q == FF_KIND_REF && nw_index_q == '0 && win_dist == D_MAX);

  c_list_ends_by_count :
  cover property (@(posedge clk) disable iff (!rst_n) advance && last_payload);

  c_list_ends_by_enable :
  cover property (@(posedge clk) disable iff (!rst_n) advance && !enable_i && !last_payload);

  c_payload_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      advance && has_next && nw_kind_q == FF_KIND_PAY && nw_index_q == IDX_LAST);

endmodule

bind ff_framer ff_cov_framer #(
    .CFG(CFG)
) u_cov_framer (
    .clk           (clk),
    .rst_n         (rst_n),
    .sym_start_i   (sym_start_i),
    .enable_i      (enable_i),
    .cfo_valid_i   (cfo_valid_i),
    .ref_windows_i (ref_windows_i),
    .sym_count_i   (sym_count_i),
    .smp_valid     (smp_i.valid),
    .state_q       (state_q),
    .pulse         (pulse),
    .start         (start),
    .drop          (drop),
    .advance       (advance),
    .has_next      (has_next),
    .last_payload  (last_payload),
    .nw_kind_q     (nw_kind_q),
    .nw_index_q    (nw_index_q),
    .win_dist      (win_dist),
    .abandon_load_q(abandon_load_q)
);

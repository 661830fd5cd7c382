// Cover points of the transform engine's control, bound into every ff_fft_ctrl: an
// abandon found in every buffer phase and with both buffers busy, bin 511 taken in
// the abandon clock, the load, transform and unload overlapping, a transform
// waiting for the butterfly unit, a stalled unload, loads with gaps, inverse
// windows and the block floating point shifts (specification, fft_framer,
// "Schedule" and "Units and ports", the transform engine).

module ff_cov_engine
  import ff_pkg::*;
#(
    parameter type LD_T = ff_ld_t
) (
    input logic            clk,
    input logic            rst_n,
    input LD_T             ld_i,
    input logic            abandon_i,
    input logic            fout_ready_i,
    input logic [1:0][2:0] buf_state,
    input logic [1:0]      abandon_bufs_o,
    input logic            ld_take,
    input logic            xf_start,
    input logic            xf_stage_end,
    input logic            xf_last,
    input logic [3:0]      xf_stage_q,
    input logic [1:0]      stage_cls,
    input logic [1:0]      xf_shift_q,
    input logic            pop_last,
    input logic [2:0]      fifo_cnt_q
);

  // Buffer phases, as ff_fft_ctrl numbers them.
  localparam logic [2:0] EMPTY = 3'd0;
  localparam logic [2:0] LOAD = 3'd1;
  localparam logic [2:0] FULL = 3'd2;
  localparam logic [2:0] XFORM = 3'd3;
  localparam logic [2:0] DONE = 3'd4;
  localparam logic [2:0] UNLOAD = 3'd5;

  function automatic logic either(logic [1:0][2:0] states, logic [2:0] phase);
    return (states[0] == phase) || (states[1] == phase);
  endfunction

  // Block floating point: the shift of stage 0 from the load, and the shift that
  // the end of stage s decides for stage s + 1 (2 only at stages 0 and 1).
  c_shift2_stage0 :
  cover property (@(posedge clk) disable iff (!rst_n) xf_start ##1 xf_shift_q == 2'd2);

  c_shift2_stage1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      xf_stage_end && !xf_last && xf_stage_q == '0 && stage_cls == 2'd2);

  c_shift1_later_stage :
  cover property (@(posedge clk) disable iff (!rst_n)
      xf_stage_end && !xf_last && xf_stage_q != '0 && stage_cls == 2'd1);

  c_shift0_stage :
  cover property (@(posedge clk) disable iff (!rst_n) xf_stage_end && !xf_last && stage_cls == 2'd0);

  c_abandon_in_load :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && either(buf_state, LOAD));

  c_abandon_in_full :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && either(buf_state, FULL));

  c_abandon_in_xform :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && either(buf_state, XFORM));

  c_abandon_in_done :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && either(buf_state, DONE));

  c_abandon_in_unload :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && either(buf_state, UNLOAD));

  c_abandon_engine_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
      abandon_i && buf_state[0] == EMPTY && buf_state[1] == EMPTY);

  c_abandon_two_buffers :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && abandon_bufs_o == 2'd2);

  c_abandon_unload_and_xform :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && either(
      buf_state, UNLOAD
  ) && either(
      buf_state, XFORM
  ));

  c_abandon_bin511_taken :
  cover property (@(posedge clk) disable iff (!rst_n) abandon_i && pop_last);

  c_load_beside_xform :
  cover property (@(posedge clk) disable iff (!rst_n) ld_take && either(buf_state, XFORM));

  c_unload_beside_xform :
  cover property (@(posedge clk) disable iff (!rst_n) either(
      buf_state, UNLOAD
  ) && either(
      buf_state, XFORM
  ));

  c_xform_waits_for_unit :
  cover property (@(posedge clk) disable iff (!rst_n) either(
      buf_state, FULL
  ) && either(
      buf_state, XFORM
  ));

  c_done_waits_for_unload :
  cover property (@(posedge clk) disable iff (!rst_n) either(
      buf_state, DONE
  ) && either(
      buf_state, UNLOAD
  ));

  c_unload_stalled_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_cnt_q == 3'd4 && !fout_ready_i);

  c_load_gap :
  cover property (@(posedge clk) disable iff (!rst_n) either(buf_state, LOAD) && !ld_i.valid);

  c_inverse_window :
  cover property (@(posedge clk) disable iff (!rst_n) ld_take && ld_i.first && ld_i.meta.inverse);

  c_transform_starts :
  cover property (@(posedge clk) disable iff (!rst_n) xf_start);

endmodule

bind ff_fft_ctrl ff_cov_engine #(
    .LD_T(LD_T)
) u_cov_engine (
    .clk           (clk),
    .rst_n         (rst_n),
    .ld_i          (ld_i),
    .abandon_i     (abandon_i),
    .fout_ready_i  (fout_ready_i),
    .buf_state     (buf_state_q),
    .abandon_bufs_o(abandon_bufs_o),
    .ld_take       (ld_take),
    .xf_start      (xf_start),
    .xf_stage_end  (xf_stage_end),
    .xf_last       (xf_last),
    .xf_stage_q    (xf_stage_q),
    .stage_cls     (stage_cls),
    .xf_shift_q    (xf_shift_q),
    .pop_last      (pop_last),
    .fifo_cnt_q    (fifo_cnt_q)
);

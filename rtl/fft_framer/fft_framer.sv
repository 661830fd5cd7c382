// fft_framer top level: cyclic-prefix stripper and 512-point serial FFT framer,
// the ports of the specification (fft_framer, "Interface"), instances only, and
// the block-level checks of the abandon rule.

module fft_framer
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG = FF_CFG_DEFAULT
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       smp_valid_i,
    input  logic signed [SAMPLE_W-1:0] smp_i_i,
    input  logic signed [SAMPLE_W-1:0] smp_q_i,
    input  logic                       sym_start_i,
    input  logic signed [   CFO_W-1:0] cfo_i,
    input  logic                       cfo_valid_i,
    input  logic                       enable_i,
    input  logic        [         1:0] ref_windows_i,
    input  logic        [   IDX_W-1:0] sym_count_i,
    input  logic                       inverse_i,
    input  logic                       clr_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic signed [  DATA_W-1:0] out_i_o,
    output logic signed [  DATA_W-1:0] out_q_o,
    output logic        [   BIN_W-1:0] out_bin_o,
    output logic                       out_last_o,
    output logic                       out_kind_o,
    output logic        [   IDX_W-1:0] out_index_o,
    output logic        [   EXP_W-1:0] out_exp_o,
    output logic                       out_inverse_o,
    output logic                       overrun_o,
    output logic                       restart_o,
    output logic                       drop_o,
    output logic                       nocfo_o,
    output logic                       abandon_o,
    output logic        [   CNT_W-1:0] overrun_cnt_o,
    output logic        [   CNT_W-1:0] restart_cnt_o,
    output logic        [   CNT_W-1:0] drop_cnt_o,
    output logic        [   CNT_W-1:0] abandon_cnt_o,
    output logic                       busy_o
);

  ff_smp_t                  smp;
  logic                     early;
  ff_ring_req_t             ring_req;
  ff_ring_rsp_t             ring_rsp;
  ff_win_t                  win;
  ff_rot_t                  rot;
  ff_ld_t                   ld;
  ff_fout_t                 fout;
  logic                     fout_ready;
  logic                     ld_ready;
  logic                     loader_busy;
  logic         [IDX_W-1:0] wr_idx;
  logic         [RING_AW:0] fill;
  logic                     restart_ev;
  logic                     drop_ev;
  logic                     nocfo_ev;
  logic                     framer_busy;
  logic                     engine_idle;
  logic                     ld_last;
  logic                     abandon_cmd;
  logic                     abandon_load;
  logic         [      1:0] abandon_bufs;

  ff_front #(
      .CFG  (CFG),
      .SMP_T(ff_smp_t)
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_i(smp_valid_i),
      .smp_i_i    (smp_i_i),
      .smp_q_i    (smp_q_i),
      .smp_o      (smp),
      .early_o    (early)
  );

  ff_ring_ram #(
      .CFG       (CFG),
      .RING_REQ_T(ff_ring_req_t),
      .RING_RSP_T(ff_ring_rsp_t)
  ) u_ring_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(ring_req),
      .rsp_o(ring_rsp)
  );

  ff_loader #(
      .CFG       (CFG),
      .SMP_T     (ff_smp_t),
      .WIN_T     (ff_win_t),
      .RING_REQ_T(ff_ring_req_t),
      .RING_RSP_T(ff_ring_rsp_t),
      .ROT_T     (ff_rot_t)
  ) u_loader (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_i     (smp),
      .win_i     (win),
      .abandon_i (abandon_cmd),
      .ring_req_o(ring_req),
      .ring_rsp_i(ring_rsp),
      .rot_o     (rot),
      .busy_o    (loader_busy),
      .wr_idx_o  (wr_idx),
      .fill_o    (fill)
  );

  ff_framer #(
      .CFG  (CFG),
      .SMP_T(ff_smp_t),
      .WIN_T(ff_win_t)
  ) u_framer (
      .clk           (clk),
      .rst_n         (rst_n),
      .smp_i         (smp),
      .sym_start_i   (sym_start_i),
      .cfo_i         (cfo_i),
      .cfo_valid_i   (cfo_valid_i),
      .enable_i      (enable_i),
      .ref_windows_i (ref_windows_i),
      .sym_count_i   (sym_count_i),
      .inverse_i     (inverse_i),
      .wr_idx_i      (wr_idx),
      .fill_i        (fill),
      .loader_busy_i (loader_busy),
      .ld_last_i     (ld_last),
      .ld_ready_i    (ld_ready),
      .win_o         (win),
      .restart_o     (restart_ev),
      .drop_o        (drop_ev),
      .nocfo_o       (nocfo_ev),
      .abandon_o     (abandon_cmd),
      .abandon_load_o(abandon_load),
      .busy_o        (framer_busy)
  );

  ff_derot #(
      .CFG  (CFG),
      .ROT_T(ff_rot_t),
      .LD_T (ff_ld_t)
  ) u_derot (
      .clk(clk),
      .rst_n(rst_n),
      .rot_i(rot),
      .abandon_i(abandon_cmd),
      .ld_o(ld),
      .last_o(ld_last)
  );

  ff_fft #(
      .CFG   (CFG),
      .LD_T  (ff_ld_t),
      .FOUT_T(ff_fout_t)
  ) u_fft (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_i          (ld),
      .abandon_i     (abandon_cmd),
      .ld_ready_o    (ld_ready),
      .fout_o        (fout),
      .fout_ready_i  (fout_ready),
      .idle_o        (engine_idle),
      .abandon_bufs_o(abandon_bufs)
  );

  ff_out #(
      .CFG   (CFG),
      .FOUT_T(ff_fout_t)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .fout_i        (fout),
      .fout_ready_o  (fout_ready),
      .out_valid_o   (out_valid_o),
      .out_ready_i   (out_ready_i),
      .out_i_o       (out_i_o),
      .out_q_o       (out_q_o),
      .out_bin_o     (out_bin_o),
      .out_last_o    (out_last_o),
      .out_kind_o    (out_kind_o),
      .out_index_o   (out_index_o),
      .out_exp_o     (out_exp_o),
      .out_inverse_o (out_inverse_o),
      .early_i       (early),
      .restart_i     (restart_ev),
      .drop_i        (drop_ev),
      .nocfo_i       (nocfo_ev),
      .abandon_load_i(abandon_load),
      .abandon_bufs_i(abandon_bufs),
      .clr_i         (clr_i),
      .overrun_o     (overrun_o),
      .restart_o     (restart_o),
      .drop_o        (drop_o),
      .nocfo_o       (nocfo_o),
      .abandon_o     (abandon_o),
      .overrun_cnt_o (overrun_cnt_o),
      .restart_cnt_o (restart_cnt_o),
      .drop_cnt_o    (drop_cnt_o),
      .abandon_cnt_o (abandon_cnt_o),
      .framer_busy_i (framer_busy),
      .engine_idle_i (engine_idle),
      .busy_o        (busy_o)
  );

  // ---- assertions
`ifndef SYNTHESIS
  localparam logic [RING_AW:0] FILL_FULL = (RING_AW + 1)'(CFG.ring_depth);

  // The abandon rule across the units: the clock after the abandon the loader
  // is idle, nothing of the old load is on its way and a buffer is free.
  a_abandon_frees :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_cmd |=>
      ld_ready && !loader_busy && !ld.valid && !rot.valid);
  // Both references in every state: with the ring full, the first window of a
  // pulse (not followed by another within two clocks) is sent three clocks
  // after it, never dropped, since cp_len + b <= CP_LEN_MAX.
  a_first_window_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_start_i && enable_i && fill == FILL_FULL ##1 !(sym_start_i && enable_i)
      ##1 !(sym_start_i && enable_i) |=> win.valid && !drop_ev);
  a_abandon_with_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_load || (abandon_bufs != '0) |->
      abandon_cmd);
  // The first window of a pulse (no other pulse in the two clocks after it) is
  // decided two clocks after it: sent or dropped (fft_framer, "Proofs", ff_framer).
  a_first_window_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_start_i && enable_i ##1 !(sym_start_i && enable_i) ##1 !(sym_start_i && enable_i) |=>
      win.valid || drop_ev);
`endif

endmodule

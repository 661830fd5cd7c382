// Transform engine: memory-based in-place 512-point radix-2 DIF FFT with block
// floating point on two window buffers of two single-port banks each, one
// butterfly every two clocks on two real multipliers, bit-reversed unload in
// natural order; an abandon empties every buffer not unloading; instances only
// (specification, fft_framer, "Units and ports", the transform engine).

module ff_fft
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG        = FF_CFG_DEFAULT,
    parameter type     LD_T       = ff_ld_t,
    parameter type     FOUT_T     = ff_fout_t,
    parameter type     BANK_REQ_T = ff_bank_req_t,
    parameter type     BANK_RSP_T = ff_bank_rsp_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input LD_T ld_i,
    input logic abandon_i,
    output logic ld_ready_o,
    output FOUT_T fout_o,
    input logic fout_ready_i,
    output logic idle_o,
    output logic [1:0] abandon_bufs_o
);

  localparam int unsigned NUM_BANKS = 4;  // two buffers of two banks

  BANK_REQ_T [ NUM_BANKS-1:0] bank_req;
  BANK_RSP_T [ NUM_BANKS-1:0] bank_rsp;
  logic                       bf_start;
  logic                       bf_swap;
  logic                       bf_buf;
  logic      [           1:0] bf_shift;
  logic      [   BANK_AW-1:0] bf_idx;
  ff_coef_t                   bf_coef;
  logic                       bf_wr_valid;
  logic      [BUF_WORD_W-1:0] bf_sum;
  logic      [BUF_WORD_W-1:0] bf_diff;
  logic      [           1:0] bf_cls;

  ff_fft_ctrl #(
      .CFG       (CFG),
      .LD_T      (LD_T),
      .FOUT_T    (FOUT_T),
      .BANK_REQ_T(BANK_REQ_T),
      .BANK_RSP_T(BANK_RSP_T)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_i          (ld_i),
      .abandon_i     (abandon_i),
      .ld_ready_o    (ld_ready_o),
      .fout_o        (fout_o),
      .fout_ready_i  (fout_ready_i),
      .idle_o        (idle_o),
      .abandon_bufs_o(abandon_bufs_o),
      .bank_req_o    (bank_req),
      .bank_rsp_i    (bank_rsp),
      .bf_start_o    (bf_start),
      .bf_swap_o     (bf_swap),
      .bf_buf_o      (bf_buf),
      .bf_shift_o    (bf_shift),
      .bf_idx_o      (bf_idx),
      .bf_wr_valid_i (bf_wr_valid),
      .bf_sum_i      (bf_sum),
      .bf_diff_i     (bf_diff),
      .bf_cls_i      (bf_cls)
  );

  ff_fft_twiddle u_twiddle (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(bf_start),
      .idx_i  (bf_idx),
      .coef_o (bf_coef)
  );

  ff_fft_bfly #(
      .BANK_RSP_T(BANK_RSP_T)
  ) u_bfly (
      .clk       (clk),
      .rst_n     (rst_n),
      .start_i   (bf_start),
      .swap_i    (bf_swap),
      .buf_i     (bf_buf),
      .shift_i   (bf_shift),
      .rsp_i     (bank_rsp),
      .coef_i    (bf_coef),
      .wr_valid_o(bf_wr_valid),
      .sum_o     (bf_sum),
      .diff_o    (bf_diff),
      .cls_o     (bf_cls)
  );

  for (genvar bank = 0; bank < int'(NUM_BANKS); bank++) begin : g_bank
    ff_fft_buf_ram #(
        .BANK_REQ_T(BANK_REQ_T),
        .BANK_RSP_T(BANK_RSP_T)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .req_i(bank_req[bank]),
        .rsp_o(bank_rsp[bank])
    );
  end

  // ---- assertions
`ifndef SYNTHESIS
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({ld_ready_o, idle_o}));
  a_idle_means_ready :
  assert property (@(posedge clk) disable iff (!rst_n) idle_o |-> ld_ready_o);
  a_fout_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fout_o.valid));
  a_fout_known :
  assert property (@(posedge clk) disable iff (!rst_n) fout_o.valid |-> !$isunknown(fout_o));
  a_fout_last_on_bin :
  assert property (@(posedge clk) disable iff (!rst_n) fout_o.valid |->
      fout_o.last == (32'(fout_o.bin) == CFG.fft_len - 1));
  a_no_output_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle_o |-> !fout_o.valid);
`endif

endmodule

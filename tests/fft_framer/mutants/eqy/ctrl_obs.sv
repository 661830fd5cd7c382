// ff_fft_ctrl as the output stage sees its stream: fout_o's fields count only with
// fout_o.valid, as ff_out reads them (it takes a value only when valid); every other
// output as it is.

module ctrl_obs
  import ff_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  ff_ld_t                        ld_i,
    input  logic                          abandon_i,
    output logic                          ld_ready_o,
    output ff_fout_t                      fout_o,
    input  logic                          fout_ready_i,
    output logic                          idle_o,
    output logic         [           1:0] abandon_bufs_o,
    output ff_bank_req_t [           3:0] bank_req_o,
    input  ff_bank_rsp_t [           3:0] bank_rsp_i,
    output logic                          bf_start_o,
    output logic                          bf_swap_o,
    output logic                          bf_buf_o,
    output logic         [           1:0] bf_shift_o,
    output logic         [   BANK_AW-1:0] bf_idx_o,
    input  logic                          bf_wr_valid_i,
    input  logic         [BUF_WORD_W-1:0] bf_sum_i,
    input  logic         [BUF_WORD_W-1:0] bf_diff_i,
    input  logic         [           1:0] bf_cls_i
);

  ff_fout_t fout;

  ff_fft_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_i          (ld_i),
      .abandon_i     (abandon_i),
      .ld_ready_o    (ld_ready_o),
      .fout_o        (fout),
      .fout_ready_i  (fout_ready_i),
      .idle_o        (idle_o),
      .abandon_bufs_o(abandon_bufs_o),
      .bank_req_o    (bank_req_o),
      .bank_rsp_i    (bank_rsp_i),
      .bf_start_o    (bf_start_o),
      .bf_swap_o     (bf_swap_o),
      .bf_buf_o      (bf_buf_o),
      .bf_shift_o    (bf_shift_o),
      .bf_idx_o      (bf_idx_o),
      .bf_wr_valid_i (bf_wr_valid_i),
      .bf_sum_i      (bf_sum_i),
      .bf_diff_i     (bf_diff_i),
      .bf_cls_i      (bf_cls_i)
  );

  assign fout_o = fout.valid ? fout : '0;

endmodule

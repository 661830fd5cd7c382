// chan_est top level: channel estimator from the two copies of element C,
// Ĥ = C_O / C_R per subcarrier with a serial divider at load time, and its quality,
// whose noise sum drops the framer's share by the offset taken from the framer's own
// inputs; the ports of the specification (chan_est, "Interface"), instances only.

module chan_est
  import ce_pkg::*;
#(
    parameter ce_cfg_t CFG = CE_CFG_DEFAULT
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  logic signed [   DATA_W-1:0] in_i_i,
    input  logic signed [   DATA_W-1:0] in_q_i,
    input  logic        [    BIN_W-1:0] in_bin_i,
    input  logic                        in_last_i,
    input  logic                        in_kind_i,
    input  logic        [    IDX_W-1:0] in_index_i,
    input  logic        [ IN_EXP_W-1:0] in_exp_i,
    input  logic        [          1:0] ref_windows_i,
    input  logic                        sym_start_i,
    input  logic signed [    CFO_W-1:0] cfo_i,
    input  logic                        cfo_valid_i,
    input  logic                        enable_i,
    input  logic                        ld_valid_i,
    output logic                        ld_ready_o,
    input  logic                        ld_clear_i,
    input  logic        [    BIN_W-1:0] ld_bin_i,
    input  logic signed [    REF_W-1:0] ld_i_i,
    input  logic signed [    REF_W-1:0] ld_q_i,
    output logic                        ld_busy_o,
    output logic                        tbl_complete_o,
    output logic        [   NBIN_W-1:0] tbl_count_o,
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output logic signed [   DATA_W-1:0] out_i_o,
    output logic signed [   DATA_W-1:0] out_q_o,
    output logic        [    BIN_W-1:0] out_bin_o,
    output logic                        out_last_o,
    output logic        [   KIND_W-1:0] out_kind_o,
    output logic        [    IDX_W-1:0] out_index_o,
    output logic signed [OUT_EXP_W-1:0] out_exp_o,
    output logic                        out_mask_o,
    output logic                        q_valid_o,
    output logic signed [    LVL_W-1:0] q_signal_o,
    output logic signed [    LVL_W-1:0] q_noise_o,
    output logic signed [    LVL_W-1:0] q_snr_o,
    output logic        [   NBIN_W-1:0] q_bins_o,
    input  logic                        clr_i,
    output logic                        noest_o,
    output logic                        single_o,
    output logic                        incomplete_o,
    output logic                        ldframe_o,
    output logic                        missing_o,
    output logic        [    CNT_W-1:0] noest_cnt_o,
    output logic        [    CNT_W-1:0] single_cnt_o,
    output logic        [    CNT_W-1:0] incomplete_cnt_o,
    output logic        [    CNT_W-1:0] ldframe_cnt_o,
    output logic        [    CNT_W-1:0] missing_cnt_o,
    output logic                        busy_o
);

  ce_in_t                    head;
  logic                      pop;
  logic                      in_busy;
  logic                      adv;
  ce_tbl_t                   tbl;
  ce_ram_req_t               ld_req;
  logic                      ld_gnt;
  ce_ram_req_t               ram_req;
  ce_ram_rsp_t               ram_rsp;
  ce_item_t                  item;
  logic                      in_frame;
  ce_ev_t                    ev;
  logic                      seq_busy;
  logic                      store_open;
  logic        [OFS_H_W-1:0] frame_h;
  ce_sq_req_t                sq_req;
  logic                      sq_gnt;
  ce_sq_rsp_t                sq_rsp;
  logic                      ldframe_ev;
  logic                      s3_est2;
  logic                      s3_active;
  logic                      s3_first;
  logic                      s3_last;
  logic        [   EC_W-1:0] s3_ec;
  logic signed [   CO_W-1:0] s3_d_re;
  logic signed [   CO_W-1:0] s3_d_im;
  ce_cplx_t                  s3_x0a;
  ce_cplx_t                  s3_x1a;
  ce_out_t                   est_out;
  logic                      est_busy;

  ce_in #(
      .IN_T(ce_in_t)
  ) u_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid_i(in_valid_i),
      .in_ready_o(in_ready_o),
      .in_i_i    (in_i_i),
      .in_q_i    (in_q_i),
      .in_bin_i  (in_bin_i),
      .in_last_i (in_last_i),
      .in_kind_i (in_kind_i),
      .in_index_i(in_index_i),
      .in_exp_i  (in_exp_i),
      .head_o    (head),
      .pop_i     (pop),
      .busy_o    (in_busy)
  );

  ce_seq #(
      .CFG      (CFG),
      .IN_T     (ce_in_t),
      .ITEM_T   (ce_item_t),
      .RAM_REQ_T(ce_ram_req_t),
      .TBL_T    (ce_tbl_t),
      .EV_T     (ce_ev_t)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_i       (head),
      .pop_o        (pop),
      .ref_windows_i(ref_windows_i),
      .adv_i        (adv),
      .tbl_i        (tbl),
      .ld_req_i     (ld_req),
      .ld_gnt_o     (ld_gnt),
      .ram_req_o    (ram_req),
      .item_o       (item),
      .in_frame_o   (in_frame),
      .ev_o         (ev),
      .busy_o       (seq_busy),
      .store_open_o (store_open)
  );

  ce_ofs u_ofs (
      .clk         (clk),
      .rst_n       (rst_n),
      .sym_start_i (sym_start_i),
      .cfo_i       (cfo_i),
      .cfo_valid_i (cfo_valid_i),
      .enable_i    (enable_i),
      .store_open_i(store_open),
      .frame_h_o   (frame_h)
  );

  ce_ram #(
      .RAM_REQ_T(ce_ram_req_t),
      .RAM_RSP_T(ce_ram_rsp_t)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(ram_req),
      .adv_i(adv),
      .rsp_o(ram_rsp)
  );

  ce_load #(
      .RAM_REQ_T(ce_ram_req_t),
      .RAM_RSP_T(ce_ram_rsp_t),
      .SQ_REQ_T (ce_sq_req_t),
      .SQ_RSP_T (ce_sq_rsp_t),
      .TBL_T    (ce_tbl_t)
  ) u_load (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_valid_i    (ld_valid_i),
      .ld_ready_o    (ld_ready_o),
      .ld_clear_i    (ld_clear_i),
      .ld_bin_i      (ld_bin_i),
      .ld_i_i        (ld_i_i),
      .ld_q_i        (ld_q_i),
      .ld_busy_o     (ld_busy_o),
      .tbl_complete_o(tbl_complete_o),
      .tbl_count_o   (tbl_count_o),
      .ld_req_o      (ld_req),
      .ld_gnt_i      (ld_gnt),
      .rsp_i         (ram_rsp),
      .sq_req_o      (sq_req),
      .sq_gnt_i      (sq_gnt),
      .sq_rsp_i      (sq_rsp),
      .tbl_o         (tbl),
      .in_frame_i    (in_frame),
      .ldframe_o     (ldframe_ev)
  );

  ce_est #(
      .ITEM_T   (ce_item_t),
      .RAM_RSP_T(ce_ram_rsp_t),
      .OUT_T    (ce_out_t)
  ) u_est (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv_i      (adv),
      .item_i     (item),
      .rsp_i      (ram_rsp),
      .s3_est2_o  (s3_est2),
      .s3_active_o(s3_active),
      .s3_first_o (s3_first),
      .s3_last_o  (s3_last),
      .s3_ec_o    (s3_ec),
      .s3_d_re_o  (s3_d_re),
      .s3_d_im_o  (s3_d_im),
      .s3_x0a_o   (s3_x0a),
      .s3_x1a_o   (s3_x1a),
      .out_o      (est_out),
      .busy_o     (est_busy)
  );

  ce_qual #(
      .SQ_REQ_T(ce_sq_req_t),
      .SQ_RSP_T(ce_sq_rsp_t),
      .LG_REQ_T(ce_lg_req_t),
      .LG_RSP_T(ce_lg_rsp_t)
  ) u_qual (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv_i      (adv),
      .s3_est2_i  (s3_est2),
      .s3_active_i(s3_active),
      .s3_first_i (s3_first),
      .s3_last_i  (s3_last),
      .s3_ec_i    (s3_ec),
      .s3_d_re_i  (s3_d_re),
      .s3_d_im_i  (s3_d_im),
      .s3_x0a_i   (s3_x0a),
      .s3_x1a_i   (s3_x1a),
      .sq_req_i   (sq_req),
      .sq_gnt_o   (sq_gnt),
      .sq_rsp_o   (sq_rsp),
      .frame_h_i  (frame_h),
      .q_valid_o  (q_valid_o),
      .q_signal_o (q_signal_o),
      .q_noise_o  (q_noise_o),
      .q_snr_o    (q_snr_o),
      .q_bins_o   (q_bins_o)
  );

  ce_out #(
      .OUT_T(ce_out_t),
      .EV_T (ce_ev_t)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_i           (est_out),
      .adv_o           (adv),
      .out_valid_o     (out_valid_o),
      .out_ready_i     (out_ready_i),
      .out_i_o         (out_i_o),
      .out_q_o         (out_q_o),
      .out_bin_o       (out_bin_o),
      .out_last_o      (out_last_o),
      .out_kind_o      (out_kind_o),
      .out_index_o     (out_index_o),
      .out_exp_o       (out_exp_o),
      .out_mask_o      (out_mask_o),
      .ev_i            (ev),
      .ldframe_i       (ldframe_ev),
      .clr_i           (clr_i),
      .noest_o         (noest_o),
      .single_o        (single_o),
      .incomplete_o    (incomplete_o),
      .ldframe_o       (ldframe_o),
      .missing_o       (missing_o),
      .noest_cnt_o     (noest_cnt_o),
      .single_cnt_o    (single_cnt_o),
      .incomplete_cnt_o(incomplete_cnt_o),
      .ldframe_cnt_o   (ldframe_cnt_o),
      .missing_cnt_o   (missing_cnt_o),
      .in_busy_i       (in_busy),
      .seq_busy_i      (seq_busy),
      .est_busy_i      (est_busy),
      .busy_o          (busy_o)
  );

  // ---- assertions
`ifndef SYNTHESIS
  // The load port's busy flag is its ready inverted (specification, chan_est,
  // "Interface"); the output stream holds a value until it is taken.
  a_busy_is_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ld_busy_o == !ld_ready_o);
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && !out_ready_i |=>
      out_valid_o && $stable(
      {out_i_o, out_q_o, out_bin_o, out_last_o, out_kind_o, out_index_o, out_exp_o, out_mask_o}
  ));
`endif

endmodule

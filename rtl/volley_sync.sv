// volley-sync top level: OFDM preamble trigger, offset estimate and ring capture
// with pin readout. Instances and wiring only; see the specification, "Units".

module volley_sync
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG = VS_CFG_DEFAULT
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       smp_valid_i,
    input  logic signed [SAMPLE_W-1:0] smp_i_i,
    input  logic signed [SAMPLE_W-1:0] smp_q_i,
    input  logic                       arm_i,
    input  logic        [         7:0] thresh_i,
    input  logic                       ro_next_i,
    output logic                       det_o,
    output logic                       sym_start_o,
    output logic signed [   CFO_W-1:0] cfo_o,
    output logic                       cfo_valid_o,
    output logic                       frozen_o,
    output logic                       clip_o,
    output logic                       overrun_o,
    output logic        [         7:0] ro_data_o,
    output logic                       ro_valid_o,
    output logic                       ro_last_o
);

  logic                       arm_pulse;
  logic                       ro_next_sync;
  vs_smp_t                    smp;
  vs_ram_req_t                ram_req;
  vs_ram_rsp_t                ram_rsp;
  vs_mul_req_t                mul_req;
  vs_mul_rsp_t                mul_rsp;
  vs_rd_req_t                 rd_req;
  logic                       rd_ready;
  vs_rd_rsp_t                 rd_rsp;
  vs_frame_end_t              frame_end;
  vs_corr_res_t               corr_res;
  logic signed    [ACC_W-1:0] r_acc;
  vs_restart_t                restart;
  logic                       run;
  logic           [THK_W-1:0] thk;
  vs_cordic_req_t             cordic_req;
  logic                       cordic_ready;
  vs_cordic_rsp_t             cordic_rsp;
  vs_hdr_t                    hdr;

  vs_sync u_arm_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .async_i(arm_i),
      .sync_o(),  // only the edge arms
      .rise_o(arm_pulse)
  );

  vs_sync u_ro_next_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .async_i(ro_next_i),
      .sync_o(ro_next_sync),
      .rise_o()   // the readout runs its own phases on the level
  );

  vs_front #(
      .CFG  (CFG),
      .SMP_T(vs_smp_t)
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm_pulse),
      .smp_valid_i(smp_valid_i),
      .smp_i_i    (smp_i_i),
      .smp_q_i    (smp_q_i),
      .smp_o      (smp),
      .clip_o     (clip_o),
      .overrun_o  (overrun_o)
  );

  vs_ring_ram #(
      .CFG      (CFG),
      .RAM_REQ_T(vs_ram_req_t),
      .RAM_RSP_T(vs_ram_rsp_t)
  ) u_ring_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(ram_req),
      .rsp_o(ram_rsp)
  );

  vs_mul #(
      .MUL_REQ_T(vs_mul_req_t),
      .MUL_RSP_T(vs_mul_rsp_t)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(arm_pulse),
      .req_i  (mul_req),
      .rsp_o  (mul_rsp)
  );

  vs_slot_sched #(
      .CFG      (CFG),
      .SMP_T    (vs_smp_t),
      .RAM_REQ_T(vs_ram_req_t),
      .RAM_RSP_T(vs_ram_rsp_t),
      .MUL_REQ_T(vs_mul_req_t),
      .RD_REQ_T (vs_rd_req_t),
      .RD_RSP_T (vs_rd_rsp_t),
      .RESTART_T(vs_restart_t),
      .FEND_T   (vs_frame_end_t)
  ) u_slot_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm_pulse),
      .run_i      (run),
      .smp_i      (smp),
      .restart_i  (restart),
      .thk_i      (thk),
      .r_acc_i    (r_acc),
      .ram_req_o  (ram_req),
      .ram_rsp_i  (ram_rsp),
      .mul_req_o  (mul_req),
      .rd_req_i   (rd_req),
      .rd_ready_o (rd_ready),
      .rd_rsp_o   (rd_rsp),
      .frame_end_o(frame_end)
  );

  vs_corr #(
      .CFG      (CFG),
      .MUL_RSP_T(vs_mul_rsp_t),
      .FEND_T   (vs_frame_end_t),
      .RES_T    (vs_corr_res_t)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_rsp_i  (mul_rsp),
      .frame_end_i(frame_end),
      .r_acc_o    (r_acc),
      .res_o      (corr_res)
  );

  vs_cordic #(
      .CREQ_T(vs_cordic_req_t),
      .CRSP_T(vs_cordic_rsp_t)
  ) u_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (arm_pulse),
      .req_i      (cordic_req),
      .req_ready_o(cordic_ready),
      .rsp_o      (cordic_rsp)
  );

  vs_detect #(
      .CFG      (CFG),
      .SMP_T    (vs_smp_t),
      .RES_T    (vs_corr_res_t),
      .RESTART_T(vs_restart_t),
      .CREQ_T   (vs_cordic_req_t),
      .CRSP_T   (vs_cordic_rsp_t),
      .HDR_T    (vs_hdr_t)
  ) u_detect (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_i         (arm_pulse),
      .thresh_i      (thresh_i),
      .smp_i         (smp),
      .clip_i        (clip_o),
      .overrun_i     (overrun_o),
      .res_i         (corr_res),
      .cordic_ready_i(cordic_ready),
      .cordic_rsp_i  (cordic_rsp),
      .run_o         (run),
      .restart_o     (restart),
      .thk_o         (thk),
      .cordic_req_o  (cordic_req),
      .hdr_o         (hdr),
      .det_o         (det_o),
      .sym_start_o   (sym_start_o),
      .cfo_o         (cfo_o),
      .cfo_valid_o   (cfo_valid_o),
      .frozen_o      (frozen_o),
      .state_o       ()
  );

  vs_readout #(
      .CFG     (CFG),
      .HDR_T   (vs_hdr_t),
      .RD_REQ_T(vs_rd_req_t),
      .RD_RSP_T(vs_rd_rsp_t)
  ) u_readout (
      .clk       (clk),
      .rst_n     (rst_n),
      .arm_i     (arm_pulse),
      .frozen_i  (frozen_o),
      .hdr_i     (hdr),
      .ro_next_i (ro_next_sync),
      .rd_ready_i(rd_ready),
      .rd_rsp_i  (rd_rsp),
      .rd_req_o  (rd_req),
      .ro_data_o (ro_data_o),
      .ro_valid_o(ro_valid_o),
      .ro_last_o (ro_last_o)
  );

endmodule

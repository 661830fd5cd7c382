// Checker bound into volley_sync: at every correlator result it compares P and R
// bit for bit with the reference model's direct sums over the window, checks the
// result's index and frame cycle, and counts the results. After every arm pulse it
// checks that nothing of the cancelled frames reaches the RAM, the multiplier, the
// correlator or the CORDIC before the first sample of the new capture.

module vs_top_checker
  import vs_pkg::*;
  import vsm_dpi_pkg::*;
#(
    parameter type RES_T     = vs_corr_res_t,
    parameter type SMP_T     = vs_smp_t,
    parameter type RAM_REQ_T = vs_ram_req_t,
    parameter type MUL_REQ_T = vs_mul_req_t,
    parameter type MUL_RSP_T = vs_mul_rsp_t,
    parameter type FEND_T    = vs_frame_end_t,
    parameter type CREQ_T    = vs_cordic_req_t,
    parameter type CRSP_T    = vs_cordic_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input RES_T     res_i,
    input logic     frozen_i,
    input logic     ro_valid_i,
    input logic     ro_last_i,
    input logic     arm_pulse_i,
    input SMP_T     smp_i,
    input RAM_REQ_T ram_req_i,
    input MUL_REQ_T mul_req_i,
    input MUL_RSP_T mul_rsp_i,
    input FEND_T    frame_end_i,
    input CREQ_T    cordic_req_i,
    input CRSP_T    cordic_rsp_i
);

  // Rising edges since time 0; the bench monitor counts the same edges.
  longint unsigned edge_count = 0;

  // From the clock after an arm pulse until the front end presents the first sample
  // of the new capture (frame cycle 0, in which no frame does anything yet).
  bit quiet = 0;

  always @(posedge clk) begin
    edge_count = edge_count + 1;
    if (!rst_n) quiet = 0;
    else begin
      if (quiet) check_quiet();
      if (arm_pulse_i) arm_pulse_seen();
    end
    if (rst_n && res_i.valid) check_result();
  end

  function automatic void arm_pulse_seen();
    tb_top_pkg::n_arm_pulses++;
    if (edge_count != tb_top_pkg::arm_pulse_expected)
      tb_top_pkg::fail($sformatf(
                       "arm pulse seen at edge %0d, the bench expects it at edge %0d",
                       edge_count,
                       tb_top_pkg::arm_pulse_expected
                       ));
    quiet = 1;
  endfunction

  // The specification, "Interface", the arm edge: no RAM access, product,
  // accumulation or result of a frame accepted before the arm pulse happens after
  // it, and the CORDIC is flushed. Nothing else may use them until the first sample.
  function automatic void check_quiet();
    tb_top_pkg::n_quiet_edges++;
    if (ram_req_i.valid)
      tb_top_pkg::fail($sformatf(
                       "RAM %s of address %0d at edge %0d, after the arm pulse and before the first sample",
                       ram_req_i.write ? "write" : "read",
                       ram_req_i.addr,
                       edge_count
                       ));
    if (mul_req_i.valid || mul_rsp_i.valid)
      tb_top_pkg::fail($sformatf(
                       "multiplier request %0d, product %0d (accumulate %0d) at edge %0d, after the arm pulse",
                       mul_req_i.valid,
                       mul_rsp_i.valid,
                       mul_rsp_i.tag.valid,
                       edge_count
                       ));
    if (frame_end_i.valid || res_i.valid)
      tb_top_pkg::fail($sformatf(
                       "frame end %0d, result %0d (index %0d) at edge %0d, after the arm pulse",
                       frame_end_i.valid,
                       res_i.valid,
                       res_i.idx,
                       edge_count
                       ));
    if (cordic_req_i.valid || cordic_rsp_i.valid)
      tb_top_pkg::fail($sformatf(
                       "CORDIC request %0d, response %0d at edge %0d, after the arm pulse",
                       cordic_req_i.valid,
                       cordic_rsp_i.valid,
                       edge_count
                       ));
    if (smp_i.valid) quiet = 0;
  endfunction

  function automatic void check_result();
    tb_top_pkg::exp_result_t expected;
    longint model_p_re, model_p_im, model_r;
    longint mag, thr, rsc;
    int ang, cmp;
    if (tb_top_pkg::exp_results.size() == 0) begin
      tb_top_pkg::fail(
          $sformatf(
          "result for index %0d at edge %0d, but no frame is running", res_i.idx, edge_count));
      return;
    end
    expected = tb_top_pkg::exp_results.pop_front();
    tb_top_pkg::n_results++;
    if (res_i.idx != expected.idx[IDX_W-1:0])
      tb_top_pkg::fail(
          $sformatf(
          "result index %0d at edge %0d, expected index %0d", res_i.idx, edge_count, expected.idx));
    if (edge_count != expected.edge_num)
      tb_top_pkg::fail($sformatf(
                       "result of index %0d at edge %0d, expected at edge %0d (frame cycle 18)",
                       expected.idx,
                       edge_count,
                       expected.edge_num
                       ));
    if (vsm_est_sums(expected.idx, model_p_re, model_p_im, model_r) != 1) begin
      tb_top_pkg::fail($sformatf("model has no direct sums for index %0d", expected.idx));
      return;
    end
    if (longint'(res_i.p_re) != model_p_re || longint'(res_i.p_im) != model_p_im ||
        longint'(res_i.r) != model_r)
      tb_top_pkg::fail($sformatf(
                       "index %0d: P = (%0d, %0d), R = %0d; direct sums P = (%0d, %0d), R = %0d",
                       expected.idx,
                       longint'(res_i.p_re),
                       longint'(res_i.p_im),
                       longint'(res_i.r),
                       model_p_re,
                       model_p_im,
                       model_r
                       ));
    // R_scaled and thR of the results the detector reads
    if (vsm_est_result(expected.idx, mag, ang, thr, rsc, cmp) == 1) begin
      if (longint'(res_i.r_scaled) != rsc || longint'(res_i.th_r) != thr)
        tb_top_pkg::fail($sformatf(
                         "index %0d: R_scaled = %0d, thR = %0d; model %0d, %0d",
                         expected.idx,
                         res_i.r_scaled,
                         res_i.th_r,
                         rsc,
                         thr
                         ));
    end
  endfunction

  // ---- assertions
  // The readout never presents a byte unless the ring is frozen.
  a_valid_only_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid_i |-> frozen_i)
  else tb_top_pkg::fail("assertion: ro_valid_o without frozen_o");

  // The last byte is only marked while the ring is frozen.
  a_last_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ro_last_i) |-> frozen_i)
  else tb_top_pkg::fail("assertion: ro_last_o rose without frozen_o");

endmodule

// agc_meter as the level converter sees its events: agc_log loads an event's fields
// only with its valid bit, so the fields count only with meas_o.valid (one output,
// so that the valid bit is not a cut point of its own in the proof).

module meter_obs
  import agc_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  agc_smp_t     smp_i,
    input  logic         enable_i,
    input  logic         hold_i,
    input  logic         restart_i,
    output agc_mul_req_t mul_req_o,
    input  agc_mul_rsp_t mul_rsp_i,
    output agc_meas_t    event_o
);

  agc_meas_t meas;

  agc_meter u_meter (
      .clk      (clk),
      .rst_n    (rst_n),
      .smp_i    (smp_i),
      .enable_i (enable_i),
      .hold_i   (hold_i),
      .restart_i(restart_i),
      .mul_req_o(mul_req_o),
      .mul_rsp_i(mul_rsp_i),
      .meas_o   (meas)
  );

  assign event_o = meas.valid ? meas : '0;

endmodule

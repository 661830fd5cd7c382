// vs_front as its consumers see the sample: smp_o's index, I and Q count only with
// smp_o.valid, as the scheduler and the detector read them (one output, so that the
// valid bit is not a cut point of its own in the proof).

module front_obs
  import vs_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       arm_i,
    input  logic                       smp_valid_i,
    input  logic signed [SAMPLE_W-1:0] smp_i_i,
    input  logic signed [SAMPLE_W-1:0] smp_q_i,
    output vs_smp_t                    payload_o,
    output logic                       clip_o,
    output logic                       overrun_o
);

  vs_smp_t smp;

  vs_front u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm_i),
      .smp_valid_i(smp_valid_i),
      .smp_i_i    (smp_i_i),
      .smp_q_i    (smp_q_i),
      .smp_o      (smp),
      .clip_o     (clip_o),
      .overrun_o  (overrun_o)
  );

  assign payload_o = smp.valid ? smp : '0;

endmodule

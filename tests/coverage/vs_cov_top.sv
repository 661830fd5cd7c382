// Cover points of the block seen at its ports, bound into volley_sync: a frame
// arriving while the capture is read out, and a large transient-like input that
// the detector lets pass without det_o (specification, "Detection", error cases).

module vs_cov_top
  import vs_pkg::*;
#(
    parameter type SMP_T = vs_smp_t
) (
    input logic clk,
    input logic rst_n,
    input logic arm_pulse,
    input SMP_T smp,
    input logic run,
    input logic det_o,
    input logic frozen_o,
    input logic ro_valid_o,
    input logic ro_last_o,
    input logic ro_next_sync
);

  // Preamble level: 27 times the rms of the tests' receiver noise, about the rms
  // of a frame; a preamble's short section alone is 256 samples.
  localparam int unsigned FRAME_LEVEL = 256;
  localparam int unsigned FRAME_SAMPLES = 256;
  // Transient level: 40 dB over the tests' receiver noise; quiet for a train
  // period afterwards.
  localparam int unsigned SPIKE_LEVEL = 1024;
  localparam int unsigned QUIET_SAMPLES = 2048;
  localparam int unsigned COUNT_W = 12;

  logic [SAMPLE_W-1:0] abs_i;
  logic [SAMPLE_W-1:0] abs_q;
  logic [SAMPLE_W-1:0] level;
  logic frozen_q;
  logic readout_open_q;  // frozen, the last byte not yet taken
  logic [COUNT_W-1:0] loud_in_frozen_q;
  logic spike_armed_q;  // a spike was seen while the detector ran, det_o low since
  logic [COUNT_W-1:0] after_spike_q;

  assign abs_i = smp.i[SAMPLE_W-1] ? SAMPLE_W'(-smp.i) : SAMPLE_W'(smp.i);
  assign abs_q = smp.q[SAMPLE_W-1] ? SAMPLE_W'(-smp.q) : SAMPLE_W'(smp.q);
  assign level = (abs_i > abs_q) ? abs_i : abs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frozen_q         <= 1'b0;
      readout_open_q   <= 1'b0;
      loud_in_frozen_q <= '0;
      spike_armed_q    <= 1'b0;
      after_spike_q    <= '0;
    end else if (arm_pulse) begin
      frozen_q         <= 1'b0;
      readout_open_q   <= 1'b0;
      loud_in_frozen_q <= '0;
      spike_armed_q    <= 1'b0;
      after_spike_q    <= '0;
    end else begin
      frozen_q <= frozen_o;
      if (!frozen_o) readout_open_q <= 1'b0;
      else if (ro_valid_o && ro_last_o && ro_next_sync) readout_open_q <= 1'b0;
      else if (!frozen_q) readout_open_q <= 1'b1;
      if (!readout_open_q) loud_in_frozen_q <= '0;
      else if (smp.valid && level >= SAMPLE_W'(FRAME_LEVEL) && loud_in_frozen_q != '1)
        loud_in_frozen_q <= loud_in_frozen_q + 1'b1;
      if (det_o || !run) begin
        spike_armed_q <= 1'b0;
        after_spike_q <= '0;
      end else if (smp.valid && level >= SAMPLE_W'(SPIKE_LEVEL)) begin
        spike_armed_q <= 1'b1;
        after_spike_q <= '0;
      end else if (smp.valid && spike_armed_q && after_spike_q != '1) begin
        after_spike_q <= after_spike_q + 1'b1;
      end
    end
  end

  c_frame_during_frozen :
  cover property (@(posedge clk) disable iff (!rst_n)
      readout_open_q && loud_in_frozen_q == COUNT_W'(FRAME_SAMPLES));

  c_transient_no_detection :
  cover property (@(posedge clk) disable iff (!rst_n)
      spike_armed_q && !det_o && after_spike_q == COUNT_W'(QUIET_SAMPLES));

endmodule

bind volley_sync vs_cov_top u_cov_top (
    .clk         (clk),
    .rst_n       (rst_n),
    .arm_pulse   (arm_pulse),
    .smp         (smp),
    .run         (run),
    .det_o       (det_o),
    .frozen_o    (frozen_o),
    .ro_valid_o  (ro_valid_o),
    .ro_last_o   (ro_last_o),
    .ro_next_sync(ro_next_sync)
);

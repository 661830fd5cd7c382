// Pin interface of the volley_sync top-level bench: every port of the block and
// the posedge count that the drivers, the monitor and the readout host share.

interface tb_top_if (
    input logic clk
);
  import vs_pkg::*;

  logic                           rst_n;
  logic                           smp_valid_i;
  logic signed     [SAMPLE_W-1:0] smp_i_i;
  logic signed     [SAMPLE_W-1:0] smp_q_i;
  logic                           arm_i;
  logic            [         7:0] thresh_i;
  logic                           ro_next_i;
  logic                           det_o;
  logic                           sym_start_o;
  logic signed     [   CFO_W-1:0] cfo_o;
  logic                           cfo_valid_o;
  logic                           frozen_o;
  logic                           clip_o;
  logic                           overrun_o;
  logic            [         7:0] ro_data_o;
  logic                           ro_valid_o;
  logic                           ro_last_o;

  // Number of rising clock edges since time 0, advanced by the bench monitor at
  // each edge. Drivers act on falling edges, where it is stable: a strobe driven
  // there is sampled by the block at edge edge_num + 1.
  longint unsigned                edge_num;

endinterface

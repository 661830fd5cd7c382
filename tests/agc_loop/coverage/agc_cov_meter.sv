// Cover points of the energy meter, bound into every agc_meter: a restart in every
// frame cycle of a sample in flight, blanking, samples gated by hold and disable,
// window and clip events, a window of all-zero input (specification, "Energy meter
// and level").

module agc_cov_meter
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG    = AGC_CFG_DEFAULT,
    parameter type      SMP_T  = agc_smp_t,
    parameter type      MEAS_T = agc_meas_t
) (
    input logic                clk,
    input logic                rst_n,
    input SMP_T                smp_i,
    input logic                enable_i,
    input logic                hold_i,
    input logic                restart_i,
    input logic                gate_lost_q,
    input logic  [BLANK_W-1:0] blank_q,
    input logic                counted,
    input MEAS_T               meas_o
);

  localparam int unsigned CYC_W = 4;
  localparam logic [CYC_W-1:0] CYC_SAT = '1;
  localparam logic [ENERGY_W-1:0] WIN_N = ENERGY_W'(1) << CFG.win_log2;

  // Frame cycle of the last counted sample: 0 in its cycle 0, saturating.
  logic [CYC_W-1:0] cycle_q;
  logic [CYC_W-1:0] cycle;
  logic             in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_q <= CYC_SAT;
    else if (counted) cycle_q <= CYC_W'(1);
    else if (cycle_q != CYC_SAT) cycle_q <= cycle_q + 1'b1;
  end

  assign cycle = counted ? '0 : cycle_q;
  assign in_flight = counted || (cycle_q <= CYC_W'(CYC_OUT));

  covergroup cg_agc_restart;
    cp_cycle: coverpoint cycle {bins cycle[] = {[0 : CYC_OUT]};}
  endgroup

  cg_agc_restart restart_cg = new();

  always @(posedge clk) begin
    if (rst_n && restart_i && in_flight) restart_cg.sample();
  end

  c_blank_sample :
  cover property (@(posedge clk) disable iff (!rst_n) smp_i.valid && blank_q != '0);
  c_blank_last_sample :
  cover property (@(posedge clk) disable iff (!rst_n) smp_i.valid && blank_q == BLANK_W'(1));
  c_gated_by_hold :
  cover property (@(posedge clk) disable iff (!rst_n)
      smp_i.valid && blank_q == '0 && enable_i && hold_i);
  c_gated_by_disable :
  cover property (@(posedge clk) disable iff (!rst_n) smp_i.valid && blank_q == '0 && !enable_i);
  // A hold pulse between two samples still gates the next one.
  c_gated_by_lost_gate :
  cover property (@(posedge clk) disable iff (!rst_n)
      smp_i.valid && blank_q == '0 && enable_i && !hold_i && gate_lost_q);
  c_window_end :
  cover property (@(posedge clk) disable iff (!rst_n) meas_o.valid && meas_o.win_end);
  c_clip_over :
  cover property (@(posedge clk) disable iff (!rst_n) meas_o.valid && meas_o.clip_over && !meas_o.win_end);
  c_window_below_one_lsb :
  cover property (@(posedge clk) disable iff (!rst_n)
      meas_o.valid && meas_o.win_end && meas_o.energy < WIN_N);

endmodule

bind agc_meter agc_cov_meter #(
    .CFG   (CFG),
    .SMP_T (SMP_T),
    .MEAS_T(MEAS_T)
) u_cov_meter (
    .clk        (clk),
    .rst_n      (rst_n),
    .smp_i      (smp_i),
    .enable_i   (enable_i),
    .hold_i     (hold_i),
    .restart_i  (restart_i),
    .gate_lost_q(gate_lost_q),
    .blank_q    (blank_q),
    .counted    (counted),
    .meas_o     (meas_o)
);

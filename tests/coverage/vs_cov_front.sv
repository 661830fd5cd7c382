// Cover points of the front end, bound into every vs_front: strobe spacing,
// early strobes, both rails of I and Q, a strobe in the arm-pulse clock and the
// wrap of the accepted-sample index (specification, "Detection", "Index arithmetic").

module vs_cov_front
  import vs_pkg::*;
#(
    parameter type SMP_T = vs_smp_t
) (
    input logic clk,
    input logic rst_n,
    input logic arm_i,
    input logic smp_valid_i,
    input SMP_T smp_o,
    input logic overrun_o
);

  localparam int unsigned GAP_W = 8;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam logic signed [SAMPLE_W-1:0] RAIL_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] RAIL_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};
  localparam logic [IDX_W-1:0] IDX_LAST = '1;

  // Clocks from the strobe of the last accepted sample (frame cycle -1) to now.
  logic [GAP_W-1:0] since_accept_q;
  logic accepted_once_q;  // a sample was accepted since reset or the arm pulse
  logic last_was_top_q;  // the last accepted index was the largest one
  logic [GAP_W-1:0] gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept_q  <= GAP_MAX;
      accepted_once_q <= 1'b0;
      last_was_top_q  <= 1'b0;
    end else begin
      // smp_o.valid is the clock after the accepted strobe.
      if (smp_o.valid) since_accept_q <= GAP_W'(2);
      else if (since_accept_q != GAP_MAX) since_accept_q <= since_accept_q + 1'b1;
      if (arm_i) accepted_once_q <= 1'b0;
      else if (smp_o.valid) accepted_once_q <= 1'b1;
      if (smp_o.valid) last_was_top_q <= (smp_o.idx == IDX_LAST);
    end
  end

  // A strobe in the clock of smp_o.valid is one clock after the accepted one.
  assign gap = smp_o.valid ? GAP_W'(1) : since_accept_q;

  covergroup cg_front_strobe;
    cp_gap: coverpoint gap {
      bins early_1_14 = {[1 : 14]};
      bins early_15 = {15};
      bins exact_16 = {16};
      bins late_17 = {17};
      bins later = {[18 : GAP_MAX]};
    }
  endgroup

  covergroup cg_front_rail;
    cp_i: coverpoint smp_o.i {bins rail_min = {RAIL_MIN}; bins rail_max = {RAIL_MAX};}
    cp_q: coverpoint smp_o.q {bins rail_min = {RAIL_MIN}; bins rail_max = {RAIL_MAX};}
  endgroup

  cg_front_strobe strobe_cg = new();
  cg_front_rail   rail_cg = new();

  always @(posedge clk) begin
    if (rst_n && smp_valid_i && !arm_i && accepted_once_q) strobe_cg.sample();
    // Rails of accepted samples only.
    if (rst_n && smp_o.valid) rail_cg.sample();
  end

  c_early_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      smp_valid_i && !arm_i && accepted_once_q && gap < GAP_W'(16) ##1 overrun_o && !smp_o.valid);

  c_strobe_in_arm_clock :
  cover property (@(posedge clk) disable iff (!rst_n)
      arm_i && smp_valid_i ##1 smp_o.valid && smp_o.idx == '0);

  c_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      smp_o.valid && last_was_top_q && smp_o.idx == '0 && accepted_once_q);

endmodule

bind vs_front vs_cov_front #(
    .SMP_T(SMP_T)
) u_cov_front (
    .clk        (clk),
    .rst_n      (rst_n),
    .arm_i      (arm_i),
    .smp_valid_i(smp_valid_i),
    .smp_o      (smp_o),
    .overrun_o  (overrun_o)
);

// Cover points of the CORDIC, bound into every vs_cordic: accepted vectoring
// operands in the four quadrants, on the four half-axes and on both sides of
// +-pi; rotation angles in the four quadrants and at +-pi (specification,
// "Bit-true arithmetic", subsection "CORDIC").

module vs_cov_cordic
  import vs_pkg::*;
#(
    parameter type CREQ_T = vs_cordic_req_t
) (
    input logic  clk,
    input logic  rst_n,
    input logic  flush_i,
    input CREQ_T req_i,
    input logic  req_ready_o
);

  // Region of a vectoring operand (x, y).
  typedef enum logic [3:0] {
    VR_ORIGIN,
    VR_POS_X,     // angle 0
    VR_POS_Y,     // +pi/2
    VR_NEG_X,     // +-pi exactly
    VR_NEG_Y,     // -pi/2
    VR_Q1,
    VR_Q2,
    VR_Q3,
    VR_Q4,
    VR_PI_ABOVE,  // x < 0, 0 < y <= |x| / 1024: just below +pi
    VR_PI_BELOW   // x < 0, -|x| / 1024 <= y < 0: just above -pi
  } vec_region_e;

  // A quarter circle in units of 2^16 per circle.
  localparam logic [ANG_W-1:0] QUARTER = ANG_W'(1) << (ANG_W - 2);
  localparam logic [ANG_W-1:0] ANG_MAX = '1;
  localparam int unsigned NEAR_PI_SHIFT = 10;

  logic accept;
  logic signed [CIN_W:0] abs_x;
  logic signed [CIN_W:0] abs_y;
  logic near_x_axis;
  vec_region_e vec_region;

  assign accept = req_i.valid && req_ready_o && !flush_i;
  assign abs_x = req_i.x[CIN_W-1] ? -(CIN_W + 1)'(req_i.x) : (CIN_W + 1)'(req_i.x);
  assign abs_y = req_i.y[CIN_W-1] ? -(CIN_W + 1)'(req_i.y) : (CIN_W + 1)'(req_i.y);
  assign near_x_axis = abs_y <= (abs_x >>> NEAR_PI_SHIFT);

  always_comb begin
    if (req_i.x == '0 && req_i.y == '0) vec_region = VR_ORIGIN;
    else if (req_i.y == '0) vec_region = req_i.x > 0 ? VR_POS_X : VR_NEG_X;
    else if (req_i.x == '0) vec_region = req_i.y > 0 ? VR_POS_Y : VR_NEG_Y;
    else if (req_i.x < 0 && near_x_axis) vec_region = req_i.y > 0 ? VR_PI_ABOVE : VR_PI_BELOW;
    else if (req_i.x > 0) vec_region = req_i.y > 0 ? VR_Q1 : VR_Q4;
    else vec_region = req_i.y > 0 ? VR_Q2 : VR_Q3;
  end

  covergroup cg_cordic_vec;
    cp_region: coverpoint vec_region {
      bins origin = {VR_ORIGIN};
      bins pos_x_axis = {VR_POS_X};
      bins pos_y_axis = {VR_POS_Y};
      bins neg_x_axis_pi = {VR_NEG_X};
      bins neg_y_axis = {VR_NEG_Y};
      bins q1 = {VR_Q1};
      bins q2 = {VR_Q2};
      bins q3 = {VR_Q3};
      bins q4 = {VR_Q4};
      bins pi_above = {VR_PI_ABOVE};
      bins pi_below = {VR_PI_BELOW};
    }
  endgroup

  covergroup cg_cordic_rot;
    cp_angle: coverpoint req_i.angle {
      bins zero = {0};
      bins q1 = {[1 : QUARTER - 1]};
      bins quarter = {QUARTER};
      bins q2 = {[QUARTER + 1 : 2 * QUARTER - 1]};
      bins pi = {2 * QUARTER};
      bins q3 = {[2 * QUARTER + 1 : 3 * QUARTER - 1]};
      bins three_quarters = {3 * QUARTER};
      bins q4 = {[3 * QUARTER + 1 : ANG_MAX]};
    }
  endgroup

  cg_cordic_vec vec_cg = new();
  cg_cordic_rot rot_cg = new();

  always @(posedge clk) begin
    if (rst_n && accept && req_i.mode == CORDIC_VEC) vec_cg.sample();
    if (rst_n && accept && req_i.mode == CORDIC_ROT) rot_cg.sample();
  end

endmodule

bind vs_cordic vs_cov_cordic #(
    .CREQ_T(CREQ_T)
) u_cov_cordic (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush_i    (flush_i),
    .req_i      (req_i),
    .req_ready_o(req_ready_o)
);

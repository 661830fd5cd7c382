// Serial CORDIC of volley-sync: vectoring and rotation, CORDIC_ITERS iterations at
// one per clock. The load clock does the input scaling, the pre-rotation by pi and
// iteration 0; a request accepted in clock k is answered for one clock in k+16.
// Bit-true to the specification, section "Bit-true arithmetic", subsection "CORDIC".

module vs_cordic
  import vs_pkg::*;
#(
    parameter type CREQ_T = vs_cordic_req_t,
    parameter type CRSP_T = vs_cordic_rsp_t
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  flush_i,
    input  CREQ_T req_i,
    output logic  req_ready_o,
    output CRSP_T rsp_o
);

  localparam int unsigned ITER_W = $clog2(CORDIC_ITERS);
  localparam logic [ITER_W-1:0] LOAD_ITER = '0;  // iteration 0 runs in the load clock
  localparam logic [ITER_W-1:0] FIRST_SERIAL_ITER = ITER_W'(1);
  localparam logic [ITER_W-1:0] LAST_ITER = ITER_W'(CORDIC_ITERS - 1);
  localparam int unsigned EXT_W = CORD_W - CIN_W - CGUARD;  // headroom above the input
  localparam logic [ZW-1:0] Z_ROUND = ZW'(1) << (CGUARD - 1);  // half an output angle LSB

  // Angle steps with their sign applied: z - ATAN[i] turning counterclockwise,
  // z + ATAN[i] clockwise. The last step also carries the output rounding (+8), so
  // the z register holds (z + 8) mod 2^20 after it and the angle is its top bits.
  typedef logic [CORDIC_ITERS-1:0][ZW-1:0] z_steps_t;

  function automatic z_steps_t build_z_steps(input logic counterclockwise);
    z_steps_t steps;
    for (int unsigned i = 0; i < CORDIC_ITERS; i++) begin
      steps[i] = counterclockwise ? {ZW{1'b0}} - CORDIC_ATAN[i] : CORDIC_ATAN[i];
      if (i == CORDIC_ITERS - 1) steps[i] = steps[i] + Z_ROUND;
    end
    return steps;
  endfunction

  localparam z_steps_t Z_STEP_CW = build_z_steps(1'b0);
  localparam z_steps_t Z_STEP_CCW = build_z_steps(1'b1);

  // a + b + carry_a + carry_b in one carry chain: a carry-save stage at bit 0 takes
  // carry_b, carry_a enters the free LSB of the shifted carry vector. The load clock
  // needs this for -(x + y), the pre-rotation by pi folded into iteration 0.
  function automatic logic [CORD_W-1:0] add_two_carries(input logic [CORD_W-1:0] a,
                                                        input logic [CORD_W-1:0] b,
                                                        input logic carry_a, input logic carry_b);
    logic [CORD_W-1:0] sum_bits;
    logic [CORD_W-2:0] carry_bits;  // the top carry leaves the word (modulo 2^CORD_W)
    sum_bits   = {a[CORD_W-1:1] ^ b[CORD_W-1:1], a[0] ^ b[0] ^ carry_b};
    carry_bits = {a[CORD_W-2:1] & b[CORD_W-2:1], (a[0] & b[0]) | ((a[0] ^ b[0]) & carry_b)};
    return sum_bits + {carry_bits, carry_a};
  endfunction

  // ---- control state
  logic                         busy_q;
  logic            [ITER_W-1:0] iter_q;  // iteration done in this clock while busy
  logic                         rsp_valid_q;

  // ---- datapath registers (written at the accept before they are read)
  vs_cordic_mode_e              mode_q;
  logic            [CORD_W-1:0] x_q;
  logic            [CORD_W-1:0] y_q;
  logic            [    ZW-1:0] z_q;

  logic                         accept;
  logic                         last_iter;

  // ---- load: scaling and pre-rotation of the request
  logic            [CORD_W-1:0] x_load;
  logic            [CORD_W-1:0] y_load;
  logic            [    ZW-1:0] z_load;
  logic                         load_vec;
  logic                         load_flip;  // rotate the input by pi first
  logic                         load_ccw;  // direction of iteration 0
  logic            [    ZW-1:0] z_pre;

  // ---- one iteration: operands, direction and sums
  logic                         iter_ccw;
  logic                         step_ccw;
  logic            [ITER_W-1:0] step_idx;
  logic            [CORD_W-1:0] y_shifted;
  logic            [CORD_W-1:0] x_shifted;
  logic            [CORD_W-1:0] x_opa;
  logic            [CORD_W-1:0] x_opb;
  logic                         x_nega;
  logic                         x_negb;
  logic            [CORD_W-1:0] y_opa;
  logic            [CORD_W-1:0] y_opb;
  logic                         y_nega;
  logic                         y_negb;
  logic            [    ZW-1:0] z_opa;
  logic            [    ZW-1:0] z_step;
  logic            [CORD_W-1:0] x_next;
  logic            [CORD_W-1:0] y_next;
  logic            [    ZW-1:0] z_next;

  // The arm flush wins over a request in its clock: nothing from before the arm
  // pulse starts or is answered in that clock or later.
  assign req_ready_o = !busy_q && !flush_i;
  assign accept      = req_i.valid && req_ready_o;
  assign last_iter   = busy_q && (iter_q == LAST_ITER);

  assign x_load      = {{EXT_W{req_i.x[CIN_W-1]}}, req_i.x, {CGUARD{1'b0}}};
  assign y_load      = {{EXT_W{req_i.y[CIN_W-1]}}, req_i.y, {CGUARD{1'b0}}};
  assign load_vec    = (req_i.mode == CORDIC_VEC);
  // Rotation angles are taken modulo 2^20; vectoring collects the angle from 0.
  assign z_load      = load_vec ? '0 : {req_i.angle, {(ZW - ANG_W) {1'b0}}};

  // Pre-rotation by pi: vectoring when x < 0; rotation when z lies in
  // [2^18, 3*2^18), the second and third quadrants (top two bits differ). Adding
  // 2^19 modulo 2^20 is a flip of the top bit of z.
  assign load_flip   = load_vec ? req_i.x[CIN_W-1] : (z_load[ZW-1] ^ z_load[ZW-2]);
  assign z_pre       = z_load ^ {load_flip, {(ZW - 1) {1'b0}}};

  // Direction of iteration 0, from the pre-rotated vector: vectoring turns
  // counterclockwise when the pre-rotated y is negative (y < 0, or y > 0 when
  // flipped), rotation when the pre-rotated z is non-negative.
  always_comb begin
    if (load_vec) begin
      if (load_flip) load_ccw = !req_i.y[CIN_W-1] && (req_i.y != '0);
      else load_ccw = req_i.y[CIN_W-1];
    end else begin
      load_ccw = !z_pre[ZW-1];
    end
  end

  // Direction of iterations 1 .. 15, from the registers.
  assign iter_ccw  = (mode_q == CORDIC_VEC) ? y_q[CORD_W-1] : !z_q[ZW-1];

  assign y_shifted = unsigned'($signed(y_q) >>> iter_q);
  assign x_shifted = unsigned'($signed(x_q) >>> iter_q);

  // With f = -1 when flipped and s = +1 counterclockwise, one iteration is
  //   x' = x - s * (y >>> i)    y' = y + s * (x >>> i)    z' = z - s * ATAN[i]
  // and the load clock, on the unshifted input, gives
  //   x1 = f*x0 - s*f*y0         y1 = f*y0 + s*f*x0
  // Each sum is two operands, each negated as ~v + 1.
  always_comb begin
    if (!busy_q) begin
      x_opa    = x_load;
      x_nega   = load_flip;
      x_opb    = y_load;
      x_negb   = load_ccw ^ load_flip;
      y_opa    = y_load;
      y_nega   = load_flip;
      y_opb    = x_load;
      y_negb   = !(load_ccw ^ load_flip);
      z_opa    = z_pre;
      step_idx = LOAD_ITER;
      step_ccw = load_ccw;
    end else begin
      x_opa    = x_q;
      x_nega   = 1'b0;
      x_opb    = y_shifted;
      x_negb   = iter_ccw;
      y_opa    = y_q;
      y_nega   = 1'b0;
      y_opb    = x_shifted;
      y_negb   = !iter_ccw;
      z_opa    = z_q;
      step_idx = iter_q;
      step_ccw = iter_ccw;
    end
  end

  assign x_next = add_two_carries(
      x_opa ^ {CORD_W{x_nega}}, x_opb ^ {CORD_W{x_negb}}, x_nega, x_negb
  );
  assign y_next = add_two_carries(
      y_opa ^ {CORD_W{y_nega}}, y_opb ^ {CORD_W{y_negb}}, y_nega, y_negb
  );
  assign z_step = step_ccw ? Z_STEP_CCW[step_idx] : Z_STEP_CW[step_idx];
  assign z_next = z_opa + z_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      iter_q      <= '0;
      rsp_valid_q <= 1'b0;
    end else if (flush_i) begin
      busy_q      <= 1'b0;
      iter_q      <= '0;
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= last_iter;
      if (accept) begin
        busy_q <= 1'b1;
        iter_q <= FIRST_SERIAL_ITER;
      end else if (busy_q) begin
        iter_q <= last_iter ? '0 : iter_q + ITER_W'(1'b1);
        if (last_iter) busy_q <= 1'b0;
      end
    end
  end

  // After the last iteration the registers hold the answer through the response
  // clock; a request in that clock overwrites them at its end.
  always_ff @(posedge clk) begin
    if (accept || busy_q) begin
      x_q <= x_next;
      y_q <= y_next;
      z_q <= z_next;
    end
    if (accept) mode_q <= req_i.mode;
  end

  always_comb begin
    rsp_o       = '0;
    rsp_o.valid = rsp_valid_q && !flush_i;
    rsp_o.mode  = mode_q;
    rsp_o.x     = $signed(x_q[CORD_W-1:CGUARD]);
    rsp_o.y     = $signed(y_q[CORD_W-1:CGUARD]);
    rsp_o.angle = z_q[ZW-1:ZW-ANG_W];
  end

  // ---- assertions
`ifndef SYNTHESIS
  // disable iff reads rst_n as a sampled condition; the flops reset asynchronously.
  /* verilator lint_off SYNCASYNCNET */
  // Bit j: a request was accepted j+1 clocks ago and no flush came since.
  logic [CORDIC_ITERS-1:0] answer_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) answer_due_q <= '0;
    else if (flush_i) answer_due_q <= '0;
    else answer_due_q <= {answer_due_q[CORDIC_ITERS-2:0], accept};
  end

  if (CORD_W - CGUARD != COUT_W || ZW - ANG_W != CGUARD || EXT_W < 2) begin : g_width_check
    $error("vs_cordic: package widths are inconsistent");
  end

  a_req_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) req_i.valid |-> !busy_q)
  else $error("vs_cordic: request while busy");

  a_rsp_when_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      answer_due_q[CORDIC_ITERS-1] && !flush_i |-> rsp_o.valid)
  else $error("vs_cordic: no response 16 clocks after a request");

  a_rsp_only_due :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.valid |-> answer_due_q[CORDIC_ITERS-1])
  else $error("vs_cordic: response without a request 16 clocks before");

  a_rsp_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_o.valid |=> !rsp_o.valid)
  else $error("vs_cordic: response valid longer than one clock");

  a_iter_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q |-> iter_q inside {[FIRST_SERIAL_ITER : LAST_ITER]})
  else $error("vs_cordic: iteration counter out of range");

  a_iter_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy_q |-> iter_q == LOAD_ITER)
  else $error("vs_cordic: iteration counter not cleared when idle");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule

// Unit test of vs_cordic: vectoring and rotation against the C reference model over
// DPI-C (exact x, y and angle), latency of exactly 16 clocks, back-to-back and gapped
// issue, req_ready_o, flush and reset in operation (specification, "Bit-true arithmetic").

module tb_vs_cordic;
  import vs_pkg::*;
  import tb_rand_pkg::*;
  import vsm_dpi_pkg::*;

  localparam int unsigned NUM_OPS = 24000;
  localparam int unsigned LATENCY = CORDIC_ITERS;
  localparam longint WATCHDOG_CLOCKS = 4_000_000;
  localparam int unsigned MAX_REPORTED = 30;
  localparam longint unsigned DEFAULT_SEED = 64'h5eed_c0d1_c000_0001;

  // Vector classes of the stimulus; each must be exercised in both modes.
  typedef enum int {
    VC_RANDOM_FULL,
    VC_RANDOM_SCALED,
    VC_AXES,
    VC_PI,
    VC_EXTREME,
    VC_SMALL,
    VC_DIAGONAL,
    VC_COUNT
  } vec_class_e;
  localparam int unsigned MIN_PER_CLASS = 300;

  typedef struct {
    longint          t_answer;
    vs_cordic_mode_e mode;
    longint          exp_x;
    longint          exp_y;
    int unsigned     exp_angle;
  } op_t;

  logic           clk;
  logic           rst_n;
  logic           flush;
  vs_cordic_req_t req;
  logic           req_ready;
  vs_cordic_rsp_t rsp;

  vs_cordic #(
      .CREQ_T(vs_cordic_req_t),
      .CRSP_T(vs_cordic_rsp_t)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (flush),
      .req_i      (req),
      .req_ready_o(req_ready),
      .rsp_o      (rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------- bench state
  tb_rand rng;  // built from the seed at the start of the run
  longint cyc = 0;  // number of the last rising edge
  op_t ops[$];  // issued, not yet answered
  int errors = 0;
  int unsigned issued = 0;
  int unsigned answered = 0;
  int unsigned back_to_back = 0;
  int unsigned flushes = 0;
  int unsigned flushed_ops = 0;
  int unsigned flush_in_answer = 0;
  int unsigned resets = 0;
  int unsigned reset_ops = 0;
  int unsigned ready_checks = 0;
  int unsigned class_count[2][VC_COUNT];
  int unsigned quadrant_count[2][4];
  int unsigned special_angle_count = 0;
  int unsigned both_min_count[2];
  bit issue_back_to_back = 1'b0;  // phase knob: issue in every answer clock
  int unsigned issue_permille = 100;  // phase knob: issue probability when idle
  int unsigned flush_permille = 3;
  bit in_reset = 1'b1;
  int unsigned reset_edges = 0;  // rising edges seen in the current reset
  bit done = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", cyc, msg);
    if (errors == MAX_REPORTED) $display("(further errors not shown)");
  endfunction

  function automatic string mode_name(vs_cordic_mode_e mode);
    return (mode == CORDIC_VEC) ? "vectoring" : "rotation";
  endfunction

  function automatic longint sx32(longint value);  // sign-extend the low 32 bits
    return longint'(int'(value[31:0]));
  endfunction

  function automatic longint sx_cout(logic [COUT_W-1:0] value);
    return longint'({{(64 - COUT_W) {value[COUT_W-1]}}, value});
  endfunction

  // A random signed value of 1 .. 32 significant bits.
  function automatic longint scaled_value();
    int unsigned bits = 1 + rng.below(32);
    longint value = longint'(rng.next64() >> (64 - bits));
    if (rng.below(2) == 1) value = -value;
    if (value > 64'sd2147483647) value = 64'sd2147483647;
    if (value < -64'sd2147483648) value = -64'sd2147483648;
    return value;
  endfunction

  function automatic longint extreme_value();
    int unsigned choice;
    choice = rng.below(4);
    case (choice)
      0: return -64'sd2147483648;
      1: return 64'sd2147483647;
      2: return -64'sd2147483647;
      default: return 64'sd2147483646;
    endcase
  endfunction

  task automatic gen_vector(output longint vx, output longint vy, output vec_class_e vclass);
    int unsigned choice;
    vclass = vec_class_e'(rng.below(VC_COUNT));
    case (vclass)
      VC_RANDOM_FULL: begin
        vx = sx32(longint'(rng.next64()));
        vy = sx32(longint'(rng.next64()));
      end
      VC_RANDOM_SCALED: begin
        vx = scaled_value();
        vy = scaled_value();
      end
      VC_AXES: begin
        longint mag = (rng.below(4) == 0) ? extreme_value() : scaled_value();
        if (rng.below(2) == 1) begin
          vx = mag;
          vy = 0;
        end else begin
          vx = 0;
          vy = mag;
        end
      end
      VC_PI: begin  // negative real axis and its two neighbours
        longint mag = (rng.below(3) == 0) ? -64'sd2147483648 : scaled_value();
        if (mag > 0) mag = -mag;
        if (mag == 0) mag = -1;
        vx = mag;
        vy = longint'(rng.below(3)) - 1;
      end
      VC_EXTREME: begin
        vx = extreme_value();
        vy = extreme_value();
      end
      VC_SMALL: begin
        vx = longint'(rng.below(3)) - 1;
        vy = longint'(rng.below(3)) - 1;
        if (rng.below(4) == 0) vx = longint'(rng.below(5)) - 2;
      end
      default: begin  // diagonals and one component much smaller than the other
        longint mag = scaled_value();
        choice = rng.below(4);
        case (choice)
          0: begin
            vx = mag;
            vy = mag;
          end
          1: begin
            vx = mag;
            vy = (mag == -64'sd2147483648) ? 64'sd2147483647 : -mag;
          end
          2: begin
            vx = longint'(rng.below(3)) - 1;
            vy = mag;
          end
          default: begin
            vx = mag;
            vy = longint'(rng.below(3)) - 1;
          end
        endcase
      end
    endcase
  endtask

  function automatic int unsigned gen_angle();
    int unsigned special[14] = '{
        16'h0000,
        16'h8000,
        16'h7fff,
        16'h8001,
        16'h4000,
        16'h3fff,
        16'h4001,
        16'hc000,
        16'hbfff,
        16'hc001,
        16'h0001,
        16'hffff,
        16'h2000,
        16'he000
    };
    if (rng.below(3) == 0) begin
      special_angle_count++;
      return special[rng.below(14)];
    end
    return rng.below(65536);
  endfunction

  // Busy: an operation issued at k occupies clocks k+1 .. k+LATENCY-1.
  function automatic bit expect_ready(longint t);
    foreach (ops[i]) if (t > ops[i].t_answer - LATENCY && t < ops[i].t_answer) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit answer_clock(longint t);
    foreach (ops[i]) if (ops[i].t_answer == t) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- driver (falling edge)
  always @(negedge clk) begin
    longint t;
    t         = cyc + 1;  // the clock being prepared
    req.valid = 1'b0;
    req.mode  = vs_cordic_mode_e'(rng.below(2));
    req.x     = CIN_W'(rng.next64());
    req.y     = CIN_W'(rng.next64());
    req.angle = ANG_W'(rng.next64());
    flush     = 1'b0;
    if (rst_n && !in_reset && !done) begin
      bit busy;
      busy = !expect_ready(t);
      if (rng.below(1000) < (busy ? flush_permille : flush_permille / 3)) begin
        flush = 1'b1;  // never together with a request (the arm clock issues none)
      end else if (expect_ready(t) && issued < NUM_OPS) begin
        bit issue;
        if (answer_clock(t)) issue = issue_back_to_back || (rng.below(1000) < issue_permille);
        else issue = (rng.below(1000) < issue_permille);
        if (issue) begin
          longint vx;
          longint vy;
          vec_class_e vclass;
          gen_vector(vx, vy, vclass);
          req.valid = 1'b1;
          req.mode  = vs_cordic_mode_e'(rng.below(2));
          req.x     = CIN_W'(vx);
          req.y     = CIN_W'(vy);
          req.angle = (req.mode == CORDIC_ROT) ? ANG_W'(gen_angle()) : ANG_W'(rng.next64());
          class_count[req.mode][vclass]++;
          quadrant_count[req.mode][{vy<0, vx<0}]++;
          if (vx == -64'sd2147483648 && vy == -64'sd2147483648) both_min_count[req.mode]++;
        end
      end
    end
  end

  // ---------------------------------------------------------------- checker (rising edge)
  always @(posedge clk) begin
    cyc = cyc + 1;
    if (cyc > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks without finishing", WATCHDOG_CLOCKS);
      $fatal(1);
    end
    if (!rst_n) begin
      if (reset_edges > 0 && rsp.valid !== 1'b0) fail("rsp_o.valid not low in reset");
      reset_edges++;
    end else begin
      reset_edges = 0;
    end
    if (rst_n && !in_reset) begin
      bit answer_optional;
      int matched;
      answer_optional = flush;  // a response in the flush clock itself may or may not show
      matched = -1;
      // ready: high when idle and in an answer clock, low while an operation runs
      // (in a flush clock ready is not fixed by the specification: no request is issued)
      if (!flush) ready_checks++;
      if (!flush && req_ready !== expect_ready(cyc))
        fail($sformatf("req_ready_o is %b, expected %b", req_ready, expect_ready(cyc)));
      foreach (ops[i]) if (ops[i].t_answer == cyc) matched = i;
      if (rsp.valid === 1'b1) begin
        if (matched < 0) fail("response with no operation due in this clock");
        else begin
          op_t op;
          op = ops[matched];
          if (rsp.mode !== op.mode)
            fail($sformatf("response mode %0d, expected %0d", rsp.mode, op.mode));
          if (sx_cout(
                  rsp.x
              ) != op.exp_x || sx_cout(
                  rsp.y
              ) != op.exp_y || 32'(rsp.angle) != op.exp_angle)
            fail($sformatf(
                 "%s result x=%0d y=%0d angle=%h, model x=%0d y=%0d angle=%h",
                 mode_name(
                     op.mode
                 ),
                 sx_cout(
                     rsp.x
                 ),
                 sx_cout(
                     rsp.y
                 ),
                 rsp.angle,
                 op.exp_x,
                 op.exp_y,
                 op.exp_angle[15:0]
                 ));
          answered++;
        end
      end else if (rsp.valid !== 1'b0) begin
        fail("rsp_o.valid unknown");
      end else if (matched >= 0 && !answer_optional) begin
        fail($sformatf("no response %0d clocks after the request", LATENCY));
      end
      if (matched >= 0 && flush) flush_in_answer++;
      if (matched >= 0) ops.delete(matched);
      if (flush) begin
        flushes++;
        flushed_ops += ops.size();
        ops.delete();
      end
      if (req.valid) begin
        op_t op;
        longint out_x;
        longint out_y;
        int out_angle;
        if (req_ready !== 1'b1) fail("bench issued a request while req_ready_o was low");
        if (answer_clock(cyc + LATENCY) || !expect_ready(cyc))
          fail("bench issued a request while busy");
        if (req.mode == CORDIC_VEC)
          vsm_cordic_vec(sx32(64'(req.x)), sx32(64'(req.y)), out_x, out_y, out_angle);
        else
          vsm_cordic_rot(sx32(64'(req.x)), sx32(64'(req.y)), int'(req.angle), out_x, out_y,
                         out_angle);
        op.t_answer  = cyc + LATENCY;
        op.mode      = req.mode;
        op.exp_x     = out_x;
        op.exp_y     = out_y;
        op.exp_angle = 32'(out_angle) & 32'hffff;
        if (matched >= 0) back_to_back++;  // issued in the clock of an answer
        ops.push_back(op);
        issued++;
      end
    end
  end

  // ---------------------------------------------------------------- sequencer
  task automatic reset_dut(int unsigned clocks);
    in_reset = 1'b1;
    rst_n = 1'b0;
    ops.delete();
    repeat (clocks) @(negedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    #1 in_reset = 1'b0;
  endtask

  // Asynchronous assertion at a random point inside a clock, release after a falling edge.
  task automatic reset_in_operation();
    int unsigned choice;
    @(posedge clk);
    choice = rng.below(3);
    case (choice)
      0: #1;
      1: #2;
      default: #3;
    endcase
    if (ops.size() > 0) reset_ops++;
    resets++;
    in_reset = 1'b1;
    rst_n = 1'b0;
    ops.delete();
    repeat (2 + rng.below(4)) @(negedge clk);  // at least one rising edge in reset
    #1 rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic run_until(int unsigned target_issued);
    longint start = cyc;
    while (issued < target_issued) begin
      @(posedge clk);
      if (cyc - start > 64'd2_000_000) begin
        $display("TEST FAILED: watchdog while waiting for %0d operations", target_issued);
        $fatal(1);
      end
    end
  endtask

  initial begin
    longint unsigned seed;
    string reasons;
    seed = DEFAULT_SEED;
    reasons = "";
    void'($value$plusargs("seed=%d", seed));
    rng = new((seed == 0) ? DEFAULT_SEED : seed);
    foreach (class_count[m, c]) class_count[m][c] = 0;
    foreach (quadrant_count[m, q]) quadrant_count[m][q] = 0;
    both_min_count = '{0, 0};
    flush = 1'b0;
    req = '0;
    rst_n = 1'b0;
    reset_dut(4);

    // back to back: a request in every answer clock
    issue_back_to_back = 1'b1;
    issue_permille = 1000;
    flush_permille = 0;
    run_until(4000);
    // back to back with flushes and short idle stretches
    issue_permille = 900;
    flush_permille = 4;
    run_until(8000);
    // random gaps
    issue_back_to_back = 1'b0;
    issue_permille = 60;
    flush_permille = 3;
    run_until(12000);
    // mixed phases with resets in operation
    for (int phase = 0; phase < 12; phase++) begin
      issue_back_to_back = (rng.below(2) == 1);
      issue_permille = 20 + rng.below(981);
      flush_permille = rng.below(8);
      run_until(12000 + (phase + 1) * (NUM_OPS - 12000) / 12 - 300);
      reset_in_operation();
      run_until(12000 + (phase + 1) * (NUM_OPS - 12000) / 12);
    end
    // drain
    done = 1'b1;
    repeat (2 * LATENCY) @(posedge clk);

    // every check must have run
    if (ops.size() != 0) reasons = {reasons, " operations left unanswered;"};
    if (issued < NUM_OPS) reasons = {reasons, " too few operations;"};
    if (answered < NUM_OPS * 9 / 10) reasons = {reasons, " too few responses checked;"};
    if (back_to_back < 5000) reasons = {reasons, " too few back-to-back issues;"};
    if (flushes < 50 || flushed_ops < 30)
      reasons = {reasons, " too few flushes of a running operation;"};
    if (flush_in_answer < 3) reasons = {reasons, " too few flushes in an answer clock;"};
    if (resets < 10 || reset_ops < 5) reasons = {reasons, " too few resets in operation;"};
    if (special_angle_count < 1000) reasons = {reasons, " too few special rotation angles;"};
    for (int m = 0; m < 2; m++) begin
      for (int c = 0; c < VC_COUNT; c++)
      if (class_count[m][c] < MIN_PER_CLASS)
        reasons = {
          reasons, $sformatf(" mode %0d class %0d exercised %0d times;", m, c, class_count[m][c])
        };
      for (int q = 0; q < 4; q++)
      if (quadrant_count[m][q] < MIN_PER_CLASS)
        reasons = {
          reasons,
          $sformatf(" mode %0d quadrant %0d exercised %0d times;", m, q, quadrant_count[m][q])
        };
      if (both_min_count[m] < 5)
        reasons = {reasons, $sformatf(" mode %0d: -2^31 on both inputs too rare;", m)};
    end
    $display("cordic: %0d issued, %0d responses checked, %0d back to back", issued, answered,
             back_to_back);
    $display("cordic: %0d flushes, %0d operations aborted, %0d flushes in an answer clock",
             flushes, flushed_ops, flush_in_answer);
    $display("cordic: %0d resets (%0d in operation), %0d ready checks", resets, reset_ops,
             ready_checks);
    if (errors > 0) reasons = {reasons, $sformatf(" %0d check(s) failed;", errors)};
    if (reasons != "") begin
      $display("TEST FAILED:%s", reasons);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

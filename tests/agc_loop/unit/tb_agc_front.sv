// Unit bench of agc_front against the reference model (agc_loop specification, "Interface"):
// two instances, at 16 and at 8 clocks per sample, compared in every clock; strobes at 7, 15,
// 16 and 17 clocks, continuous strobes, random gaps, both rails at both extremes, clear
// pulses (enable edges) and reset in operation.

module tb_agc_front
  import agc_pkg::*;
  import agcm_dpi_pkg::*;
  import agc_tb_rand_pkg::*;
;

  localparam int unsigned INST_N = 2;
  localparam int unsigned HALF_PERIOD = 6250;  // 80 MHz in 1 ps
  localparam longint unsigned MAX_CLOCKS = 64'd2_000_000;
  localparam int unsigned RANDOM_CLOCKS = 1_200_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int RAIL_LOW = -2048;
  localparam int RAIL_HIGH = 2047;

  function automatic agc_cfg_t cfg_with_pace(input int unsigned pace);
    agc_cfg_t cfg = AGC_CFG_DEFAULT;
    cfg.clks_per_sample = pace;
    return cfg;
  endfunction

  localparam agc_cfg_t CFG_16 = AGC_CFG_DEFAULT;
  localparam agc_cfg_t CFG_8 = cfg_with_pace(8);

  logic                       clk;
  logic                       rst_n;
  logic                       clear;
  logic                       smp_valid;
  logic signed [SAMPLE_W-1:0] smp_i;
  logic signed [SAMPLE_W-1:0] smp_q;
  agc_smp_t                   smp_out    [INST_N];
  logic                       clip_out   [INST_N];
  logic                       overrun_out[INST_N];

  agc_front #(
      .CFG  (CFG_16),
      .SMP_T(agc_smp_t)
  ) dut_16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear),
      .smp_valid_i(smp_valid),
      .smp_i_i    (smp_i),
      .smp_q_i    (smp_q),
      .smp_o      (smp_out[0]),
      .clip_o     (clip_out[0]),
      .overrun_o  (overrun_out[0])
  );

  agc_front #(
      .CFG  (CFG_8),
      .SMP_T(agc_smp_t)
  ) dut_8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear_i    (clear),
      .smp_valid_i(smp_valid),
      .smp_i_i    (smp_i),
      .smp_q_i    (smp_q),
      .smp_o      (smp_out[1]),
      .clip_o     (clip_out[1]),
      .overrun_o  (overrun_out[1])
  );

  agc_tb_rand rng = new(64'h00A6_C0F1_0000_0001);

  longint unsigned clock_count = 0;
  int unsigned n_errors = 0;
  longint unsigned n_checks = 0;
  int unsigned n_accepted[INST_N] = '{default: 0};
  int unsigned n_early[INST_N] = '{default: 0};
  int unsigned n_clip_rise[INST_N] = '{default: 0};
  int unsigned n_overrun_rise[INST_N] = '{default: 0};
  int unsigned n_clears_of_set = 0;
  int unsigned n_resets = 0;
  int unsigned n_rail[4] = '{default: 0};
  int unsigned n_gap[32] = '{default: 0};  // strobe spacings seen, clocks
  bit seen_sample[INST_N] = '{default: 1'b0};  // an accepted sample since reset
  int unsigned since_strobe = 0;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_ERRORS) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Cycle watchdog: the bench must finish within MAX_CLOCKS.
  longint unsigned watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", watchdog_clocks);
      $fatal(1, "watchdog");
    end
  end

  function automatic void compare();
    for (int unsigned inst = 0; inst < INST_N; inst++) begin
      int expect_out = agcm_front_out(int'(inst));
      bit exp_valid = expect_out[0];
      bit exp_fs = expect_out[1];
      bit exp_clip = expect_out[2];
      bit exp_overrun = expect_out[3];
      logic signed [SAMPLE_W-1:0] exp_i = expect_out[15:4];
      logic signed [SAMPLE_W-1:0] exp_q = expect_out[27:16];
      n_checks++;
      if (smp_out[inst].valid !== exp_valid)
        fail($sformatf("inst %0d smp_o.valid %b, expected %b", inst, smp_out[inst].valid, exp_valid
             ));
      if (exp_valid) seen_sample[inst] = 1'b1;
      if (seen_sample[inst] && (smp_out[inst].i !== exp_i || smp_out[inst].q !== exp_q ||
                                smp_out[inst].full_scale !== exp_fs))
        fail($sformatf(
             "inst %0d smp_o i %0d q %0d fs %b, expected %0d %0d %b",
             inst,
             smp_out[inst].i,
             smp_out[inst].q,
             smp_out[inst].full_scale,
             exp_i,
             exp_q,
             exp_fs
             ));
      if (clip_out[inst] !== exp_clip)
        fail($sformatf("inst %0d clip_o %b, expected %b", inst, clip_out[inst], exp_clip));
      if (overrun_out[inst] !== exp_overrun)
        fail($sformatf("inst %0d overrun_o %b, expected %b", inst, overrun_out[inst], exp_overrun));
    end
  endfunction

  // One clock: compare the outputs of this clock, then drive its inputs and step the model.
  task automatic drive(input bit strobe, input int value_i, input int value_q, input bit clr);
    @(negedge clk);
    compare();
    apply(strobe, value_i, value_q, clr);
  endtask

  // The inputs of the clock after the negedge just passed, and the model's step over it.
  task automatic apply(input bit strobe, input int value_i, input int value_q, input bit clr);
    int prev_out[INST_N];
    clock_count++;
    smp_valid = strobe;
    smp_i = SAMPLE_W'(value_i);
    smp_q = SAMPLE_W'(value_q);
    clear = clr;
    if (strobe) begin
      if (since_strobe < 32) n_gap[since_strobe]++;
      since_strobe = 0;
      if (value_i == RAIL_LOW) n_rail[0]++;
      if (value_i == RAIL_HIGH) n_rail[1]++;
      if (value_q == RAIL_LOW) n_rail[2]++;
      if (value_q == RAIL_HIGH) n_rail[3]++;
    end
    since_strobe++;
    for (int inst = 0; inst < INST_N; inst++) begin
      prev_out[inst] = agcm_front_out(inst);
      if (clr && (prev_out[inst][2] || prev_out[inst][3])) n_clears_of_set++;
      agcm_front_step(inst, int'(clr), int'(strobe), value_i, value_q);
      begin
        int after = agcm_front_out(inst);
        if (after[0]) n_accepted[inst]++;
        if (strobe && !after[0]) n_early[inst]++;
        if (after[2] && !prev_out[inst][2]) n_clip_rise[inst]++;
        if (after[3] && !prev_out[inst][3]) n_overrun_rise[inst]++;
      end
    end
  endtask

  task automatic idle(input int unsigned clocks);
    repeat (clocks) drive(1'b0, 0, 0, 1'b0);
  endtask

  // A strobe after gap-1 idle clocks: gap clocks from the previous strobe.
  task automatic strobe_after(input int unsigned gap, input int value_i, input int value_q);
    idle(gap - 1);
    drive(1'b1, value_i, value_q, 1'b0);
  endtask

  task automatic reset_for(input int unsigned clocks);
    @(negedge clk);
    compare();
    rst_n = 1'b0;
    smp_valid = 1'b0;
    n_resets++;
    for (int inst = 0; inst < INST_N; inst++) begin
      agcm_reset(inst);
      seen_sample[inst] = 1'b0;
    end
    repeat (clocks) begin
      @(negedge clk);
      compare();
      clock_count++;
    end
    rst_n = 1'b1;
    apply(1'b0, 0, 0, 1'b0);
  endtask

  function automatic int random_value();
    case (rng.below(
        8
    ))
      0: return RAIL_LOW;
      1: return RAIL_HIGH;
      2: return RAIL_LOW + 1;
      3: return RAIL_HIGH - 1;
      default: return rng.range(RAIL_LOW, RAIL_HIGH);
    endcase
  endfunction

  initial run();

  // An automatic task, so that every declaration in its loops is initialized on each pass.
  task automatic run();
    int unsigned directed_gaps[] = '{16, 16, 17, 15, 16, 7, 16, 15, 15, 16, 8, 9, 7, 8, 17, 1, 16};
    rst_n = 1'b0;
    clear = 1'b0;
    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    for (int inst = 0; inst < INST_N; inst++) begin
      if (model_config(inst, inst == 0 ? CFG_16 : CFG_8) == 0) begin
        $display("TEST FAILED: model refuses the configuration");
        $fatal(1, "config");
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apply(1'b0, 0, 0, 1'b0);
    // The first strobe after reset is accepted, then the directed spacings, both rails.
    drive(1'b1, 5, -5, 1'b0);
    foreach (directed_gaps[idx]) begin
      strobe_after(directed_gaps[idx], (idx % 2) ? RAIL_LOW : RAIL_HIGH - idx,
                   (idx % 3 == 0) ? RAIL_HIGH : RAIL_LOW + 1);
    end
    // Clear with an event in the same clock, then without.
    idle(20);
    drive(1'b1, RAIL_LOW, 0, 1'b1);
    strobe_after(3, 1, 1);  // early: overrun with the flags just cleared
    drive(1'b0, 0, 0, 1'b1);
    strobe_after(40, 0, RAIL_HIGH);
    drive(1'b1, 0, RAIL_LOW, 1'b1);  // early strobe in the clear clock
    // Continuous strobes.
    repeat (200) drive(1'b1, random_value(), random_value(), 1'b0);
    // Reset in operation with a sample in flight, then a strobe right after reset.
    strobe_after(16, 100, 200);
    reset_for(2);
    drive(1'b1, RAIL_HIGH, RAIL_HIGH, 1'b0);
    strobe_after(16, -7, 7);
    // Random mix.
    for (int unsigned clk_idx = 0; clk_idx < RANDOM_CLOCKS; clk_idx++) begin
      bit strobe;
      case (rng.below(
          4
      ))
        0: strobe = rng.one_in(2);
        1: strobe = since_strobe >= 16 && rng.one_in(2);
        2: strobe = since_strobe >= 7 && rng.one_in(3);
        default:
        strobe = since_strobe == 16 || since_strobe == 15 || since_strobe == 17 ? rng.one_in(2) :
            rng.one_in(40);
      endcase
      drive(strobe, random_value(), random_value(), rng.one_in(300));
      if (rng.one_in(60_000)) reset_for(rng.range(1, 4));
    end
    idle(4);

    $display("front: %0d clock checks over %0d clocks, %0d resets, %0d clears of set flags",
             n_checks, clock_count, n_resets, n_clears_of_set);
    for (int inst = 0; inst < INST_N; inst++) begin
      $display("front pace %0d: %0d accepted, %0d early, %0d clip rises, %0d overrun rises",
               inst == 0 ? 16 : 8, n_accepted[inst], n_early[inst], n_clip_rise[inst],
               n_overrun_rise[inst]);
    end
    $display(
        "front: strobes at 1 %0d, 7 %0d, 8 %0d, 15 %0d, 16 %0d, 17 %0d clocks; rails %0d %0d %0d %0d",
        n_gap[1], n_gap[7], n_gap[8], n_gap[15], n_gap[16], n_gap[17], n_rail[0], n_rail[1],
        n_rail[2], n_rail[3]);
    if (n_gap[7] == 0 || n_gap[15] == 0 || n_gap[16] == 0 || n_gap[17] == 0 || n_gap[1] == 0 ||
        n_early[0] == 0 || n_early[1] == 0 || n_clears_of_set == 0 || n_resets < 2)
      fail("coverage of the directed cases incomplete");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

// Unit bench of agc_hold against the reference model (agc_loop specification, "Interface",
// "Hold and its timeout"): seven instances, hold_max 0 (no timeout) to 65,535, compared in
// every clock (hold_o in the clock it is driven, tmo_o registered): directed holds of M - 1,
// M and M + 1 samples for each instance, then random holds around every M, strobes at random
// spacings, holds that fall for one clock, clears (enable edges) and reset in operation.

module tb_agc_hold
  import agc_pkg::*;
  import agcm_dpi_pkg::*;
  import agc_tb_rand_pkg::*;
;

  localparam int unsigned INST_N = 7;
  localparam int unsigned HALF_PERIOD = 6250;
  localparam longint unsigned MAX_CLOCKS = 64'd30_000_000;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned RANDOM_HOLDS = 3000;
  localparam int unsigned HOLD_MAX_OF[INST_N] = '{0, 1, 2, 3, 17, 300, 65535};

  function automatic agc_cfg_t cfg_of(input int unsigned inst);
    agc_cfg_t cfg = AGC_CFG_DEFAULT;
    cfg.hold_max = HOLD_MAX_OF[inst];
    return cfg;
  endfunction

  logic clk;
  logic rst_n;
  logic clear;
  logic smp_valid;
  logic hold_in;
  logic hold_out[INST_N];
  logic tmo_out[INST_N];

  for (genvar inst = 0; inst < INST_N; inst++) begin : g_hold
    agc_hold #(
        .CFG(cfg_of(inst))
    ) dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .clear_i    (clear),
        .smp_valid_i(smp_valid),
        .hold_i     (hold_in),
        .hold_o     (hold_out[inst]),
        .tmo_o      (tmo_out[inst])
    );
  end

  agc_tb_rand rng = new(64'h00A6_C0F1_0000_0005);

  longint unsigned clock_count = 0;
  int unsigned n_errors = 0;
  longint unsigned n_checks = 0;
  int unsigned n_releases[INST_N] = '{default: 0};
  int unsigned n_directed = 0;
  int unsigned n_resets = 0;
  int unsigned n_clears = 0;
  int unsigned n_rehold = 0;
  bit tmo_prev[INST_N] = '{default: 1'b0};

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_ERRORS) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  longint unsigned watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", watchdog_clocks);
      $fatal(1, "watchdog");
    end
  end

  // The registered flag against the model, and its rises counted.
  function automatic void compare();
    for (int inst = 0; inst < INST_N; inst++) begin
      int expect_tmo = agcm_hold_tmo(inst);
      n_checks++;
      if (tmo_out[inst] !== expect_tmo[0])
        fail($sformatf("inst %0d tmo_o %b, expected %b", inst, tmo_out[inst], expect_tmo[0]));
      if (tmo_out[inst] && !tmo_prev[inst]) n_releases[inst]++;
      tmo_prev[inst] = tmo_out[inst];
      if (HOLD_MAX_OF[inst] == 0 && tmo_out[inst] !== 1'b0)
        fail($sformatf("inst %0d: tmo_o without a timeout", inst));
    end
  endfunction

  // One clock: compare, drive the inputs, check the combinational hold, step the model.
  task automatic drive(input bit valid, input bit hd, input bit clr);
    @(negedge clk);
    compare();
    clock_count++;
    smp_valid = valid;
    hold_in = hd;
    clear = clr;
    #1;
    for (int inst = 0; inst < INST_N; inst++) begin
      int expect_hold = agcm_hold_eff(inst, int'(hd));
      if (hold_out[inst] !== expect_hold[0])
        fail($sformatf("inst %0d hold_o %b, expected %b", inst, hold_out[inst], expect_hold[0]));
      if (hold_out[inst] && !hd) fail($sformatf("inst %0d: hold_o high with hold_i low", inst));
      agcm_hold_step(inst, int'(clr), int'(valid), int'(hd));
    end
    if (clr) n_clears++;
  endtask

  // count accepted samples at spacing gap with the hold at hd
  task automatic samples(input int unsigned count, input int unsigned gap, input bit hd);
    repeat (count) begin
      drive(1'b1, hd, 1'b0);
      repeat (gap - 1) drive(1'b0, hd, 1'b0);
    end
  endtask

  task automatic reset_for(input int unsigned clocks);
    @(negedge clk);
    compare();
    rst_n = 1'b0;
    n_resets++;
    for (int inst = 0; inst < INST_N; inst++) begin
      agcm_reset(inst);
      tmo_prev[inst] = 1'b0;
    end
    repeat (clocks) begin
      @(negedge clk);
      compare();
      clock_count++;
    end
    rst_n = 1'b1;
  endtask

  // Directed: for instance inst, holds of M - 1, M and M + 1 samples. hold_o must be high
  // through the M-th sample's clock and low from the next one, never before; tmo_o rises
  // in that next clock; an enable edge clears it.
  task automatic directed(input int unsigned inst);
    int unsigned hold_max = HOLD_MAX_OF[inst];
    for (int extra = -1; extra <= 1; extra++) begin
      int unsigned len = int'(hold_max) + extra;
      drive(1'b0, 1'b0, 1'b1);  // clear the flag
      samples(3, 8, 1'b0);
      for (int unsigned smp_idx = 1; smp_idx <= len; smp_idx++) begin
        drive(1'b1, 1'b1, 1'b0);
        if (hold_out[inst] !== (smp_idx <= hold_max))
          fail($sformatf(
               "inst %0d: hold_o %b in the cycle 0 of sample %0d of %0d",
               inst,
               hold_out[inst],
               smp_idx,
               len
               ));
        for (int k = 0; k < 7; k++) begin
          drive(1'b0, 1'b1, 1'b0);
          if (hold_out[inst] !== (smp_idx < hold_max))
            fail($sformatf(
                 "inst %0d: hold_o %b after sample %0d, hold_max %0d",
                 inst,
                 hold_out[inst],
                 smp_idx,
                 hold_max
                 ));
          if (k == 0 && tmo_out[inst] !== (smp_idx >= hold_max))
            fail($sformatf("inst %0d: tmo_o %b after sample %0d", inst, tmo_out[inst], smp_idx));
        end
      end
      drive(1'b0, 1'b0, 1'b0);
      n_directed++;
    end
  endtask

  initial run();

  task automatic run();
    rst_n = 1'b0;
    clear = 1'b0;
    smp_valid = 1'b0;
    hold_in = 1'b0;
    for (int inst = 0; inst < INST_N; inst++) begin
      if (model_config(inst, cfg_of(inst)) == 0) begin
        $display("TEST FAILED: model refuses configuration %0d", inst);
        $fatal(1, "config");
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned inst = 1; inst < INST_N - 1; inst++) directed(inst);
    // random holds around every hold_max, the longest one included now and then
    for (int unsigned hold_idx = 0; hold_idx < RANDOM_HOLDS; hold_idx++) begin
      int unsigned inst = rng.below(INST_N);
      int len = int'(HOLD_MAX_OF[inst]) + rng.range(-2, 2);
      int unsigned gap_max = rng.one_in(4) ? 1 : 12;
      if (inst == INST_N - 1) begin
        if (rng.one_in(40)) gap_max = 1;
        else len = rng.range(1, 400);
      end
      if (HOLD_MAX_OF[inst] == 0) len = rng.range(1, 50);
      if (len < 1) len = 1;
      for (int smp_idx = 0; smp_idx < len; smp_idx++) begin
        drive(1'b1, 1'b1, rng.one_in(300));
        repeat (rng.range(0, int'(gap_max) - 1)) drive(1'b0, 1'b1, rng.one_in(300));
      end
      // a fall for one clock holds again at once
      if (rng.one_in(4)) begin
        drive(1'b0, 1'b0, 1'b0);
        n_rehold++;
        samples(rng.range(1, 4), 3, 1'b1);
      end
      repeat (rng.range(1, 20)) drive(rng.one_in(4), 1'b0, rng.one_in(50));
      if (hold_idx % 700 == 699) reset_for(rng.range(1, 3));
    end
    repeat (4) drive(1'b0, 1'b0, 1'b0);
    $display(
        "hold: %0d clock checks over %0d clocks, %0d directed hold sets, %0d clears, %0d new rises, %0d resets",
        n_checks, clock_count, n_directed, n_clears, n_rehold, n_resets);
    for (int inst = 0; inst < INST_N; inst++) begin
      $display("hold_max %0d: %0d rises of tmo_o", HOLD_MAX_OF[inst], n_releases[inst]);
      if (HOLD_MAX_OF[inst] != 0 && n_releases[inst] < 3)
        fail($sformatf("hold_max %0d: too few releases", HOLD_MAX_OF[inst]));
    end
    if (n_directed != 3 * (INST_N - 2)) fail("directed holds incomplete");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

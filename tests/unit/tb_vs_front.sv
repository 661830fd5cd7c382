// Unit bench of vs_front (pacing, overrun, clip, sample index, sample register)
// against a pacing predictor written from the specification (sections "Interface"
// and "Detection"): every output compared in every clock, directed strobe spacings,
// rails, index wrap, arm pulses and reset in operation, then a long random mix.

module tb_vs_front
  import vs_pkg::*;
  import tb_rand_pkg::*;
;

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  localparam int unsigned PACE = CFG.clks_per_sample;
  localparam longint unsigned PACE_CLOCKS = 64'(PACE);
  localparam int unsigned CLK_PERIOD = 12500;  // 80 MHz in the default 1 ps unit
  localparam int unsigned HALF_PERIOD = CLK_PERIOD / 2;
  localparam int unsigned PHASE_MARGIN = 100;
  localparam int unsigned MAX_ERRORS = 20;
  localparam longint unsigned MAX_TIME = 64'd60_000_000_000;  // 60 ms
  localparam int unsigned IDX_MASK = (1 << IDX_W) - 1;
  localparam int unsigned WRAP_SAMPLES = (1 << IDX_W) + 200;
  localparam int unsigned RANDOM_CLOCKS = 400_000;
  localparam logic signed [SAMPLE_W-1:0] RAIL_LOW = -(1 <<< (SAMPLE_W - 1));
  localparam logic signed [SAMPLE_W-1:0] RAIL_HIGH = (1 <<< (SAMPLE_W - 1)) - 1;

  logic                       clk;
  logic                       rst_n;
  logic                       arm_pulse;
  logic                       smp_valid;
  logic signed [SAMPLE_W-1:0] smp_i;
  logic signed [SAMPLE_W-1:0] smp_q;
  vs_smp_t                    smp_out;
  logic                       clip_out;
  logic                       overrun_out;

  vs_front #(
      .CFG  (CFG),
      .SMP_T(vs_smp_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm_pulse),
      .smp_valid_i(smp_valid),
      .smp_i_i    (smp_i),
      .smp_q_i    (smp_q),
      .smp_o      (smp_out),
      .clip_o     (clip_out),
      .overrun_o  (overrun_out)
  );

  // ---------------------------------------------------------------- random numbers
  tb_rand rng = new(64'h5EED_0000_0000_F201);

  // ---------------------------------------------------------------- bookkeeping
  longint unsigned clock_count = 0;  // clocks since time 0; the clock being driven
  int unsigned n_errors = 0;
  string first_error = "";
  longint unsigned n_clock_checks = 0;
  int unsigned n_accepted = 0;
  int unsigned n_early = 0;
  int unsigned n_early_at_15 = 0;  // discarded strobe exactly PACE-1 clocks after
  int unsigned n_at_16_after_early = 0;  // accepted at PACE after an early strobe
  int unsigned n_at_16 = 0;
  int unsigned n_at_17 = 0;
  int unsigned n_continuous_runs = 0;
  int unsigned n_long_idles = 0;
  int unsigned n_clip_rise[4] = '{default: 0};  // I low, I high, Q low, Q high
  int unsigned n_near_rail_no_clip[4] = '{default: 0};  // -2047 and 2046 on I and Q
  int unsigned n_discarded_full_scale = 0;  // early full-scale strobe, clip stays 0
  int unsigned n_index_wraps = 0;
  int unsigned n_arm_strobe = 0;  // strobe in the arm clock, accepted as index 0
  int unsigned n_arm_clears = 0;  // arm pulses that cleared set flags
  int unsigned n_arm_early_old = 0;  // arm-clock strobe early against the old pacing
  int unsigned n_resets = 0;

  function automatic void die(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors == 1) first_error = msg;
    $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  // ---------------------------------------------------------------- clock
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    #(MAX_TIME);
    die("global time-out");
  end

  // ---------------------------------------------------------------- pacing predictor
  // The specification's rule: a strobe is accepted when it is the first since reset
  // or arm, or when at least PACE clocks have passed since the last accepted strobe;
  // otherwise it is early: discarded, overrun set, pacing reference unchanged. A
  // strobe in the arm-pulse clock is the first of the new capture (index 0). clip
  // is set with an accepted full-scale sample, both flags are sticky until arm.
  bit model_have_last = 1'b0;
  longint unsigned model_last_clock = 0;
  int unsigned model_next_idx = 0;
  bit model_clip = 1'b0;
  bit model_overrun = 1'b0;
  // Expected outputs in the clock after the edge the model last stepped.
  bit expect_valid = 1'b0;
  int unsigned expect_idx = 0;
  logic signed [SAMPLE_W-1:0] expect_i = '0;
  logic signed [SAMPLE_W-1:0] expect_q = '0;
  bit model_last_was_early = 1'b0;  // the previous strobe was discarded

  function automatic bit full_scale(input logic signed [SAMPLE_W-1:0] value);
    return value == RAIL_LOW || value == RAIL_HIGH;
  endfunction

  function automatic void model_reset();
    model_have_last = 1'b0;
    model_next_idx = 0;
    model_clip = 1'b0;
    model_overrun = 1'b0;
    expect_valid = 1'b0;
    model_last_was_early = 1'b0;
  endfunction

  // Distance of the clock being driven from the last accepted strobe.
  function automatic longint unsigned since_last();
    return model_have_last ? clock_count - model_last_clock : 64'hFFFF_FFFF;
  endfunction

  function automatic void model_step(input bit arm, input bit strobe,
                                     input logic signed [SAMPLE_W-1:0] sample_i,
                                     input logic signed [SAMPLE_W-1:0] sample_q);
    bit early;
    bit accept;
    bit full;
    longint unsigned distance;
    distance = since_last();
    full = full_scale(sample_i) || full_scale(sample_q);
    if (arm) begin
      if (strobe) begin
        n_arm_strobe++;
        if (model_have_last && distance < PACE_CLOCKS) n_arm_early_old++;
      end
      if (model_clip || model_overrun) n_arm_clears++;
      model_have_last = 1'b0;
      model_next_idx = 0;
      model_clip = 1'b0;
      model_overrun = 1'b0;
      early = 1'b0;
    end else begin
      early = strobe && model_have_last && distance < PACE_CLOCKS;
    end
    accept = strobe && !early;
    expect_valid = accept;
    if (accept) begin
      if (!arm) begin
        if (distance == PACE_CLOCKS && model_last_was_early) n_at_16_after_early++;
        else if (distance == PACE_CLOCKS) n_at_16++;
        if (distance == PACE_CLOCKS + 1) n_at_17++;
      end
      expect_idx = model_next_idx;
      expect_i   = sample_i;
      expect_q   = sample_q;
      if (model_next_idx == 0 && n_accepted > 0 && !arm && model_have_last) n_index_wraps++;
      model_next_idx   = (model_next_idx + 1) & IDX_MASK;
      model_have_last  = 1'b1;
      model_last_clock = clock_count;
      if (full && !model_clip) begin
        if (sample_i == RAIL_LOW) n_clip_rise[0]++;
        if (sample_i == RAIL_HIGH) n_clip_rise[1]++;
        if (sample_q == RAIL_LOW) n_clip_rise[2]++;
        if (sample_q == RAIL_HIGH) n_clip_rise[3]++;
      end
      if (!full && !model_clip) begin
        if (sample_i == RAIL_LOW + 1) n_near_rail_no_clip[0]++;
        if (sample_i == RAIL_HIGH - 1) n_near_rail_no_clip[1]++;
        if (sample_q == RAIL_LOW + 1) n_near_rail_no_clip[2]++;
        if (sample_q == RAIL_HIGH - 1) n_near_rail_no_clip[3]++;
      end
      if (full) model_clip = 1'b1;
      n_accepted++;
    end
    if (early) begin
      n_early++;
      if (distance == PACE_CLOCKS - 1) n_early_at_15++;
      if (full && !model_clip) n_discarded_full_scale++;
      model_overrun = 1'b1;
    end
    if (strobe) model_last_was_early = early;
  endfunction

  function automatic void compare_outputs();
    n_clock_checks++;
    if (smp_out.valid !== expect_valid) begin
      fail($sformatf("smp_o.valid %b, expected %b", smp_out.valid, expect_valid));
    end else if (expect_valid) begin
      if (smp_out.idx !== IDX_W'(expect_idx)) begin
        fail($sformatf("smp_o.idx %0d, expected %0d", smp_out.idx, expect_idx));
      end
      if (smp_out.i !== expect_i || smp_out.q !== expect_q) begin
        fail($sformatf(
             "smp_o data (%0d, %0d), expected (%0d, %0d)", smp_out.i, smp_out.q, expect_i, expect_q
             ));
      end
    end
    if (clip_out !== model_clip) fail($sformatf("clip_o %b, expected %b", clip_out, model_clip));
    if (overrun_out !== model_overrun) begin
      fail($sformatf("overrun_o %b, expected %b", overrun_out, model_overrun));
    end
    if (n_errors >= MAX_ERRORS) die($sformatf("%0d errors, first: %s", n_errors, first_error));
  endfunction

  // ---------------------------------------------------------------- drivers
  // One clock: drive the inputs in mid-period, let the rising edge take them, step
  // the model with them and compare the registered outputs in the next mid-period.
  // Data are random junk when no strobe is driven.
  task automatic tick(input bit arm, input bit strobe, input logic signed [SAMPLE_W-1:0] sample_i,
                      input logic signed [SAMPLE_W-1:0] sample_q);
    arm_pulse = arm;
    smp_valid = strobe;
    smp_i = strobe ? sample_i : SAMPLE_W'(rng.next32());
    smp_q = strobe ? sample_q : SAMPLE_W'(rng.next32());
    @(posedge clk);
    if (rst_n) model_step(arm, strobe, sample_i, sample_q);
    clock_count++;
    @(negedge clk);
    compare_outputs();
  endtask

  function automatic logic signed [SAMPLE_W-1:0] random_sample();
    int unsigned choice;
    choice = rng.range(0, 31);
    case (choice)
      0: return RAIL_LOW;
      1: return RAIL_HIGH;
      2: return RAIL_LOW + 1;
      3: return RAIL_HIGH - 1;
      default: return SAMPLE_W'(rng.next32());
    endcase
  endfunction

  // Data that is not full scale on either component.
  function automatic logic signed [SAMPLE_W-1:0] inner_sample();
    logic signed [SAMPLE_W-1:0] value;
    do value = SAMPLE_W'(rng.next32()); while (full_scale(value));
    return value;
  endfunction

  task automatic idle(input int unsigned clocks);
    repeat (clocks) tick(1'b0, 1'b0, '0, '0);
  endtask

  task automatic strobe_random();
    tick(1'b0, 1'b1, random_sample(), random_sample());
  endtask

  // Idle until the clock being driven is `distance` clocks after the last accepted
  // strobe, then strobe there (immediately if that clock has passed).
  task automatic strobe_at(input int unsigned distance, input logic signed [SAMPLE_W-1:0] sample_i,
                           input logic signed [SAMPLE_W-1:0] sample_q);
    int unsigned guard = 0;
    while (since_last() < 64'(distance)) begin
      tick(1'b0, 1'b0, '0, '0);
      guard++;
      if (guard > distance + 1) die("watchdog: strobe_at waited too long");
    end
    tick(1'b0, 1'b1, sample_i, sample_q);
  endtask

  task automatic arm(input bit strobe_in_arm_clock);
    tick(1'b1, strobe_in_arm_clock, random_sample(), random_sample());
  endtask

  // Reset at a random phase (before or after the next rising edge), held a few
  // clocks with strobes arriving, released in mid-period. Called between ticks.
  task automatic reset_in_operation();
    bit before_edge;
    before_edge = 1'(rng.next32());
    arm_pulse   = 1'b0;
    smp_valid   = 1'b0;
    if (!before_edge) begin
      @(posedge clk);
      model_step(1'b0, 1'b0, '0, '0);
      clock_count++;
    end
    #(rng.range(PHASE_MARGIN, HALF_PERIOD - PHASE_MARGIN));
    rst_n = 1'b0;
    n_resets++;
    model_reset();
    #1;
    if (smp_out.valid !== 1'b0 || clip_out !== 1'b0 || overrun_out !== 1'b0) begin
      fail("outputs not 0 right after reset assertion");
    end
    if (before_edge) begin
      @(posedge clk);
      clock_count++;
    end
    @(negedge clk);
    compare_outputs();
    repeat (rng.range(2, 5)) tick(1'b0, 1'(rng.next32()), random_sample(), random_sample());
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------- phases
  task automatic phase_directed_spacing();
    // 15 (discarded), then 16 after the accepted one: the early strobe does not
    // restart the pacing.
    repeat (200) begin
      strobe_at(PACE - 1, random_sample(), random_sample());
      strobe_at(PACE, random_sample(), random_sample());
    end
    repeat (200) begin
      strobe_at(PACE, random_sample(), random_sample());
      strobe_at(PACE + 1, random_sample(), random_sample());
    end
    // Every early distance, each followed by its legal strobe.
    for (int unsigned distance = 1; distance < PACE; distance++) begin
      repeat (8) begin
        strobe_at(distance, random_sample(), random_sample());
        strobe_at(PACE + rng.range(0, 1), random_sample(), random_sample());
      end
    end
    // Several early strobes between two accepted ones.
    repeat (100) begin
      for (int unsigned distance = 1; distance < PACE; distance += rng.range(1, 6)) begin
        strobe_at(distance, random_sample(), random_sample());
      end
      strobe_at(PACE, random_sample(), random_sample());
    end
  endtask

  task automatic phase_continuous();
    repeat (40) begin
      repeat (rng.range(PACE, 40 * PACE)) strobe_random();
      n_continuous_runs++;
      idle(rng.range(0, 3 * PACE));
      if (rng.range(0, 1) == 1) arm(1'(rng.next32()));
    end
  endtask

  // For each rail: arm, accepted inner samples, an early full-scale strobe (must not
  // clip), then the rail value accepted (must clip), or the value next to the rail
  // accepted (must not clip).
  task automatic phase_rails();
    logic signed [SAMPLE_W-1:0] values[4];
    values = '{RAIL_LOW, RAIL_HIGH, RAIL_LOW + 1, RAIL_HIGH - 1};
    repeat (12) begin
      for (int component = 0; component < 2; component++) begin
        for (int which = 0; which < 4; which++) begin
          arm(1'b0);
          repeat (rng.range(
              1, 4
          ))
          strobe_at(PACE + rng.range(0, 3), inner_sample(), inner_sample());
          strobe_at(rng.range(1, PACE - 1), component == 0 ? values[rng.range(0, 1
                    )] : inner_sample(), component == 1 ? values[rng.range(0, 1)] : inner_sample());
          if (component == 0) strobe_at(PACE, values[which], inner_sample());
          else strobe_at(PACE, inner_sample(), values[which]);
          repeat (rng.range(
              0, 3
          ))
          strobe_at(PACE + rng.range(0, 3), random_sample(), random_sample());
        end
      end
    end
  endtask

  // More than 2^IDX_W accepted samples without an arm, with early strobes mixed in.
  task automatic phase_wrap();
    int unsigned start;
    arm(1'b1);
    start = n_accepted;
    while (n_accepted - start < WRAP_SAMPLES) begin
      if (rng.range(0, 99) < 5) strobe_at(rng.range(1, PACE - 1), random_sample(), random_sample());
      strobe_at(PACE + (rng.range(0, 3) == 0 ? rng.range(1, 4) : 0), random_sample(),
                random_sample());
    end
  endtask

  // Arm pulses with and without a strobe in the arm clock, right after accepted or
  // early strobes (the arm-clock strobe is early against the old pacing), and a
  // strobe in the clock after the arm clock.
  task automatic phase_arm();
    repeat (300) begin
      strobe_at(PACE + rng.range(0, 5), random_sample(), random_sample());
      if (rng.range(0, 1) == 1) strobe_at(rng.range(1, PACE - 1), random_sample(), random_sample());
      idle(rng.range(0, PACE));
      arm(1'(rng.range(0, 3) != 0));
      if (rng.range(0, 1) == 1) strobe_random();
      idle(rng.range(0, 2 * PACE));
      repeat (rng.range(0, 4)) strobe_random();
    end
  endtask

  task automatic phase_random(input int unsigned clocks);
    longint unsigned end_clock;
    end_clock = clock_count + 64'(clocks);
    while (clock_count < end_clock) begin
      int unsigned choice;
      choice = rng.range(0, 9999);
      if (choice < 6000) begin
        // Legal spacing, mostly exact, sometimes slower.
        strobe_at(PACE + (rng.range(0, 2) == 0 ? rng.range(1, 3 * PACE) : 0), random_sample(),
                  random_sample());
      end else if (choice < 9000) begin
        strobe_at(rng.range(1, PACE - 1), random_sample(), random_sample());
      end else if (choice < 9900) begin
        repeat (rng.range(
            1, 3 * PACE
        )) begin
          if (rng.range(0, 1) == 1) strobe_random();
          else idle(1);
        end
      end else if (choice < 9960) begin
        idle(rng.range(100, 3000));
        n_long_idles++;
      end else if (choice < 9995) begin
        arm(1'(rng.next32()));
      end else begin
        reset_in_operation();
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = new(64'h5EED_0000_0000_0000 | 64'(seed));
    arm_pulse = 1'b0;
    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    // Power-on: the flops start random; reset with strobes arriving.
    rst_n = 1'b0;
    n_resets++;
    model_reset();
    @(negedge clk);
    repeat (5) tick(1'b0, 1'(rng.next32()), random_sample(), random_sample());
    rst_n = 1'b1;
    // The first strobe after reset is accepted, whatever the distance.
    idle(rng.range(0, 3));
    strobe_random();

    phase_directed_spacing();
    phase_continuous();
    phase_rails();
    phase_arm();
    phase_wrap();
    repeat (20) begin
      reset_in_operation();
      strobe_random();
      strobe_at(rng.range(1, PACE + 1), random_sample(), random_sample());
      idle(rng.range(0, 20));
    end
    phase_random(RANDOM_CLOCKS);
    idle(4);

    if (n_errors != 0) die($sformatf("%0d errors, first: %s", n_errors, first_error));
    if (n_early_at_15 < 100 || n_at_16_after_early < 100 || n_at_16 < 100 || n_at_17 < 100) begin
      die($sformatf(
          "directed spacings not all exercised: %0d %0d %0d %0d",
          n_early_at_15,
          n_at_16_after_early,
          n_at_16,
          n_at_17
          ));
    end
    for (int k = 0; k < 4; k++) begin
      if (n_clip_rise[k] < 5 || n_near_rail_no_clip[k] < 5) begin
        die($sformatf(
            "rail %0d not exercised (%0d clips, %0d near)",
            k,
            n_clip_rise[k],
            n_near_rail_no_clip[k]
            ));
      end
    end
    if (n_discarded_full_scale < 20) die("discarded full-scale strobes not exercised");
    if (n_index_wraps < 1) die("index wrap not exercised");
    if (n_continuous_runs < 40 || n_long_idles < 10) die("continuous or idle runs not exercised");
    if (n_arm_strobe < 50 || n_arm_clears < 50 || n_arm_early_old < 20)
      die("arm cases not exercised");
    if (n_resets < 20) die("reset in operation not exercised");
    $display("checks: %0d clocks compared, %0d accepted, %0d early (%0d at %0d clocks),",
             n_clock_checks, n_accepted, n_early, n_early_at_15, PACE - 1);
    $display("        accepted at %0d after an early strobe %0d, at %0d %0d, at %0d %0d,", PACE,
             n_at_16_after_early, PACE, n_at_16, PACE + 1, n_at_17);
    $display(
        "        clip rises %0d/%0d/%0d/%0d, near-rail %0d/%0d/%0d/%0d, discarded full scale %0d,",
        n_clip_rise[0], n_clip_rise[1], n_clip_rise[2], n_clip_rise[3], n_near_rail_no_clip[0],
        n_near_rail_no_clip[1], n_near_rail_no_clip[2], n_near_rail_no_clip[3],
        n_discarded_full_scale);
    $display("        %0d index wraps, %0d arm-clock strobes (%0d early in the old pacing),",
             n_index_wraps, n_arm_strobe, n_arm_early_old);
    $display("        %0d arm clears, %0d resets, %0d continuous runs, %0d long idles",
             n_arm_clears, n_resets, n_continuous_runs, n_long_idles);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Top-level bench of agc_loop (agc_loop specification, "Verification"): the block against the
// reference model clock for clock in every test, open loop or closed through the model of the
// analog gain stage and ADC ("Control law"), with the targets T1 .. T5 measured and printed.
// +test=<name> picks the test; seed names come from +cases=<dir>/agc_<test>.txt.

module tb_agc_top
  import agc_pkg::*;
  import agcm_dpi_pkg::*;
  import agc_tb_rand_pkg::*;
;

  localparam agc_cfg_t CFG = AGC_CFG_DEFAULT;
  localparam int unsigned HALF_PERIOD = 6250;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned WINDOW = 1 << CFG.win_log2;
  localparam int unsigned PACE = CFG.clks_per_sample;
  localparam int TARGET = 800;  // 50.0 dB
  localparam real TARGET_DB = 50.0;
  localparam real GAIN_ERR = 0.10;
  localparam real SNR_DB = 30.0;
  localparam real MEAS_ERR_DB = 0.25;  // e
  localparam real DEAD_BAND_DB = real'(CFG.dead_band) / 16.0;  // D
  localparam real HYST_DB = real'(CFG.hyst) / 16.0;  // H
  localparam real FINAL_ERR_DB = DEAD_BAND_DB + MEAS_ERR_DB;  // after a change: D + e
  localparam real HELD_ERR_DB = DEAD_BAND_DB + HYST_DB + MEAS_ERR_DB;  // no change: D + H + e
  localparam int unsigned MAX_STEP = 6;
  // Settling bounds of section "Control law": n(S) and T(S) for S = 3, 10, 20, 40 dB.
  localparam int unsigned STEP_DB[4] = '{3, 10, 20, 40};
  localparam int unsigned N_UP[4] = '{4, 5, 7, 11};
  localparam int unsigned T_UP[4] = '{6528, 7616, 9792, 14144};
  localparam int unsigned N_DOWN[4] = '{2, 6, 12, 23};
  localparam int unsigned T_DOWN[4] = '{4352, 8704, 15232, 27200};
  localparam int unsigned T_40 = 27200;

  logic                       clk;
  logic                       rst_n;
  logic                       smp_valid;
  logic signed [SAMPLE_W-1:0] smp_i;
  logic signed [SAMPLE_W-1:0] smp_q;
  logic                       enable;
  logic                       hold;
  logic        [   LVL_W-1:0] target;
  logic        [  GAIN_W-1:0] gain;
  logic                       gain_upd;
  logic                       settled;
  logic        [   LVL_W-1:0] level;
  logic                       level_valid;
  logic                       at_min;
  logic                       at_max;
  logic                       clip;
  logic                       overrun;

  agc_loop #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid_i  (smp_valid),
      .smp_i_i      (smp_i),
      .smp_q_i      (smp_q),
      .enable_i     (enable),
      .hold_i       (hold),
      .target_i     (target),
      .gain_o       (gain),
      .gain_upd_o   (gain_upd),
      .settled_o    (settled),
      .level_o      (level),
      .level_valid_o(level_valid),
      .at_min_o     (at_min),
      .at_max_o     (at_max),
      .clip_o       (clip),
      .overrun_o    (overrun)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  longint unsigned max_clocks = 64'd100_000_000;
  longint unsigned watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > max_clocks) begin
      $display("TEST FAILED: watchdog, %0d clocks", watchdog_clocks);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------- knobs of the stimulus
  agc_tb_rand rng = new(64'h00A6_C0F1_0000_0004);
  bit closed_loop = 1'b1;  // the stage follows gain_o; else it stays at code 32
  int unsigned pace_mode = 0;  // 0 exactly PACE, 1 random gaps with early strobes
  int unsigned early_inverse = 50;  // pace_mode 1: one strobe in this many is early
  bit en_knob = 1'b0;
  bit hold_knob = 1'b0;
  int target_knob = TARGET;
  bit level_pending = 1'b0;
  real level_next = 0.0;
  int unsigned reset_request = 0;  // clocks of reset to apply from the next clock on

  // ---------------------------------------------------------------- state of the bench
  longint unsigned clock_count = 0;
  longint unsigned n_clock_checks = 0;
  int unsigned n_errors = 0;
  int sample_index = 0;  // accepted samples, counted in their frame cycle 0 (1-based index)
  int step_sample = 0;  // index of the first sample at the level set last
  int unsigned since_strobe = 1000;
  int applied_code = 32;
  int gain_prev = 32;
  bit hold_prev = 1'b0;
  bit en_prev = 1'b0;
  bit gate_seen = 1'b0;
  int last_gated = -1_000_000;  // last accepted sample whose frame saw hold or enable low
  int unsigned reset_left = 0;
  int unsigned n_resets = 0;
  int unsigned n_early = 0;
  int unsigned n_hold_clocks = 0;
  // gain changes and in-band decisions, with the sample they were decided on
  int change_sample[$];
  int change_delta[$];
  int inband_sample[$];
  // since the last watch_outputs(): largest measured error on level_o, settled_o ever low
  int meas_err_worst = 0;
  bit settled_dropped = 1'b0;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_ERRORS)
      $display("ERROR at clock %0d sample %0d: %s", clock_count, sample_index, msg);
  endfunction

  // Compare every output with the model, and check the invariants the specification states
  // independently of it (hold, enable, limits, step sizes).
  int model_out = 0;  // the model's outputs of the clock presented

  function automatic void compare();
    int out = agcm_top_out(0);
    model_out = out;
    n_clock_checks++;
    if (gain !== out[5:0] || gain_upd !== out[6] || settled !== out[7] || level !== out[18:8] ||
        level_valid !== out[19] || at_min !== out[20] || at_max !== out[21] || clip !== out[22] ||
        overrun !== out[23])
      fail($sformatf(
           "gain %0d upd %b settled %b level %0d lv %b min %b max %b clip %b ovr %b, model %0d %b %b %0d %b %b %b %b %b",
           gain,
           gain_upd,
           settled,
           level,
           level_valid,
           at_min,
           at_max,
           clip,
           overrun,
           out[5:0],
           out[6],
           out[7],
           out[18:8],
           out[19],
           out[20],
           out[21],
           out[22],
           out[23]
           ));
    if (rst_n && reset_left == 0 && int'(gain) != gain_prev) begin
      int delta = int'(gain) - gain_prev;
      if (hold_prev) fail("T5: gain_o changed across an edge with hold_i high");
      if (!en_prev) fail("gain_o changed across an edge with enable_i low");
      if (delta > int'(MAX_STEP) || -delta > int'(MAX_STEP))
        fail($sformatf("gain step of %0d codes", delta));
      if (!gain_upd) fail("gain_o changed without gain_upd_o");
      change_sample.push_back(sample_index);
      change_delta.push_back(delta);
    end
    if (int'(gain) < int'(CFG.gain_min) || int'(gain) > int'(CFG.gain_max))
      fail("gain_o outside its limits");
    gain_prev = int'(gain);
    if (level_valid) begin
      int meas_err = int'(level) - target_knob;
      if (meas_err < 0) meas_err = -meas_err;
      if (meas_err > meas_err_worst) meas_err_worst = meas_err;
    end
    if (!settled) settled_dropped = 1'b1;
  endfunction

  function automatic void watch_outputs();
    meas_err_worst  = 0;
    settled_dropped = 1'b0;
  endfunction

  // One clock at its negedge: check the outputs, follow the gain in the stage, choose and
  // drive this clock's inputs, step the model.
  function automatic void tick();
    bit strobe;
    bit cycle0;
    int packed_smp = 0;
    int decision;
    compare();
    clock_count++;
    if (closed_loop && int'(gain) != applied_code) begin
      applied_code = int'(gain);
      agcm_chan_gain(applied_code);
    end
    if (reset_request != 0 && reset_left == 0) begin
      reset_left = reset_request;
      reset_request = 0;
      rst_n = 1'b0;
      n_resets++;
      agcm_reset(0);
      gain_prev = int'(CFG.gain_init);
      en_prev   = 1'b0;
      gate_seen = 1'b0;  // reset clears the meter's gate-lost flag
      return;
    end
    if (reset_left != 0) begin
      reset_left--;
      if (reset_left != 0) return;
      rst_n = 1'b1;  // released at this negedge: the clock after it runs
    end
    cycle0 = model_out[24];
    if (cycle0) sample_index++;
    // strobes
    if (pace_mode == 0) begin
      strobe = since_strobe >= PACE;
    end else begin
      if (since_strobe < PACE) strobe = rng.one_in(early_inverse * PACE);
      else strobe = rng.one_in(4);
    end
    if (strobe) begin
      if (since_strobe < PACE) n_early++;
      since_strobe = 1;
      if (level_pending) begin
        agcm_chan_level(level_next);
        level_pending = 1'b0;
        step_sample   = sample_index + 1;
      end
      packed_smp = agcm_chan_sample();
    end else begin
      since_strobe++;
      packed_smp = int'(clock_count * 64'h9E37_79B9);  // data without a strobe is ignored
    end
    smp_valid = strobe;
    smp_i = packed_smp[11:0];
    smp_q = packed_smp[23:12];
    enable = en_knob;
    hold = hold_knob;
    target = LVL_W'(target_knob);
    if (hold_knob) n_hold_clocks++;
    // Frame of an accepted sample: from the clock after the previous one's cycle 0 to its own.
    gate_seen = gate_seen || !en_knob || hold_knob;
    if (cycle0) begin
      if (gate_seen) last_gated = sample_index;
      gate_seen = 1'b0;
    end
    hold_prev = hold_knob;
    en_prev = en_knob;
    decision = agcm_top_step(0, int'(strobe), int'(smp_i), int'(smp_q), int'(en_knob),
                             int'(hold_knob), target_knob);
    if (decision == AGCM_DEC_INBAND) inband_sample.push_back(sample_index);
    if (decision != AGCM_DEC_NONE) begin
      // T5: no decided window holds a sample whose frame saw hold or a low enable.
      if (decision != AGCM_DEC_CLIP && last_gated > sample_index - int'(WINDOW))
        fail($sformatf(
             "T5: window ending at sample %0d decided with gated sample %0d",
             sample_index,
             last_gated
             ));
      if (decision == AGCM_DEC_CLIP && last_gated == sample_index)
        fail("T5: clip decision on a gated sample");
    end
  endfunction

  task automatic clocks(input longint unsigned count);
    repeat (count) begin
      @(negedge clk);
      tick();
    end
  endtask

  task automatic samples(input int count);
    int end_index = sample_index + count;
    while (sample_index < end_index) begin
      @(negedge clk);
      tick();
    end
  endtask

  function automatic void set_level(input real level_db);
    level_next = level_db;
    level_pending = 1'b1;
  endfunction

  function automatic real true_error_db();
    return agcm_chan_true_db() - real'(target_knob) / 16.0;
  endfunction

  // Reset the block and the model, start the stage at code 32 and level_db, raise enable.
  task automatic start(input int unsigned seed, input real level_db);
    agcm_chan_init(seed, GAIN_ERR, int'(CFG.gain_init), level_db, SNR_DB);
    applied_code = int'(CFG.gain_init);
    change_sample.delete();
    change_delta.delete();
    inband_sample.delete();
    en_knob = 1'b0;
    hold_knob = 1'b0;
    reset_request = 3;
    clocks(4);
    clocks(2);
    en_knob = 1'b1;
    clocks(2);
  endtask

  // Wait until settled_o has been high with no gain change for quiet windows; the samples it
  // took, or -1 after limit samples.
  task automatic wait_settled(input int limit, input int quiet, output int took);
    int begin_at = sample_index;
    int quiet_since = -1;
    took = -1;
    while (sample_index - begin_at < limit) begin
      samples(64);
      if (settled && (change_sample.size() == 0 || change_sample[$] < sample_index - quiet)) begin
        took = sample_index - begin_at;
        return;
      end
    end
  endtask

  // Directions of the changes from index first on: reversals and the T2 rule (no step down
  // after a decay).
  function automatic void count_reversals(input int first, output int reversals,
                                          output bit down_after_decay);
    int last_dir = 0;
    bit decayed = 1'b0;
    reversals = 0;
    down_after_decay = 1'b0;
    for (int idx = first; idx < change_delta.size(); idx++) begin
      int dir = change_delta[idx] > 0 ? 1 : -1;
      if (last_dir != 0 && dir != last_dir) reversals++;
      if (dir < 0 && decayed) down_after_decay = 1'b1;
      if (dir > 0) decayed = 1'b1;
      last_dir = dir;
    end
  endfunction

  // ---------------------------------------------------------------- seed names
  string cases_dir;
  string case_names[$];

  task automatic read_names(input string file);
    string path;
    string line;
    int fd;
    path = {cases_dir, "/", file};
    fd   = $fopen(path, "r");
    case_names.delete();
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1, "cases");
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      string name = "";
      for (int k = 0; k < line.len(); k++) begin
        byte ch = line.getc(k);
        if (ch == "#") break;
        if (ch > " ") name = {name, string'(ch)};
      end
      if (name.len() > 0) case_names.push_back(name);
    end
    $fclose(fd);
    if (case_names.size() == 0) begin
      $display("TEST FAILED: no seed names in %s", path);
      $fatal(1, "cases");
    end
  endtask

  // The number between the first and the second '-' of a name ("rise-40-alpha" gives 40).
  function automatic int name_number(input string name);
    int first = -1;
    int value = 0;
    for (int k = 0; k < name.len(); k++) begin
      if (name.getc(k) == "-") begin
        if (first < 0) first = k;
        else break;
      end else if (first >= 0) begin
        value = value * 10 + int'(name.getc(k) - "0");
      end
    end
    return value;
  endfunction

  function automatic bit name_starts(input string name, input string prefix);
    return name.len() >= prefix.len() && name.substr(0, prefix.len() - 1) == prefix;
  endfunction

  // ---------------------------------------------------------------- tests
  // T1, T2: steps of +-3, +-10, +-20, +-40 dB from a settled loop. Section "Settling
  // bound": a step leaving the true error within +-(D + H - e) changes nothing, one beyond
  // +-(D + H + e) forces the first change and T(S) counts from the step; in between T(S)
  // counts from the start of the window that decides the first change, if one comes. After
  // a change the final true error is within +-(D + e); with none the loop stays settled,
  // measured within +-(D + H), true within +-(D + H + e).
  task automatic test_settle();
    read_names("agc_loop_settle.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      bit rise = name_starts(name, "rise");
      int size = name_number(name);
      int row = -1;
      real offset = (size == 40) ? 0.0 : (real'(seed % 201) - 100.0) / 100.0;
      real low_db;
      real level0;
      real level1;
      int took;
      int first_change;
      int n_changes;
      int bound_n;
      int bound_t;
      int settle_at;
      int reversals;
      bit down_after_decay;
      real final_err;
      real step_err;
      bit forced;
      int t_from;
      string forced_text;
      string from_text;
      foreach (STEP_DB[k]) if (int'(STEP_DB[k]) == size) row = k;
      if (row < 0) begin
        fail($sformatf("%s: no step size in the name", name));
        continue;
      end
      low_db  = (size == 40) ? 30.0 : TARGET_DB - real'(size) / 2.0 + offset;
      level0  = rise ? low_db : low_db + real'(size);
      level1  = rise ? low_db + real'(size) : low_db;
      bound_n = rise ? int'(N_UP[row]) : int'(N_DOWN[row]);
      bound_t = rise ? int'(T_UP[row]) : int'(T_DOWN[row]);
      start(seed, level0);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) begin
        fail($sformatf("%s: no settling at %.2f dB before the step", name, level0));
        continue;
      end
      count_reversals(0, reversals, down_after_decay);
      if (down_after_decay)
        fail($sformatf("%s: T2: step down after a decay before the step", name));
      first_change = change_delta.size();
      set_level(level1);
      samples(1);
      watch_outputs();
      step_err = true_error_db();
      forced   = step_err > HELD_ERR_DB || step_err < -HELD_ERR_DB;
      samples(bound_t + 20 * int'(WINDOW) - 1);
      n_changes = change_delta.size() - first_change;
      t_from = step_sample;
      if (n_changes != 0 && !forced) begin
        // the window that decided the first change; run on until T(S) from it has passed
        t_from = change_sample[first_change] - int'(WINDOW) + 1;
        while (sample_index < t_from + bound_t + 2 * int'(WINDOW)) samples(64);
        n_changes = change_delta.size() - first_change;
      end
      settle_at = -1;
      foreach (inband_sample[k]) begin
        int win_start = inband_sample[k] - int'(WINDOW) + 1;
        bit after_changes = n_changes == 0 || inband_sample[k] > change_sample[$];
        if (settle_at < 0 && win_start >= step_sample && after_changes)
          settle_at = inband_sample[k];
      end
      count_reversals(first_change, reversals, down_after_decay);
      final_err = true_error_db();
      if (forced) forced_text = "forced";
      else forced_text = "not forced";
      if (t_from == step_sample) from_text = "step";
      else from_text = "deciding window";
      $display(
          "settle %s: S %s%0d dB (%.2f -> %.2f), true error after the step %.2f dB (%s), changes %0d (n %0d), settled_o after %0d samples (T %0d from the %s), final true error %.2f dB (bound %.2f), worst measured error %0d/16 dB, reversals %0d",
          name, rise ? "+" : "-", size, level0, level1, step_err, forced_text, n_changes, bound_n,
          settle_at < 0 ? -1 : settle_at - t_from + 1, bound_t, from_text, final_err,
          n_changes == 0 ? HELD_ERR_DB : FINAL_ERR_DB, meas_err_worst, reversals);
      if (n_changes > bound_n)
        fail($sformatf("%s: T1: %0d changes, bound %0d", name, n_changes, bound_n));
      if (forced && n_changes == 0)
        fail($sformatf("%s: T1: no change after a step to %.2f dB of true error", name, step_err));
      if (n_changes != 0 && step_err <= HELD_ERR_DB - 2.0 * MEAS_ERR_DB &&
          step_err >= -(HELD_ERR_DB - 2.0 * MEAS_ERR_DB))
        fail($sformatf("%s: T1: change after a step to %.2f dB of true error", name, step_err));
      if (settle_at < 0 || settle_at - t_from + 1 > bound_t)
        fail($sformatf("%s: T1: not settled within %0d samples", name, bound_t));
      if (!settled) fail($sformatf("%s: settled_o low at the end", name));
      if (n_changes == 0) begin
        if (settled_dropped) fail($sformatf("%s: T1: settled_o fell with no change", name));
        if (meas_err_worst > int'(CFG.dead_band + CFG.hyst))
          fail($sformatf("%s: T1: measured error %0d/16 dB with no change", name, meas_err_worst));
        if (final_err > HELD_ERR_DB || final_err < -HELD_ERR_DB)
          fail($sformatf("%s: T1: final true error %.2f dB with no change", name, final_err));
      end else if (final_err > FINAL_ERR_DB || final_err < -FINAL_ERR_DB)
        fail($sformatf("%s: T1: final true error %.2f dB", name, final_err));
      if (down_after_decay) fail($sformatf("%s: T2: step down after a decay", name));
      inband_sample.delete();
      change_sample.delete();
      change_delta.delete();
    end
  endtask

  // T3: 10^6 accepted samples inside the dead band at a settled gain, no change.
  task automatic test_steady();
    real offsets[3] = '{-1.25, 0.0, 1.25};  // -D + e, 0, +D - e
    read_names("agc_loop_steady.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      real offset = offsets[case_idx%3];
      int took;
      int first_change;
      int lvl_min = 4096;
      int lvl_max = -1;
      int count_from;
      start(seed, TARGET_DB + (real'(seed % 1001) - 500.0) / 100.0);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) begin
        fail($sformatf("%s: no settling", name));
        continue;
      end
      set_level(TARGET_DB + offset - agcm_chan_gain_db(int'(gain)));
      samples(2 * int'(WINDOW));
      first_change = change_delta.size();
      count_from   = sample_index;
      while (sample_index - count_from < 1_000_000) begin
        @(negedge clk);
        tick();
        if (level_valid) begin
          if (int'(level) < lvl_min) lvl_min = int'(level);
          if (int'(level) > lvl_max) lvl_max = int'(level);
        end
      end
      $display(
          "steady %s: true error %.2f dB at code %0d, %0d accepted samples, %0d gain changes, level_o %0d .. %0d (target %0d, band +-%0d)",
          name, true_error_db(), gain, sample_index - count_from,
          change_delta.size() - first_change, lvl_min, lvl_max, TARGET, CFG.dead_band);
      if (change_delta.size() != first_change)
        fail($sformatf("%s: T3: gain changed inside the dead band", name));
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
  endtask

  // T2, T4: constant input from 0 to 100 dB in 0.5 dB steps, from reset each.
  task automatic test_nocycle();
    int worst_reversals = 0;
    int n_late = 0;
    int n_at_min = 0;
    int n_at_max = 0;
    int n_settled = 0;
    int last_change_worst = 0;
    int first_step = 0;
    int last_step = 200;
    read_names("agc_loop_nocycle.txt");
    // +nocycle_from and +nocycle_to pick a part of the sweep (steps of 0.5 dB)
    if (!$value$plusargs("nocycle_from=%d", first_step)) first_step = 0;
    if (!$value$plusargs("nocycle_to=%d", last_step)) last_step = 200;
    if (first_step < 0 || last_step > 200 || first_step > last_step)
      fail($sformatf("nocycle: steps %0d .. %0d outside 0 .. 200 or empty", first_step, last_step));
    for (int step_idx = first_step; step_idx <= last_step; step_idx++) begin
      real level_db = 0.5 * step_idx;
      string name = $sformatf("%s-%0d", case_names[0], step_idx);
      int reversals;
      bit down_after_decay;
      int late;
      int start_sample;
      start(agcm_seed(name), level_db);
      start_sample = sample_index;
      samples(T_40);
      count_reversals(0, reversals, down_after_decay);
      if (change_sample.size() != 0 && change_sample[$] - start_sample > last_change_worst)
        last_change_worst = change_sample[$] - start_sample;
      late = change_delta.size();
      samples(100 * int'(WINDOW));
      late = change_delta.size() - late;
      if (reversals > worst_reversals) worst_reversals = reversals;
      if (late != 0) n_late++;
      if (at_min) n_at_min++;
      if (at_max) n_at_max++;
      if (settled) n_settled++;
      if (late != 0 || reversals > 1 || down_after_decay) begin
        string changes = "";
        foreach (change_delta[k])
        changes = {
          changes, $sformatf(" %0d@%0d", change_delta[k], change_sample[k] - start_sample)
        };
        $display("nocycle %.1f dB: changes (codes@sample since start):%s", level_db, changes);
        fail($sformatf(
             "T4: input %.1f dB: %0d changes after T(40), %0d reversals, down after decay %b",
             level_db,
             late,
             reversals,
             down_after_decay
             ));
      end
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
    $display(
        "nocycle: %0d input levels %.1f .. %.1f dB; changes over 100 windows after T(40): %0d levels; worst reversals %0d; latest last change %0d samples after the start (T(40) %0d); ended settled %0d, at_min %0d, at_max %0d",
        last_step - first_step + 1, 0.5 * first_step, 0.5 * last_step, n_late, worst_reversals,
        last_change_worst, T_40, n_settled, n_at_min, n_at_max);
  endtask

  // T5: hold pulses of 1 .. 20,000 samples at random phase during steps and clipping.
  task automatic test_hold();
    read_names("agc_loop_hold.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      int took;
      int n_pulses = 0;
      int frozen_changes = 0;
      agc_tb_rand case_rng = new(64'(seed));
      start(seed, 50.0);
      for (int event_idx = 0; event_idx < 40; event_idx++) begin
        int  kind = int'(case_rng.below(4));
        real base = 35.0 + 30.0 * case_rng.unit_real();
        // a level step, a clipping burst or nothing, then a hold pulse at a random clock
        if (kind == 0) set_level(base);
        if (kind == 1) set_level(base + 25.0);
        clocks(case_rng.range(0, 4000 * int'(PACE)));
        hold_knob = 1'b1;
        n_pulses++;
        begin
          int len = case_rng.one_in(3) ? case_rng.range(1, 20) : case_rng.range(1, 20_000);
          int changes_before = change_delta.size();
          clocks(longint'(len) * PACE + case_rng.below(PACE));
          frozen_changes += change_delta.size() - changes_before;
        end
        hold_knob = 1'b0;
        if (kind == 1) begin
          clocks(case_rng.range(0, 300 * int'(PACE)));
          set_level(base);
        end
      end
      set_level(50.0);
      wait_settled(60_000, 3 * int'(WINDOW), took);
      $display(
          "hold %s: %0d hold pulses, %0d gain changes in all (%0d across a held edge), settled again after %0d samples, final true error %.2f dB",
          name, n_pulses, change_delta.size(), frozen_changes, took, true_error_db());
      if (took < 0) fail($sformatf("%s: no settling after the hold pulses", name));
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
  endtask

  // Clipping bursts: +30 dB for 300 samples on a settled loop; the step down comes with the
  // (clip_max + 1)-th clipped sample, the loop recovers afterwards.
  task automatic test_clip();
    read_names("agc_loop_clip.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      int took;
      int first_change;
      int burst_start;
      int first_down;
      int n_clip_steps;
      real final_err;
      start(seed, 50.0 + (real'(seed % 401) - 200.0) / 100.0);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) begin
        fail($sformatf("%s: no settling", name));
        continue;
      end
      first_change = change_delta.size();
      set_level(agcm_chan_true_db() - agcm_chan_now_db() + 30.0);
      samples(1);
      burst_start = step_sample;
      samples(299);
      set_level(agcm_chan_true_db() - agcm_chan_now_db() - 30.0);
      samples(1);
      n_clip_steps = change_delta.size() - first_change;
      first_down   = n_clip_steps > 0 ? change_sample[first_change] - burst_start + 1 : -1;
      wait_settled(T_40 + 4 * int'(WINDOW), 3 * int'(WINDOW), took);
      final_err = true_error_db();
      $display(
          "clip %s: first step down on burst sample %0d (clip_max + 1 = %0d), %0d steps down in the burst, settled %0d samples after it, final true error %.2f dB",
          name, first_down, CFG.clip_max + 1, n_clip_steps, took, final_err);
      if (first_down != int'(CFG.clip_max) + 1)
        fail($sformatf("%s: first step down on burst sample %0d", name, first_down));
      if (n_clip_steps < 3)
        fail($sformatf("%s: only %0d steps down in the burst", name, n_clip_steps));
      if (took < 0 || final_err > FINAL_ERR_DB || final_err < -FINAL_ERR_DB)
        fail($sformatf("%s: no recovery after the burst", name));
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
  endtask

  // Slow fades of 20 dB over 200,000 samples: the loop follows; on a falling fade it never
  // steps down; it settles after the fade ends.
  task automatic test_fade();
    read_names("agc_loop_fade.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      bit rise = name_starts(name, "fade-up");
      int took;
      int first_change;
      int n_down = 0;
      int n_up = 0;
      real worst = 0.0;
      real start_db = rise ? 40.0 : 60.0;
      real err_bound = 1.5 + 0.25 + real'(CFG.attack_step) * (1.0 + GAIN_ERR);
      start(seed, start_db);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) begin
        fail($sformatf("%s: no settling", name));
        continue;
      end
      first_change = change_delta.size();
      for (int step_idx = 1; step_idx <= 200; step_idx++) begin
        real err;
        set_level(start_db + (rise ? 0.1 : -0.1) * step_idx);
        samples(1000);
        err = true_error_db();
        if (err > worst || -err > worst) worst = err < 0 ? -err : err;
      end
      for (int idx = first_change; idx < change_delta.size(); idx++) begin
        if (change_delta[idx] < 0) n_down++;
        else n_up++;
      end
      wait_settled(T_DOWN[2], 3 * int'(WINDOW), took);
      $display(
          "fade %s: 20 dB %s over 200,000 samples, %0d steps up, %0d down, worst true error %.2f dB (bound %.2f), settled %0d samples after the fade, final %.2f dB",
          name, rise ? "up" : "down", n_up, n_down, worst, err_bound, took, true_error_db());
      if (!rise && n_down != 0) fail($sformatf("%s: step down on a falling fade", name));
      if (worst > err_bound) fail($sformatf("%s: true error %.2f dB during the fade", name, worst));
      if (took < 0 || true_error_db() > FINAL_ERR_DB || true_error_db() < -FINAL_ERR_DB)
        fail($sformatf("%s: not settled after the fade", name));
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
  endtask

  // Enable toggling: low periods at random clocks, a new target latched at one edge and
  // ignored while enabled; gain kept and settled_o low while enable is low.
  task automatic test_enable();
    read_names("agc_loop_enable.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      int took;
      int n_low = 0;
      start(seed, 45.0);
      for (int event_idx = 0; event_idx < 30; event_idx++) begin
        int gain_at_low;
        int low_clocks = case_rng.one_in(3) ? case_rng.range(1, 40) : case_rng.range(1, 60_000);
        if (case_rng.one_in(3)) set_level(35.0 + 30.0 * case_rng.unit_real());
        clocks(case_rng.range(0, 30_000));
        en_knob = 1'b0;
        n_low++;
        clocks(1);
        gain_at_low = int'(gain);
        for (int k = 0; k < low_clocks; k++) begin
          clocks(1);
          if (settled) fail("settled_o high with enable_i low");
          if (int'(gain) != gain_at_low) fail("gain changed with enable_i low");
        end
        // the target may change only away from the rising edge
        if (event_idx == 20) target_knob = 720;  // 45.0 dB from the next edge on
        clocks(1);
        en_knob = 1'b1;
        clocks(2);
        if (event_idx == 10) target_knob = 880;  // while enabled: ignored
      end
      target_knob = 720;
      set_level(50.0);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      $display(
          "enable %s: %0d low periods, settled at the target latched last (%0d) after %0d samples, true error %.2f dB",
          name, n_low, target_knob, took, true_error_db());
      if (took < 0 || true_error_db() > FINAL_ERR_DB || true_error_db() < -FINAL_ERR_DB)
        fail($sformatf("%s: not settled at the new target", name));
      target_knob = TARGET;
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
  endtask

  // Reset in operation at random clocks while the loop moves; it starts over from gain_init.
  task automatic test_reset();
    read_names("agc_loop_reset.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      int took;
      start(seed, 35.0 + 30.0 * case_rng.unit_real());
      for (int event_idx = 0; event_idx < 12; event_idx++) begin
        set_level(35.0 + 30.0 * case_rng.unit_real());
        clocks(case_rng.range(100, 200_000));
        reset_request = case_rng.range(1, 5);
        clocks(reset_request + 1);
        if (int'(gain) != int'(CFG.gain_init)) fail("gain_o not gain_init after reset");
        if (settled || clip || overrun) fail("flags not cleared by reset");
        clocks(case_rng.range(0, 3));
        en_knob = 1'b0;
        clocks(1);
        en_knob = 1'b1;
      end
      wait_settled(80_000, 3 * int'(WINDOW), took);
      $display(
          "reset %s: %0d resets in operation, settled %0d samples after the last, true error %.2f dB",
          name, n_resets, took, true_error_db());
      if (took < 0 || true_error_db() > FINAL_ERR_DB || true_error_db() < -FINAL_ERR_DB)
        fail($sformatf("%s: not settled after reset", name));
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
  endtask

  // Early strobes and random gaps in the closed loop: discarded, flagged, and the loop still
  // settles after a 20 dB rise within T(20).
  task automatic test_early();
    read_names("agc_loop_early.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      int took;
      int first_change;
      start(seed, 40.0);
      pace_mode = 1;
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) fail($sformatf("%s: no settling", name));
      first_change = change_delta.size();
      set_level(60.0);
      wait_settled(T_UP[2] + int'(WINDOW), 3 * int'(WINDOW), took);
      $display(
          "early %s: %0d early strobes so far, overrun_o %b, %0d changes after a 20 dB rise, settled after %0d samples (T %0d), true error %.2f dB",
          name, n_early, overrun, change_delta.size() - first_change, took, T_UP[2],
          true_error_db());
      if (!overrun) fail("overrun_o low after early strobes");
      if (took < 0 || true_error_db() > FINAL_ERR_DB || true_error_db() < -FINAL_ERR_DB)
        fail($sformatf("%s: not settled after the rise", name));
      pace_mode = 0;
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
    if (n_early == 0) fail("no early strobe");
  endtask

  // Open loop, bit for bit: seeded streams with level steps from silence to clipping, random
  // gaps and early strobes, hold and enable pulses at random clocks, resets in operation.
  task automatic test_bittrue();
    read_names("agc_top_bittrue.txt");
    closed_loop = 1'b0;
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = agcm_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      start(seed, 50.0);
      for (int seg = 0; seg < 120; seg++) begin
        int seg_clocks = case_rng.range(2_000, 40_000);
        int mode = int'(case_rng.below(6));
        set_level(case_rng.one_in(8) ? 80.0 : case_rng.one_in(8
                  ) ? -10.0 : 75.0 * case_rng.unit_real());
        pace_mode = case_rng.one_in(3) ? 1 : 0;
        for (int k = 0; k < seg_clocks; k++) begin
          case (mode)
            1: hold_knob = case_rng.one_in(hold_knob ? 200 : 3000) ? !hold_knob : hold_knob;
            2: en_knob = case_rng.one_in(en_knob ? 3000 : 100) ? !en_knob : en_knob;
            3: begin
              hold_knob = case_rng.one_in(7);
              en_knob   = !case_rng.one_in(9);
            end
            default: begin
              hold_knob = 1'b0;
              en_knob   = 1'b1;
            end
          endcase
          if (!en_knob && case_rng.one_in(20)) target_knob = case_rng.range(0, 2047);
          @(negedge clk);
          tick();
        end
        if (case_rng.one_in(10)) begin
          reset_request = case_rng.range(1, 4);
          clocks(reset_request + 1);
        end
      end
      hold_knob = 1'b0;
      en_knob   = 1'b1;
      $display(
          "bittrue %s: %0d clocks checked so far, %0d samples, %0d early strobes, %0d resets, %0d clocks of hold, %0d gain changes",
          name, n_clock_checks, sample_index, n_early, n_resets, n_hold_clocks,
          change_delta.size());
      if (change_delta.size() == 0) fail($sformatf("%s: the gain never moved", name));
      change_sample.delete();
      change_delta.delete();
      inband_sample.delete();
    end
    closed_loop = 1'b1;
    pace_mode   = 0;
  endtask

  // ---------------------------------------------------------------- main
  initial run();

  task automatic run();
    string test_name;
    rst_n = 1'b0;
    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    enable = 1'b0;
    hold = 1'b0;
    target = LVL_W'(TARGET);
    if (!$value$plusargs("test=%s", test_name)) test_name = "bittrue";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "../../tests/cases";
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 64'd100_000_000;
    if (agcm_config(
            0,
            int'(CFG.clks_per_sample),
            int'(CFG.win_log2),
            int'(CFG.blank_len),
            int'(CFG.gain_min),
            int'(CFG.gain_max),
            int'(CFG.gain_init),
            int'(CFG.dead_band),
            int'(CFG.hyst),
            int'(CFG.attack_step),
            int'(CFG.decay_step),
            int'(CFG.clip_step),
            int'(CFG.clip_max)
        ) == 0) begin
      $display("TEST FAILED: model refuses the configuration");
      $fatal(1, "config");
    end
    agcm_reset(0);
    agcm_chan_init(1, GAIN_ERR, int'(CFG.gain_init), 50.0, SNR_DB);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    tick();
    $display("tb_agc_top: test %s, cases from %s, clock limit %0d", test_name, cases_dir,
             max_clocks);
    case (test_name)
      "bittrue": test_bittrue();
      "settle": test_settle();
      "steady": test_steady();
      "nocycle": test_nocycle();
      "hold": test_hold();
      "clip": test_clip();
      "fade": test_fade();
      "enable": test_enable();
      "reset": test_reset();
      "early": test_early();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display("tb_agc_top: %0d clock checks, %0d clocks, %0d accepted samples, %0d resets",
             n_clock_checks, clock_count, sample_index, n_resets);
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

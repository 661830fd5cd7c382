// Top-level bench of agc_loop (agc_loop specification, "Verification"): the block against the
// reference model clock for clock in every test, open loop or closed through the model of the
// analog gain stage and ADC ("Control law"), on a tone, noise or OFDM-like frames
// (+signal=tone|noise|ofdm), with the targets T1 .. T8 measured and printed. +test=<name>
// picks the test; seed names come from +cases=<dir>/agc_<test>.txt.

module tb_agc_top
  import agc_pkg::*;
  import agcm_dpi_pkg::*;
  import agc_tb_rand_pkg::*;
;

  // The shipped configuration, or with AGC_TB_ALT a hold timeout and gain limits inside the
  // code range, so that loads can be clamped, or with AGC_TB_WIDE the largest gain in dB of
  // the legal range (db_per_code 64, rssi_offset 1023), so that rssi reaches its minimum.
  function automatic agc_cfg_t tb_cfg();
    agc_cfg_t cfg = AGC_CFG_DEFAULT;
`ifdef AGC_TB_ALT
    cfg.hold_max = 500;
    cfg.gain_min = 8;
    cfg.gain_max = 56;
`endif
`ifdef AGC_TB_WIDE
    cfg.db_per_code = 64;
    cfg.rssi_offset = 1023;
`endif
    return cfg;
  endfunction

  localparam agc_cfg_t CFG = tb_cfg();
  localparam int unsigned HALF_PERIOD = 6250;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned WINDOW = 1 << CFG.win_log2;
  localparam int unsigned PACE = CFG.clks_per_sample;
  localparam int unsigned BLANK = CFG.blank_len;
  localparam int TARGET = 800;  // 50.0 dB
  localparam real TARGET_DB = 50.0;
  localparam real GAIN_ERR = 0.10;
  localparam real SNR_DB = 30.0;
  localparam real CONV_ERR_DB = 0.17;  // the converter's bound
  localparam real SPEC_E_DB = 0.87;  // e of section "Control law", noise-like input
  localparam real DEAD_BAND_DB = real'(CFG.dead_band) / 16.0;  // D
  localparam real HYST_DB = real'(CFG.hyst) / 16.0;  // H
  localparam real FINAL_ERR_DB = DEAD_BAND_DB + SPEC_E_DB;  // T1 after a change: D + e
  localparam real HELD_ERR_DB = DEAD_BAND_DB + HYST_DB + SPEC_E_DB;  // T1, no change: D + H + e
  // the largest change the loop makes (a load may move further)
  localparam int unsigned MAX_LOOP_STEP = CFG.acq_max_step > CFG.clip_step ? CFG.acq_max_step :
      CFG.clip_step > CFG.attack_step ? CFG.clip_step : CFG.attack_step;
  localparam int unsigned T_TARGET = 6 * WINDOW;  // T1: 6 windows of the default length
  // The settling bound of section "Control law" for S = 3, 10, 20, 40 dB (at 3 dB for a step
  // that forces a change)
  localparam int unsigned STEP_DB[4] = '{3, 10, 20, 40};
  localparam int unsigned T_UP[4] = '{4224, 4144, 4784, 4784};
  localparam int unsigned T_DOWN[4] = '{5312, 5072, 6080, 6080};

  logic                       clk;
  logic                       rst_n;
  logic                       smp_valid;
  logic signed [SAMPLE_W-1:0] smp_i;
  logic signed [SAMPLE_W-1:0] smp_q;
  logic                       enable;
  logic                       hold;
  logic        [   LVL_W-1:0] target;
  logic                       load;
  logic        [  GAIN_W-1:0] load_gain;
  logic        [  GAIN_W-1:0] gain;
  logic                       gain_upd;
  logic                       settled;
  logic        [   LVL_W-1:0] level;
  logic                       level_valid;
  logic signed [  RSSI_W-1:0] rssi;
  logic                       rssi_valid;
  logic                       at_min;
  logic                       at_max;
  logic                       clip;
  logic                       overrun;
  logic                       load_clamp;
  logic                       hold_tmo;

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
      .load_i       (load),
      .load_gain_i  (load_gain),
      .gain_o       (gain),
      .gain_upd_o   (gain_upd),
      .settled_o    (settled),
      .level_o      (level),
      .level_valid_o(level_valid),
      .rssi_o       (rssi),
      .rssi_valid_o (rssi_valid),
      .at_min_o     (at_min),
      .at_max_o     (at_max),
      .clip_o       (clip),
      .overrun_o    (overrun),
      .load_clamp_o (load_clamp),
      .hold_tmo_o   (hold_tmo)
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
  bit zero_input = 1'b0;  // every strobe carries I = Q = 0, whatever the stage's model gives
  int unsigned pace_mode = 0;  // 0 exactly PACE, 1 random gaps with early strobes
  int unsigned early_inverse = 50;  // pace_mode 1: one strobe in this many is early
  bit en_knob = 1'b0;
  bit hold_knob = 1'b0;
  int target_knob = TARGET;
  int unsigned load_clocks = 0;  // clocks of load_i to drive from the next clock on
  int load_code = 0;
  bit level_pending = 1'b0;
  real level_next = 0.0;
  int unsigned reset_request = 0;  // clocks of reset to apply from the next clock on
  // test signal of the stage's model: +signal=tone|noise|ofdm, +transients=<period in samples>
  // with +transient_offset=<dB> on the levels of the transient classes (0: none)
  int signal_kind = AGCM_SIG_NOISE;
  string signal_name = "noise";
  int transient_period = 0;
  real transient_offset_db = 0.0;
  real fluct_db = 0.70;  // e_f of the signal: 0.70 dB noise-like, 0.05 dB tone
  real meas_err_db = 0.87;  // e = 0.17 + e_f
  // T2: after a change up on a constant input, the next window measures at most +D
  bit check_overshoot = 1'b0;

  // ---------------------------------------------------------------- state of the bench
  longint unsigned clock_count = 0;
  longint unsigned n_clock_checks = 0;
  int unsigned n_errors = 0;
  int sample_index = 0;  // accepted samples, counted in their frame cycle 0 (1-based index)
  int step_sample = 0;  // index of the first sample at the level set last
  int unsigned since_strobe = 1000;
  int applied_code = 32;
  int gain_prev = 32;
  bit en_prev = 1'b0;
  bit gate_seen = 1'b0;
  int last_gated = -1_000_000;  // last accepted sample whose frame saw hold or enable low
  int unsigned reset_left = 0;
  int unsigned n_resets = 0;
  int unsigned n_early = 0;
  int unsigned n_hold_clocks = 0;
  // inputs of the last three clocks driven ([0] the last): effective hold, enable, load
  bit heff_hist[3] = '{default: 1'b0};
  bit en_hist[3] = '{default: 1'b0};
  bit load_hist[3] = '{default: 1'b0};
  int load_code_prev = 0;
  int gain_before_load = 0;
  // the effective hold as the bench derives it from section "Interface"
  int unsigned hold_count = 0;
  bit hold_released = 1'b0;
  bit tmo_expect = 1'b0;
  bit release_now = 1'b0;
  int unsigned n_releases = 0;
  int release_sample = -1;  // the M-th sample of the last release
  // gain changes by the loop, in-band decisions, with the sample they were decided on
  int change_sample[$];
  int change_delta[$];
  int inband_sample[$];
  int unsigned n_loads = 0;
  int unsigned n_load_changes = 0;
  int unsigned n_clamped_loads = 0;
  int last_restart_sample = -1_000_000;  // sample index at the last restart (change or load)
  // since the last watch_outputs(): largest measured error on level_o, settled_o ever low
  int meas_err_worst = 0;
  bit settled_dropped = 1'b0;
  // T2 overshoot: an up change waits for its next window
  bit up_pending = 1'b0;
  int unsigned n_up_checked = 0;
  int worst_after_up = -10_000;
  // RSSI against its definition, at every rssi_valid
  int unsigned n_rssi = 0;
  int window_end_sample[$];  // sample index of every level_valid
  // |I|^2 + |Q|^2 and full scale of the last 4,096 accepted samples, by sample index (exact
  // while every strobe is accepted, pace_mode 0): a window's energy from its samples
  longint smp_energy[4096];
  bit smp_full[4096];

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_ERRORS)
      $display("ERROR at clock %0d sample %0d: %s", clock_count, sample_index, msg);
  endfunction

  function automatic int clamp_code(input int code);
    return code < int'(CFG.gain_min) ? int'(CFG.gain_min) :
        code > int'(CFG.gain_max) ? int'(CFG.gain_max) : code;
  endfunction

  // Compare every output with the model, and check the rules the specification states
  // independently of it (hold, enable, loads, limits, step sizes, the RSSI's definition).
  int model_out = 0;  // the model's outputs of the clock presented
  int model_ext = 0;

  function automatic void compare();
    int out = agcm_top_out(0);
    int ext = agcm_top_out_ext(0);
    int ext_rssi = agcm_ctrl_rssi(0);
    bit loaded = load_hist[0];
    model_out = out;
    model_ext = ext;
    n_clock_checks++;
    if (gain !== out[5:0] || gain_upd !== out[6] || settled !== out[7] || level !== out[18:8] ||
        level_valid !== out[19] || at_min !== out[20] || at_max !== out[21] || clip !== out[22] ||
        overrun !== out[23] || int'(rssi) != ext_rssi || rssi_valid !== ext[13] ||
        load_clamp !== ext[14] || hold_tmo !== ext[15])
      fail($sformatf(
           "gain %0d upd %b settled %b level %0d lv %b rssi %0d rv %b min %b max %b clip %b ovr %b lcl %b tmo %b, model %0d %b %b %0d %b %0d %b %b %b %b %b %b %b",
           gain,
           gain_upd,
           settled,
           level,
           level_valid,
           rssi,
           rssi_valid,
           at_min,
           at_max,
           clip,
           overrun,
           load_clamp,
           hold_tmo,
           out[5:0],
           out[6],
           out[7],
           out[18:8],
           out[19],
           ext_rssi,
           ext[13],
           out[20],
           out[21],
           out[22],
           out[23],
           ext[14],
           ext[15]
           ));
    if (rst_n && reset_left == 0) begin
      if (loaded) begin
        // T8: a load sets the clamped code in the next clock, lowers settled_o, flags a clamp
        int expect_gain = clamp_code(load_code_prev);
        if (int'(gain) != expect_gain)
          fail($sformatf(
               "T8: gain_o %0d after a load of %0d, expected %0d", gain, load_code_prev, expect_gain
               ));
        if (gain_upd !== (expect_gain != gain_before_load))
          fail($sformatf(
               "T8: gain_upd_o %b after a load from %0d to %0d",
               gain_upd,
               gain_before_load,
               expect_gain
               ));
        if (settled) fail("T8: settled_o high after a load");
        if (expect_gain != load_code_prev && !load_clamp)
          fail("T8: clamped load, load_clamp_o low");
        if (at_min !== (int'(gain) == int'(CFG.gain_min)) ||
            at_max !== (int'(gain) == int'(CFG.gain_max)))
          fail("T8: at_min_o / at_max_o after a load");
        if (expect_gain != gain_before_load) n_load_changes++;
        if (expect_gain != load_code_prev) n_clamped_loads++;
        last_restart_sample = sample_index;
        up_pending = 1'b0;
      end else if (int'(gain) != gain_prev) begin
        // a change by the loop: decided and committed with hold off and enable high
        int delta = int'(gain) - gain_prev;
        if (heff_hist[0] || heff_hist[1])
          fail("T5: gain_o changed by the loop across an edge with the hold high");
        if (!en_hist[0] || !en_hist[1] || !en_hist[2])
          fail("gain_o changed by the loop with enable_i low in the decision or commit clock");
        if (load_hist[1] || load_hist[2]) fail("T8: a change by the loop right after a load");
        if (delta > int'(MAX_LOOP_STEP) || -delta > int'(MAX_LOOP_STEP))
          fail($sformatf("gain step of %0d codes", delta));
        if (!gain_upd) fail("gain_o changed without gain_upd_o");
        change_sample.push_back(sample_index);
        change_delta.push_back(delta);
        last_restart_sample = sample_index;
        up_pending = delta > 0;
      end else if (gain_upd) begin
        fail("gain_upd_o with no change of gain_o");
      end
      // T8: events reaching the controller in a load clock or the two after are discarded
      if (level_valid && (load_hist[0] || load_hist[1] || load_hist[2]))
        fail("T8: level_valid_o from an event discarded by a load");
      // T6: the sticky flag rises exactly in the clock after a release
      if (CFG.hold_max != 0 && hold_tmo !== tmo_expect)
        fail($sformatf("T6: hold_tmo_o %b, expected %b", hold_tmo, tmo_expect));
    end
    if (int'(gain) < int'(CFG.gain_min) || int'(gain) > int'(CFG.gain_max))
      fail("gain_o outside its limits");
    gain_prev = int'(gain);
    if (rssi_valid !== level_valid) fail("rssi_valid_o differs from level_valid_o");
    if (level_valid) begin
      int meas_err = int'(level) - target_knob;
      int expect_rssi = int'(level) - (int'(gain) * int'(CFG.db_per_code) + CFG.rssi_offset);
      n_rssi++;
      if (int'(rssi) != expect_rssi)
        fail($sformatf(
             "T7: rssi_o %0d, level %0d at code %0d gives %0d", rssi, level, gain, expect_rssi));
      window_end_sample.push_back(sample_index);
      if (check_overshoot && up_pending && sample_index - int'(WINDOW) + 1 >= step_sample) begin
        n_up_checked++;
        if (meas_err > worst_after_up) worst_after_up = meas_err;
        if (meas_err > int'(CFG.dead_band))
          fail($sformatf(
               "T2: window after a change up measures %0d/16 dB above the target", meas_err));
      end
      up_pending = 1'b0;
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
    bit heff;
    bit load_now;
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
      en_prev = 1'b0;
      gate_seen = 1'b0;  // reset clears the meter's gate-lost flag
      hold_count = 0;
      hold_released = 1'b0;
      tmo_expect = 1'b0;
      heff_hist = '{default: 1'b0};
      en_hist = '{default: 1'b0};
      load_hist = '{default: 1'b0};
      up_pending = 1'b0;
      last_restart_sample = -1_000_000;  // reset clears the blanking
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
      if (zero_input) packed_smp = 0;
      begin
        int value_i = int'($signed(packed_smp[11:0]));
        int value_q = int'($signed(packed_smp[23:12]));
        smp_energy[(sample_index+1)%4096] = longint'(value_i * value_i + value_q * value_q);
        smp_full[(sample_index+1)%4096] = value_i == -2048 || value_i == 2047 ||
            value_q == -2048 || value_q == 2047;
      end
    end else begin
      since_strobe++;
      packed_smp = int'(clock_count * 64'h9E37_79B9);  // data without a strobe is ignored
    end
    load_now = load_clocks != 0;
    if (load_now) begin
      load_clocks--;
      n_loads++;
      gain_before_load = int'(gain);
      load_code_prev   = load_code;
    end
    smp_valid = strobe;
    smp_i = packed_smp[11:0];
    smp_q = packed_smp[23:12];
    enable = en_knob;
    hold = hold_knob;
    target = LVL_W'(target_knob);
    load = load_now;
    load_gain = load_now ? GAIN_W'(load_code) : GAIN_W'(clock_count);  // ignored without load
    if (hold_knob) n_hold_clocks++;
    // The effective hold of this clock (section "Interface", "Hold and its timeout"): the
    // M-th accepted sample under hold_i releases it at the end of its frame cycle 0.
    heff = hold_knob && !hold_released;
    release_now = 1'b0;
    if (!hold_knob) begin
      hold_count = 0;
      hold_released = 1'b0;
    end else if (CFG.hold_max != 0 && cycle0 && !hold_released) begin
      hold_count++;
      if (hold_count == CFG.hold_max) begin
        hold_released = 1'b1;
        release_now   = 1'b1;
        n_releases++;
        release_sample = sample_index;
      end
    end
    tmo_expect = (tmo_expect && !(en_knob && !en_prev)) || release_now;
    // Frame of an accepted sample: from the clock after the previous one's cycle 0 to its own.
    gate_seen  = gate_seen || !en_knob || heff;
    if (cycle0) begin
      if (gate_seen) last_gated = sample_index;
      gate_seen = 1'b0;
    end
    heff_hist = '{heff, heff_hist[0], heff_hist[1]};
    en_hist = '{en_knob, en_hist[0], en_hist[1]};
    load_hist = '{load_now, load_hist[0], load_hist[1]};
    en_prev = en_knob;
    decision = agcm_top_step(
        0,
        int'(strobe),
        int'(smp_i),
        int'(smp_q),
        int'(en_knob),
        int'(hold_knob),
        target_knob,
        int'(load_now),
        load_code
    );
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
      // every decided window starts after the last restart's blanking
      if (decision != AGCM_DEC_CLIP &&
          sample_index - int'(WINDOW) - int'(BLANK) < last_restart_sample)
        fail($sformatf(
             "window ending at sample %0d overlaps the blanking after sample %0d",
             sample_index,
             last_restart_sample
             ));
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

  function automatic void forget_changes();
    change_sample.delete();
    change_delta.delete();
    inband_sample.delete();
    window_end_sample.delete();
  endfunction

  // Reset the block and the model, start the stage at gain_init and level_db, raise enable.
  task automatic start(input int unsigned seed, input real level_db);
    agcm_chan_init(seed, GAIN_ERR, int'(CFG.gain_init), level_db, SNR_DB);
    if (agcm_chan_signal(signal_kind) == 0) fail("the stage's model refuses the signal");
    agcm_chan_transients(transient_period, transient_offset_db);
    applied_code = int'(CFG.gain_init);
    forget_changes();
    en_knob = 1'b0;
    hold_knob = 1'b0;
    reset_request = 3;
    clocks(4);
    clocks(2);
    en_knob = 1'b1;
    clocks(2);
  endtask

  // Wait until settled_o has been high with no gain change for quiet samples; the samples it
  // took, or -1 after limit samples.
  task automatic wait_settled(input int limit, input int quiet, output int took);
    int begin_at = sample_index;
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
  // after a step up).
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

  function automatic string changes_text(input int first, input int origin);
    string text = "";
    for (int idx = first; idx < change_delta.size(); idx++)
    text = {text, $sformatf(" %0d@%0d", change_delta[idx], change_sample[idx] - origin)};
    return text;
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

  // Seed of a case on the signal of this run: the tone keeps the plain name.
  function automatic int unsigned case_seed(input string name);
    if (signal_kind == AGCM_SIG_TONE) return agcm_seed(name);
    return agcm_seed({name, "/", signal_name});
  endfunction

  // ---------------------------------------------------------------- tests
  // T1, T2: steps of +-3, +-10, +-20, +-40 dB from a settled loop (the 40 dB ones between
  // 30 and 70 dB of input level, the rise clipping the ADC). Section "Settling bound": a step
  // leaving the true error within +-(D + H - e) changes nothing, one beyond +-(D + H + e)
  // forces a change, and settled_o must rise within 6 windows of the step (and within the
  // bound of the table); in between, the 6 windows count from the window that decides the
  // first change, if one comes. After a change the final true error is within +-(D + e);
  // with none the loop stays settled, measured within +-(D + H), true within +-(D + H + e).
  // After every change up the next window measures at most +D.
  int settle_worst[2][4] = '{default: '{default: 0}};

  task automatic test_settle();
    read_names("agc_loop_settle.txt");
    check_overshoot = 1'b1;
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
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
      int bound_t;
      int settle_at;
      int settle_t;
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
      bound_t = rise ? int'(T_UP[row]) : int'(T_DOWN[row]);
      start(seed, level0);
      step_sample = 0;
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) begin
        fail($sformatf("%s: no settling at %.2f dB before the step", name, level0));
        continue;
      end
      count_reversals(0, reversals, down_after_decay);
      if (down_after_decay)
        fail($sformatf("%s: T2: step down after a step up before the step", name));
      // the step at a seeded position of the window in progress
      samples(int'((seed >> 8) % WINDOW));
      first_change = change_delta.size();
      set_level(level1);
      samples(1);
      watch_outputs();
      step_err = true_error_db();
      forced   = step_err > HELD_ERR_DB || step_err < -HELD_ERR_DB;
      samples(int'(T_TARGET) + 20 * int'(WINDOW) - 1);
      n_changes = change_delta.size() - first_change;
      t_from = step_sample;
      if (n_changes != 0 && !forced) begin
        // the window that decided the first change; run on until 6 windows from it have passed
        t_from = change_sample[first_change] - int'(WINDOW) + 1;
        while (sample_index < t_from + int'(T_TARGET) + 4 * int'(WINDOW)) samples(64);
        n_changes = change_delta.size() - first_change;
      end
      settle_at = -1;
      foreach (inband_sample[k]) begin
        int win_start = inband_sample[k] - int'(WINDOW) + 1;
        bit after_changes = n_changes == 0 || inband_sample[k] > change_sample[$];
        if (settle_at < 0 && win_start >= step_sample && after_changes)
          settle_at = inband_sample[k];
      end
      settle_t = settle_at < 0 ? -1 : settle_at - t_from + 1;
      count_reversals(first_change, reversals, down_after_decay);
      final_err = true_error_db();
      if (forced) forced_text = "forced";
      else forced_text = "not forced";
      if (t_from == step_sample) from_text = "step";
      else from_text = "deciding window";
      $display(
          "settle %s: S %s%0d dB (%.2f -> %.2f), true error after the step %.2f dB (%s), %0d changes (%s), settled_o after %0d samples (%.2f windows; target %0d, bound %0d from the %s), final true error %.2f dB (limit %.2f), worst measured error %0d/16 dB, reversals %0d",
          name, rise ? "+" : "-", size, level0, level1, step_err, forced_text, n_changes,
          changes_text(first_change, t_from), settle_t, real'(settle_t) / real'(WINDOW), T_TARGET,
          bound_t, from_text, final_err, n_changes == 0 ? HELD_ERR_DB : FINAL_ERR_DB,
          meas_err_worst, reversals);
      if (n_changes != 0 && settle_t > settle_worst[rise][row]) settle_worst[rise][row] = settle_t;
      if (forced && n_changes == 0)
        fail($sformatf("%s: T1: no change after a step to %.2f dB of true error", name, step_err));
      if (n_changes != 0 && step_err <= HELD_ERR_DB - 2.0 * SPEC_E_DB &&
          step_err >= -(HELD_ERR_DB - 2.0 * SPEC_E_DB))
        fail($sformatf("%s: T1: change after a step to %.2f dB of true error", name, step_err));
      if (n_changes != 0 && (settle_at < 0 || settle_t > int'(T_TARGET)))
        fail($sformatf("%s: T1: not settled within %0d samples", name, T_TARGET));
      else if (n_changes != 0 && forced && settle_t > bound_t)
        fail($sformatf(
             "%s: settled after %0d samples, beyond the specification's bound %0d",
             name,
             settle_t,
             bound_t
             ));
      if (!settled) fail($sformatf("%s: settled_o low at the end", name));
      if (n_changes == 0) begin
        if (settled_dropped) fail($sformatf("%s: T1: settled_o fell with no change", name));
        if (meas_err_worst > int'(CFG.dead_band + CFG.hyst))
          fail($sformatf("%s: T1: measured error %0d/16 dB with no change", name, meas_err_worst));
        if (final_err > HELD_ERR_DB || final_err < -HELD_ERR_DB)
          fail($sformatf("%s: T1: final true error %.2f dB with no change", name, final_err));
      end else if (final_err > FINAL_ERR_DB || final_err < -FINAL_ERR_DB)
        fail($sformatf("%s: T1: final true error %.2f dB", name, final_err));
      if (down_after_decay) fail($sformatf("%s: T2: step down after a step up", name));
      forget_changes();
    end
    foreach (STEP_DB[k])
      $display(
          "settle: S %0d dB: longest settling after a change %0d samples rising (bound %0d), %0d falling (bound %0d); target %0d",
          STEP_DB[k],
          settle_worst[1][k],
          T_UP[k],
          settle_worst[0][k],
          T_DOWN[k],
          T_TARGET
      );
    $display("settle: %0d windows after a change up measured, highest %0d/16 dB (limit +%0d)",
             n_up_checked, worst_after_up, CFG.dead_band);
    if (n_up_checked == 0) fail("T2: no window after a change up");
    check_overshoot = 1'b0;
  endtask

  // T3: 10^6 accepted samples inside the dead band at a settled gain, no change.
  task automatic test_steady();
    real offsets[3];
    offsets = '{-(DEAD_BAND_DB - meas_err_db), 0.0, DEAD_BAND_DB - meas_err_db};
    read_names("agc_loop_steady.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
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
          "steady %s: true error %.2f dB at code %0d, %0d accepted samples, %0d gain changes, level_o %0d .. %0d (target %0d, band +-%0d, settled +-%0d)",
          name, true_error_db(), gain, sample_index - count_from,
          change_delta.size() - first_change, lvl_min, lvl_max, TARGET, CFG.dead_band,
          CFG.dead_band + CFG.hyst);
      if (change_delta.size() != first_change)
        fail($sformatf("%s: T3: gain changed inside the dead band", name));
      if (!settled) fail($sformatf("%s: T3: settled_o low", name));
      forget_changes();
    end
  endtask

  // T2, T4: constant input from 0 to 100 dB in 0.5 dB steps, from reset each: after 6 windows
  // no change over 100 windows, at most one reversal, no step down after a step up, and every
  // window after a change up at most +D.
  task automatic test_nocycle();
    int worst_reversals = 0;
    int n_late = 0;
    int n_at_min = 0;
    int n_at_max = 0;
    int n_settled = 0;
    int last_change_worst = 0;
    int first_step = 0;
    int last_step = 200;
    int stride = 1;
    int n_levels = 0;
    read_names("agc_loop_nocycle.txt");
    check_overshoot = 1'b1;
    // +nocycle_from and +nocycle_to pick a part of the sweep (steps of 0.5 dB)
    if (!$value$plusargs("nocycle_from=%d", first_step)) first_step = 0;
    if (!$value$plusargs("nocycle_to=%d", last_step)) last_step = 200;
    if (!$value$plusargs("nocycle_stride=%d", stride)) stride = 1;
    if (stride < 1) stride = 1;
    if (first_step < 0 || last_step > 200 || first_step > last_step)
      fail($sformatf("nocycle: steps %0d .. %0d outside 0 .. 200 or empty", first_step, last_step));
    for (int step_idx = first_step; step_idx <= last_step; step_idx += stride) begin
      real level_db = 0.5 * step_idx;
      string name = $sformatf("%s-%0d", case_names[0], step_idx);
      int reversals;
      bit down_after_decay;
      int late;
      int start_sample;
      start(case_seed(name), level_db);
      n_levels++;
      start_sample = sample_index;
      step_sample  = sample_index + 1;
      samples(int'(T_TARGET));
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
        $display("nocycle %.1f dB: changes (codes@sample since start):%s", level_db, changes_text(
                 0, start_sample));
        fail($sformatf(
             "T4: input %.1f dB: %0d changes after 6 windows, %0d reversals, down after up %b",
             level_db,
             late,
             reversals,
             down_after_decay
             ));
      end
      forget_changes();
    end
    $display(
        "nocycle: %0d input levels %.1f .. %.1f dB; changes over 100 windows after 6 windows: %0d levels; worst reversals %0d; latest last change %0d samples after the start (6 windows: %0d); ended settled %0d, at_min %0d, at_max %0d; %0d windows after a change up, highest %0d/16 dB (limit +%0d)",
        n_levels, 0.5 * first_step, 0.5 * last_step, n_late, worst_reversals, last_change_worst,
        T_TARGET, n_settled, n_at_min, n_at_max, n_up_checked, worst_after_up, CFG.dead_band);
    check_overshoot = 1'b0;
  endtask

  // T5: hold pulses of 1 .. 20,000 samples at random phase during steps and clipping, some
  // with a load inside them (the one way the gain may move under hold).
  task automatic test_hold();
    int unsigned loads_in_hold = 0;
    read_names("agc_loop_hold.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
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
          longint unsigned hold_clocks = longint'(len) * PACE + case_rng.below(PACE);
          if (case_rng.one_in(4) && hold_clocks > 40) begin
            longint unsigned lead_clocks = case_rng.below(int'(hold_clocks) - 20);
            clocks(lead_clocks);
            load_code   = case_rng.range(0, 63);
            load_clocks = 1;
            loads_in_hold++;
            clocks(hold_clocks - lead_clocks);
          end else begin
            clocks(hold_clocks);
          end
          frozen_changes += change_delta.size() - changes_before;
        end
        hold_knob = 1'b0;
        if (kind == 1) begin
          clocks(case_rng.range(0, 300 * int'(PACE)));
          set_level(base);
        end
      end
      set_level(50.0);
      samples(int'(T_TARGET));
      wait_settled(60_000, 3 * int'(WINDOW), took);
      $display(
          "hold %s: %0d hold pulses, %0d loop changes in all, %0d while held (must be 0), %0d loads in holds so far, settled again after %0d samples, final true error %.2f dB",
          name, n_pulses, change_delta.size(), frozen_changes, loads_in_hold, took,
          true_error_db());
      if (frozen_changes != 0) fail($sformatf("%s: T5: loop changes under hold", name));
      if (took < 0 || true_error_db() > HELD_ERR_DB || true_error_db() < -HELD_ERR_DB)
        fail($sformatf("%s: no settling after the hold pulses", name));
      forget_changes();
    end
    if (loads_in_hold == 0) fail("no load under hold");
  endtask

  // T6: with hold_max = M, holds of M - 1, M, M + 1 and more samples, back-to-back rises,
  // level steps under hold: the release comes exactly with the M-th sample under hold_i
  // (hold_tmo_o follows, checked in every clock), the loop acts again after it, the first
  // window after it ends with the N-th sample after the M-th, and the next rise holds again.
  task automatic test_hold_timeout();
    int unsigned n_holds = 0;
    int unsigned n_short = 0;
    int unsigned n_acted = 0;
    int unsigned n_window_checked = 0;
    int unsigned n_rehold = 0;
    if (CFG.hold_max == 0) begin
      fail("hold_timeout needs a configuration with hold_max > 0");
      return;
    end
    read_names("agc_loop_hold_timeout.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      int took;
      start(seed, 50.0);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) fail($sformatf("%s: no settling", name));
      for (int event_idx = 0; event_idx < 30; event_idx++) begin
        int len_kind = int'(case_rng.below(6));
        int len;
        int releases_before = int'(n_releases);
        int changes_before = change_delta.size();
        int hold_start;
        case (len_kind)
          0: len = int'(CFG.hold_max) - 1;
          1: len = int'(CFG.hold_max);
          2: len = int'(CFG.hold_max) + 1;
          3: len = int'(CFG.hold_max) + int'(WINDOW) + int'(case_rng.below(2 * WINDOW));
          4: len = 1 + int'(case_rng.below(CFG.hold_max));
          default: len = 2 * int'(CFG.hold_max) + int'(case_rng.below(4 * WINDOW));
        endcase
        if (case_rng.one_in(8)) begin  // the sticky flag starts over at an enable edge
          en_knob = 1'b0;
          clocks(case_rng.range(1, 30));
          en_knob = 1'b1;
        end
        clocks(case_rng.range(0, 3000 * int'(PACE)));
        hold_knob  = 1'b1;
        hold_start = sample_index;
        n_holds++;
        // a level step under hold gives the loop work once the hold is released
        if (case_rng.one_in(2)) set_level(45.0 + 10.0 * case_rng.unit_real());
        samples(len);
        clocks(case_rng.below(PACE));
        // (a change by the loop under the effective hold fails in compare(), clock by clock)
        if (len < int'(CFG.hold_max) && int'(n_releases) != releases_before)
          fail($sformatf("%s: T6: release after %0d samples under hold", name, len));
        if (len >= int'(CFG.hold_max) && int'(n_releases) != releases_before + 1)
          fail($sformatf("%s: T6: %0d samples under hold, no release", name, len));
        if (len < int'(CFG.hold_max)) n_short++;
        if (int'(n_releases) != releases_before && change_delta.size() != changes_before) n_acted++;
        // the first window after a release ends with the N-th sample after the M-th
        if (int'(n_releases) != releases_before && len >= int'(CFG.hold_max) + int'(WINDOW)) begin
          int first_end = -1;
          foreach (window_end_sample[k])
          if (window_end_sample[k] > release_sample && first_end < 0)
            first_end = window_end_sample[k];
          n_window_checked++;
          if (first_end != release_sample + int'(WINDOW))
            fail($sformatf(
                 "%s: T6: first decided window after the release at sample %0d ends at %0d, expected %0d",
                 name,
                 release_sample,
                 first_end,
                 release_sample + int'(WINDOW)
                 ));
        end
        // a new rise right after the fall holds again, for at most M samples
        if (case_rng.one_in(3)) begin
          int changes_rehold;
          hold_knob = 1'b0;
          clocks(1);
          hold_knob = 1'b1;
          changes_rehold = change_delta.size();
          n_rehold++;
          samples(int'(CFG.hold_max) - 1);
          if (change_delta.size() != changes_rehold)
            fail($sformatf("%s: T6: loop change under the hold after a new rise", name));
        end
        hold_knob = 1'b0;
      end
      $display(
          "hold_timeout %s: %0d holds so far, %0d releases (hold_max %0d), %0d shorter, %0d releases followed by loop changes, %0d first windows timed, %0d new rises",
          name, n_holds, n_releases, CFG.hold_max, n_short, n_acted, n_window_checked, n_rehold);
      forget_changes();
    end
    if (n_releases == 0 || n_acted == 0 || n_window_checked == 0 || n_rehold == 0)
      fail("T6: releases, their effect, the first window or new rises not met");
  endtask

  // T7: rssi_o against the window's true input level over 0 .. 100 dB: closed loop at every
  // level and loads to random codes; every window without clipped samples and with E >= N
  // within 0.17 dB + the stage's gain error at the code of the true level, the mean power
  // of the window's ADC samples (summed here from the samples) less the stage's true gain.
  // Against the level set at the stage's input the bench prints the error as well.
  task automatic test_rssi();
    int unsigned n_checked = 0;
    int unsigned n_clipped = 0;
    int unsigned n_small = 0;
    int unsigned n_bad = 0;
    real worst_excess = -100.0;
    real worst_err = 0.0;
    real worst_err_level = 0.0;
    int worst_err_code = 0;
    real worst_set_err = 0.0;  // against the level set, for every window checked
    real worst_set_adc = 0.0;
    real worst_set_err_20 = 0.0;  // the same for windows of an ADC power of 20 dB or more
    read_names("agc_loop_rssi.txt");
    for (int step_idx = 0; step_idx <= 100; step_idx++) begin
      string name = $sformatf("%s-%0d", case_names[0], step_idx);
      int unsigned seed = case_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      real level_db = real'(step_idx) + 0.9 * case_rng.unit_real();
      start(seed, level_db);
      for (int phase = 0; phase < 16; phase++) begin
        if (phase >= 6 && phase % 2 == 0) begin
          load_code   = case_rng.range(0, 63);
          load_clocks = 1;
        end
        for (int k = 0; k < int'(WINDOW + BLANK) * int'(PACE); k++) begin
          @(negedge clk);
          tick();
          if (rssi_valid) begin
            int code = int'(gain);
            real gain_err = agcm_chan_gain_db(code) - real'(code - 32);
            real bound = CONV_ERR_DB + (gain_err < 0.0 ? -gain_err : gain_err);
            longint energy = 0;
            bit clipped = 1'b0;
            for (int smp = sample_index - int'(WINDOW) + 1; smp <= sample_index; smp++) begin
              energy += smp_energy[smp%4096];
              clipped |= smp_full[smp%4096];
            end
            if (clipped !== model_ext[17]) fail("T7: the bench and the model disagree on clipping");
            if (clipped) n_clipped++;
            else if (energy < longint'(WINDOW)) n_small++;
            else begin
              real adc_db = 10.0 * $log10(real'(energy) / real'(WINDOW));
              real true_db = adc_db - agcm_chan_gain_db(code);
              real err = real'(rssi) / 16.0 - true_db;
              real abs_err = err < 0.0 ? -err : err;
              real set_err = real'(rssi) / 16.0 - level_db;
              if (set_err < 0.0) set_err = -set_err;
              n_checked++;
              if (abs_err - bound > worst_excess) worst_excess = abs_err - bound;
              if (abs_err > worst_err) begin
                worst_err = abs_err;
                worst_err_level = level_db;
                worst_err_code = code;
              end
              if (set_err > worst_set_err) begin
                worst_set_err = set_err;
                worst_set_adc = adc_db;
              end
              if (adc_db >= 20.0 && set_err > worst_set_err_20) worst_set_err_20 = set_err;
              if (abs_err > bound) begin
                n_bad++;
                fail($sformatf(
                     "T7: input %.2f dB at code %0d (level_o %0d, window at the ADC %.2f dB): rssi_o %.3f dB, true %.3f, error %.3f beyond %.3f",
                     level_db,
                     code,
                     level,
                     adc_db,
                     real'(rssi) / 16.0,
                     true_db,
                     err,
                     bound
                     ));
              end
            end
          end
        end
      end
      forget_changes();
    end
    $display(
        "rssi: %0d windows checked over input levels 0 .. 100 dB, %0d beyond the bound, worst error %.3f dB (input %.2f dB, code %0d), worst margin %.3f dB; %0d windows with clipped samples and %0d with E < N not checked",
        n_checked, n_bad, worst_err, worst_err_level, worst_err_code, -worst_excess, n_clipped,
        n_small);
    $display(
        "rssi: against the level set at the stage's input (window fluctuation, ADC rounding and gain error included): worst %.3f dB (window at %.1f dB at the ADC), %.3f dB for windows of 20 dB or more at the ADC",
        worst_set_err, worst_set_adc, worst_set_err_20);
    if (n_checked < 1000) fail("T7: too few windows checked");
  endtask

  // T8: loads with the loop enabled and disabled, under hold, in every clock of a sample's
  // frame, codes inside and (with narrowed limits) outside [gain_min, gain_max]; checked in
  // every clock (compare) and here: the window after a load ends blank_len + N samples later.
  task automatic test_load();
    int unsigned n_timed = 0;
    int unsigned n_manual = 0;
    int unsigned phase_seen[16] = '{default: 0};
    read_names("agc_loop_load.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      int took;
      start(seed, 35.0 + 30.0 * case_rng.unit_real());
      for (int event_idx = 0; event_idx < 60; event_idx++) begin
        int mode = int'(case_rng.below(
            4
        ));  // 0 enabled, 1 disabled (manual), 2 under hold, 3 burst
        int load_sample;
        int phase;
        if (mode == 1) begin
          en_knob = 1'b0;
          n_manual++;
        end
        if (mode == 2) hold_knob = 1'b1;
        clocks(case_rng.range(1, 3000 * int'(PACE)));
        phase = int'(since_strobe) % int'(PACE);
        phase_seen[phase]++;
        load_code   = case_rng.one_in(4) ? (case_rng.one_in(2) ? 0 : 63) : case_rng.range(0, 63);
        load_clocks = mode == 3 ? case_rng.range(1, 3) : 1;
        clocks(1);
        load_sample = sample_index;
        if (mode == 1) begin
          int gain_loaded;
          clocks(3);
          gain_loaded = int'(gain);
          samples(case_rng.range(1, 3 * int'(WINDOW)));
          if (int'(gain) != gain_loaded) fail("T8: gain moved in manual mode after a load");
          if (settled) fail("T8: settled_o high in manual mode");
          en_knob = 1'b1;
        end else if (mode == 0) begin
          // the next window end: blank_len + N samples after the load's own sample
          int first_end = -1;
          int changes_before = change_delta.size();
          while (load_clocks != 0) clocks(1);
          while (sample_index < load_sample + int'(BLANK + WINDOW) + 2) begin
            @(negedge clk);
            tick();
            if (level_valid && first_end < 0) first_end = sample_index;
          end
          // a clip step inside the window restarts it: nothing to time then
          if (change_delta.size() == changes_before || (first_end >= 0 &&
                                                        change_sample[changes_before] >= first_end))
          begin
            n_timed++;
            if (first_end != load_sample + int'(BLANK + WINDOW))
              fail($sformatf(
                   "T8: first window after the load at sample %0d ended at %0d, expected %0d",
                   load_sample,
                   first_end,
                   load_sample + int'(BLANK + WINDOW)
                   ));
          end
        end else begin
          samples(case_rng.range(1, 2 * int'(WINDOW)));
          hold_knob = 1'b0;
        end
      end
      wait_settled(80_000, 3 * int'(WINDOW), took);
      $display(
          "load %s: %0d loads so far (%0d changed the gain, %0d clamped), %0d in manual mode, %0d windows timed after a load; settled %0d samples after the last, true error %.2f dB",
          name, n_loads, n_load_changes, n_clamped_loads, n_manual, n_timed, took, true_error_db());
      if (took < 0) fail($sformatf("%s: no settling after the loads", name));
      forget_changes();
    end
    for (int phase = 0; phase < int'(PACE); phase++)
      if (phase_seen[phase] == 0) fail($sformatf("T8: no load in frame phase %0d", phase));
    if (n_manual == 0 || n_timed == 0) fail("T8: manual mode or timed windows not met");
    if ((CFG.gain_min != 0 || CFG.gain_max != 63) && n_clamped_loads == 0)
      fail("T8: no clamped load");
  endtask

  // Section "Control law", "Transients": mains impulses (volley_sync's class, 1 .. 8 samples
  // at 20 .. 50 dB over the signal's power, clipped by the ADC) one every 2,048 samples on a
  // loop settled at the target, at most one per window: each adds at most 2.19 dB to its
  // window and at most 8 clipped samples (clip_max 8 lets them pass), so the gain never moves.
  task automatic test_impulses();
    longint n_impulses = 0;
    read_names("agc_loop_impulses.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      int took;
      int first_change;
      int lvl_max = -1;
      int count_from;
      longint impulses_before;
      start(seed, TARGET_DB);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) begin
        fail($sformatf("%s: no settling", name));
        continue;
      end
      set_level(TARGET_DB - agcm_chan_gain_db(int'(gain)));
      samples(2 * int'(WINDOW));
      agcm_chan_transient_classes(AGCM_TR_IMPULSE);
      agcm_chan_transients(2048, 0.0);
      impulses_before = agcm_chan_count(AGCM_COUNT_IMPULSES);
      first_change = change_delta.size();
      count_from = sample_index;
      while (sample_index < count_from + 200 * int'(WINDOW)) begin
        @(negedge clk);
        tick();
        if (level_valid && int'(level) > lvl_max) lvl_max = int'(level);
      end
      agcm_chan_transients(0, 0.0);
      n_impulses += agcm_chan_count(AGCM_COUNT_IMPULSES) - impulses_before;
      $display(
          "impulses %s: %0d impulses over 200 windows, clip_o %b, %0d gain changes, highest level_o %0d (target %0d, settled band +%0d)",
          name, agcm_chan_count(AGCM_COUNT_IMPULSES) - impulses_before, clip,
          change_delta.size() - first_change, lvl_max, TARGET, CFG.dead_band + CFG.hyst);
      if (change_delta.size() != first_change)
        fail($sformatf("%s: the gain moved on mains impulses", name));
      if (!clip) fail($sformatf("%s: no impulse clipped", name));
      forget_changes();
    end
    if (n_impulses < 100) fail("too few impulses");
  endtask

  // Clipping bursts: +30 dB for 300 samples on a settled loop; the step down comes with the
  // (clip_max + 1)-th full-scale sample of the window, at least two follow in the burst (the
  // power stays above the full-scale tone's after one step), and the loop recovers.
  task automatic test_clip();
    read_names("agc_loop_clip.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      int took;
      int first_change;
      int burst_start;
      int first_down;
      int expect_down = -1;
      int n_clip_steps;
      int full_scale_count = 0;
      real final_err;
      start(seed, 50.0 + (real'(seed % 401) - 200.0) / 100.0);
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) begin
        fail($sformatf("%s: no settling", name));
        continue;
      end
      first_change = change_delta.size();
      set_level(agcm_chan_true_db() - agcm_chan_now_db() + 30.0);
      // Full-scale samples of the window in progress (none before the burst: 50 dB is far
      // below clipping), counted again from 0 after its end; the strobe driven in a clock is
      // sample sample_index + 1, and a window's end shows (cycle 7) before the next strobe.
      burst_start = -1;
      do begin
        @(negedge clk);
        tick();
        if (level_valid) full_scale_count = 0;
        if (burst_start < 0 && smp_valid && !level_pending) burst_start = step_sample;
        if (burst_start >= 0 && smp_valid && expect_down < 0 &&
            (smp_i == -2048 || smp_i == 2047 || smp_q == -2048 || smp_q == 2047)) begin
          full_scale_count++;
          if (full_scale_count == int'(CFG.clip_max) + 1) expect_down = sample_index + 1;
        end
      end while (!(burst_start >= 0 && smp_valid && sample_index + 1 == burst_start + 299));
      set_level(agcm_chan_true_db() - agcm_chan_now_db() - 30.0);
      samples(1);
      n_clip_steps = change_delta.size() - first_change;
      first_down   = n_clip_steps > 0 ? change_sample[first_change] : -1;
      wait_settled(int'(T_TARGET) + 4 * int'(WINDOW), 3 * int'(WINDOW), took);
      final_err = true_error_db();
      $display(
          "clip %s: first step down on burst sample %0d (the %0d-th full-scale sample: burst sample %0d), %0d steps down in the burst, settled %0d samples after it, final true error %.2f dB",
          name, first_down - burst_start + 1, CFG.clip_max + 1, expect_down - burst_start + 1,
          n_clip_steps, took, final_err);
      if (first_down < 0 || first_down != expect_down)
        fail($sformatf(
             "%s: first step down on sample %0d, expected %0d", name, first_down, expect_down));
      if (n_clip_steps < 2)
        fail($sformatf("%s: only %0d steps down in the burst", name, n_clip_steps));
      if (took < 0 || final_err > FINAL_ERR_DB || final_err < -FINAL_ERR_DB)
        fail($sformatf("%s: no recovery after the burst", name));
      forget_changes();
    end
  endtask

  // Slow fades of 20 dB over 200,000 samples: the loop follows within D + H + e and the drift
  // of two windows; on a falling fade it never steps down; it settles after the fade ends.
  task automatic test_fade();
    read_names("agc_loop_fade.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      bit rise = name_starts(name, "fade-up");
      int took;
      int first_change;
      int n_down = 0;
      int n_up = 0;
      real worst = 0.0;
      real start_db = rise ? 40.0 : 60.0;
      real err_bound = DEAD_BAND_DB + HYST_DB + meas_err_db + 2.0 * 0.1 * real'(WINDOW + BLANK) /
          1000.0;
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
      wait_settled(int'(T_TARGET) + 4 * int'(WINDOW), 3 * int'(WINDOW), took);
      $display(
          "fade %s: 20 dB %s over 200,000 samples, %0d steps up, %0d down, worst true error %.2f dB (bound %.2f), settled %0d samples after the fade, final %.2f dB",
          name, rise ? "up" : "down", n_up, n_down, worst, err_bound, took, true_error_db());
      if (!rise && n_down != 0) fail($sformatf("%s: step down on a falling fade", name));
      if (worst > err_bound) fail($sformatf("%s: true error %.2f dB during the fade", name, worst));
      if (took < 0 || true_error_db() > HELD_ERR_DB || true_error_db() < -HELD_ERR_DB)
        fail($sformatf("%s: not settled after the fade", name));
      forget_changes();
    end
  endtask

  // An enable pulse inside the frame of a window's last sample: enable high in its frame
  // cycle 0 (the sample counts), low in cycles 1 .. 4 with a new target, the edge in cycle 5,
  // so that the window is decided in the clock after the edge against the new target (section
  // "Control law": allowed = enable_i && en_q), with a proportional step in the acquisition
  // window the edge opens. Four edges, 10 dB up and back; the step is checked against the
  // law written out here and the block against the model in every clock.
  task automatic edge_in_frame(input string name);
    int targets[4] = '{target_knob + 160, target_knob, target_knob - 160, target_knob};
    foreach (targets[k]) begin
      int last_end;
      int err;
      int expect_delta;
      int changes_before;
      int took;
      if (window_end_sample.size() == 0) begin
        fail($sformatf("%s: no window end before the enable edge", name));
        return;
      end
      last_end = window_end_sample[$];
      // the next window end, N samples on: stop right after its cycle 0 was driven
      while (sample_index < last_end + int'(WINDOW)) clocks(1);
      en_knob = 1'b0;
      target_knob = targets[k];
      clocks(4);
      en_knob = 1'b1;
      changes_before = change_delta.size();
      clocks(4);
      err = int'(level) - target_knob;
      expect_delta =
          -int'($floor(real'(err) * real'(CFG.acq_gain) / (16.0 * real'(CFG.db_per_code)) + 0.5));
      if (window_end_sample[$] != last_end + int'(WINDOW))
        fail($sformatf("%s: the window did not end at sample %0d", name, last_end + int'(WINDOW)));
      if (change_delta.size() != changes_before + 1 || change_delta[$] != expect_delta)
        fail($sformatf(
             "%s: window decided after the enable edge at error %0d/16 dB: expected a step of %0d, got %0d changes%s",
             name,
             err,
             expect_delta,
             change_delta.size() - changes_before,
             changes_text(
                 changes_before, 0
             )
             ));
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) fail($sformatf("%s: no settling at target %0d", name, target_knob));
      $display(
          "enable %s: edge in the last frame of the window ending at sample %0d, new target %0d: error %0d/16 dB, step %0d (expected %0d), settled after %0d samples",
          name, last_end + int'(WINDOW), target_knob, err,
          change_delta.size() > changes_before ? change_delta[changes_before] : 0, expect_delta,
          took);
    end
  endtask

  // Enable toggling: low periods at random clocks, a new target latched at one edge and
  // ignored while enabled; gain kept and settled_o low while enable is low.
  task automatic test_enable();
    read_names("agc_loop_enable.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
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
        clocks(2);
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
      edge_in_frame(name);
      $display(
          "enable %s: %0d low periods, settled at the target latched last (%0d) after %0d samples, true error %.2f dB",
          name, n_low, target_knob, took, true_error_db());
      if (took < 0 || true_error_db() > HELD_ERR_DB || true_error_db() < -HELD_ERR_DB)
        fail($sformatf("%s: not settled at the new target", name));
      target_knob = TARGET;
      forget_changes();
    end
  endtask

  // Reset in operation at random clocks while the loop moves; it starts over from gain_init.
  task automatic test_reset();
    read_names("agc_loop_reset.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      int took;
      int resets = 0;
      start(seed, 35.0 + 30.0 * case_rng.unit_real());
      for (int event_idx = 0; event_idx < 12; event_idx++) begin
        set_level(35.0 + 30.0 * case_rng.unit_real());
        clocks(case_rng.range(100, 200_000));
        reset_request = case_rng.range(1, 5);
        resets++;
        clocks(reset_request + 1);
        if (int'(gain) != int'(CFG.gain_init)) fail("gain_o not gain_init after reset");
        if (settled || clip || overrun || load_clamp || hold_tmo)
          fail("flags not cleared by reset");
        if (rssi != 0 || level != 0) fail("rssi_o or level_o not 0 after reset");
        clocks(case_rng.range(0, 3));
        en_knob = 1'b0;
        clocks(1);
        en_knob = 1'b1;
      end
      wait_settled(80_000, 3 * int'(WINDOW), took);
      $display(
          "reset %s: %0d resets in operation, settled %0d samples after the last, true error %.2f dB",
          name, resets, took, true_error_db());
      if (took < 0 || true_error_db() > HELD_ERR_DB || true_error_db() < -HELD_ERR_DB)
        fail($sformatf("%s: not settled after reset", name));
      forget_changes();
    end
  endtask

  // Early strobes and random gaps in the closed loop: discarded, flagged, and the loop still
  // settles after a 20 dB rise within 6 windows and the early strobes' share of them.
  task automatic test_early();
    read_names("agc_loop_early.txt");
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      int took;
      int first_change;
      start(seed, 40.0);
      pace_mode = 1;
      wait_settled(80_000, 3 * int'(WINDOW), took);
      if (took < 0) fail($sformatf("%s: no settling", name));
      first_change = change_delta.size();
      set_level(60.0);
      wait_settled(int'(T_TARGET) + int'(WINDOW), 3 * int'(WINDOW), took);
      $display(
          "early %s: %0d early strobes so far, overrun_o %b, %0d changes after a 20 dB rise, settled after %0d samples (6 windows %0d), true error %.2f dB",
          name, n_early, overrun, change_delta.size() - first_change, took, T_TARGET,
          true_error_db());
      if (!overrun) fail("overrun_o low after early strobes");
      if (took < 0 || true_error_db() > FINAL_ERR_DB || true_error_db() < -FINAL_ERR_DB)
        fail($sformatf("%s: not settled after the rise", name));
      pace_mode = 0;
      forget_changes();
    end
    if (n_early == 0) fail("no early strobe");
  endtask

  // Open loop, bit for bit: seeded streams with level steps from silence to clipping, random
  // gaps and early strobes, hold and enable pulses at random clocks, loads in any clock (also
  // in bursts, with enable low and under hold), resets in operation.
  task automatic test_bittrue();
    int unsigned n_load_total = 0;
    read_names("agc_top_bittrue.txt");
    closed_loop = 1'b0;
    foreach (case_names[case_idx]) begin
      string name = case_names[case_idx];
      int unsigned seed = case_seed(name);
      agc_tb_rand case_rng = new(64'(seed));
      start(seed, 50.0);
      for (int seg = 0; seg < 120; seg++) begin
        int seg_clocks = case_rng.range(2_000, 40_000);
        int mode = int'(case_rng.below(7));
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
            4: begin
              // long holds around the timeout, when one is configured
              hold_knob = case_rng.one_in(hold_knob ? 12000 : 4000) ? !hold_knob : hold_knob;
            end
            default: begin
              hold_knob = 1'b0;
              en_knob   = 1'b1;
            end
          endcase
          if ((mode >= 4 || mode == 2) && load_clocks == 0 && case_rng.one_in(
                  mode == 6 ? 300 : 80_000
              )) begin
            load_code   = case_rng.range(0, 63);
            load_clocks = case_rng.one_in(5) ? case_rng.range(2, 4) : 1;
            n_load_total++;
          end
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
          "bittrue %s: %0d clocks checked so far, %0d samples, %0d early strobes, %0d clocks of hold, %0d hold releases, %0d load clocks (%0d clamped), %0d loop changes",
          name, n_clock_checks, sample_index, n_early, n_hold_clocks, n_releases, n_loads,
          n_clamped_loads, change_delta.size());
      if (change_delta.size() == 0) fail($sformatf("%s: the gain never moved", name));
      forget_changes();
    end
    if (n_load_total == 0) fail("no load");
    if (CFG.hold_max != 0 && n_releases == 0) fail("no hold release");
    closed_loop = 1'b1;
    pace_mode   = 0;
  endtask

  // The bottom of the RSSI's range (section "Interface", "RSSI"): all-zero input, so that
  // every window reads level 0 and the loop climbs to gain_max. compare() checks rssi_o
  // against its definition at every window; here the windows are counted per code, the
  // lowest rssi_o must be the range's end at gain_max, and the loop must stay there.
  localparam int RSSI_FLOOR = -(int'(CFG.gain_max) * int'(CFG.db_per_code) + CFG.rssi_offset);
  localparam int unsigned FLOOR_WINDOWS = 8;  // windows at gain_max required

  task automatic test_rssi_floor();
    int windows_at_max = 0;
    int windows_total = 0;
    int rssi_lowest = 1 << 20;
    string codes_text = "";
    read_names("agc_loop_rssi_floor.txt");
    zero_input = 1'b1;
    // the stage's model runs but its samples are replaced: one case, its seed immaterial
    start(case_seed(case_names[0]), 50.0);
    while (windows_at_max < int'(FLOOR_WINDOWS) && windows_total < 64) begin
      @(negedge clk);
      tick();
      if (level_valid) begin
        windows_total++;
        codes_text = {codes_text, $sformatf(" %0d:%0d", gain, rssi)};
        if (level != 0) fail($sformatf("level_o %0d on all-zero input", level));
        if (int'(rssi) < rssi_lowest) rssi_lowest = int'(rssi);
        if (int'(gain) == int'(CFG.gain_max)) windows_at_max++;
      end
    end
    $display(
        "rssi_floor: db_per_code %0d, rssi_offset %0d, %0d windows (code:rssi_o%s), %0d at gain_max, lowest rssi_o %0d, the range's end %0d",
        CFG.db_per_code, CFG.rssi_offset, windows_total, codes_text, windows_at_max, rssi_lowest,
        RSSI_FLOOR);
    if (windows_at_max < int'(FLOOR_WINDOWS))
      fail($sformatf("only %0d windows at gain_max on all-zero input", windows_at_max));
    if (rssi_lowest != RSSI_FLOOR)
      fail($sformatf("lowest rssi_o %0d, the range's end is %0d", rssi_lowest, RSSI_FLOOR));
    if (!at_max) fail("at_max_o low at gain_max");
    zero_input = 1'b0;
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
    load = 1'b0;
    load_gain = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bittrue";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "../../tests/cases";
    if (!$value$plusargs("max_clocks=%d", max_clocks)) max_clocks = 64'd100_000_000;
    if (!$value$plusargs("signal=%s", signal_name)) signal_name = "noise";
    case (signal_name)
      "tone":  signal_kind = AGCM_SIG_TONE;
      "noise": signal_kind = AGCM_SIG_NOISE;
      "ofdm":  signal_kind = AGCM_SIG_OFDM;
      default: begin
        $display("TEST FAILED: unknown signal %s", signal_name);
        $fatal(1, "signal");
      end
    endcase
    fluct_db = signal_kind == AGCM_SIG_TONE ? 0.05 : 0.70;
    meas_err_db = CONV_ERR_DB + fluct_db;
    if (!$value$plusargs("transients=%d", transient_period)) transient_period = 0;
    if (!$value$plusargs("transient_offset=%f", transient_offset_db)) transient_offset_db = 0.0;
    if (model_config(0, CFG) == 0) begin
      $display("TEST FAILED: model refuses the configuration");
      $fatal(1, "config");
    end
    agcm_reset(0);
    agcm_chan_init(1, GAIN_ERR, int'(CFG.gain_init), 50.0, SNR_DB);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    tick();
    $display(
        "tb_agc_top: test %s, signal %s, transients every %0d samples (offset %.1f dB), hold_max %0d, gain %0d .. %0d, cases from %s, clock limit %0d",
        test_name, signal_name, transient_period, transient_offset_db, CFG.hold_max, CFG.gain_min,
        CFG.gain_max, cases_dir, max_clocks);
    case (test_name)
      "bittrue": test_bittrue();
      "settle": test_settle();
      "steady": test_steady();
      "nocycle": test_nocycle();
      "hold": test_hold();
      "hold_timeout": test_hold_timeout();
      "rssi": test_rssi();
      "rssi_floor": test_rssi_floor();
      "load": test_load();
      "clip": test_clip();
      "impulses": test_impulses();
      "fade": test_fade();
      "enable": test_enable();
      "reset": test_reset();
      "early": test_early();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    $display(
        "tb_agc_top: %0d clock checks, %0d clocks, %0d accepted samples, %0d RSSI values checked against their definition",
        n_clock_checks, clock_count, sample_index, n_rssi);
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

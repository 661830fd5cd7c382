// Unit bench of agc_ctrl against the reference model (agc_loop specification, "Control law"):
// six configurations side by side, every output compared in every clock (clear_o in the
// clock it is driven): directed events at the band edges settled (D + hyst) and not (D),
// then random events with levels at those edges, at the limits, with hold in the decision
// clock, enable edges, target changes and reset in operation.

module tb_agc_ctrl
  import agc_pkg::*;
  import agcm_dpi_pkg::*;
  import agc_tb_rand_pkg::*;
;

  localparam int unsigned INST_N = 6;
  localparam int unsigned HALF_PERIOD = 6250;
  localparam longint unsigned MAX_CLOCKS = 64'd4_000_000;
  localparam int unsigned EVENTS = 200_000;
  localparam int unsigned MAX_ERRORS = 20;

  // gain_min, gain_max, gain_init, dead_band, hyst, attack, decay, clip_step per configuration
  localparam int unsigned CFG_TABLE[INST_N][8] = '{
      '{0, 63, 32, 24, 8, 6, 2, 6},
      '{10, 50, 10, 0, 5, 3, 1, 15},
      '{0, 63, 63, 255, 0, 15, 15, 1},
      '{20, 20, 20, 8, 16, 4, 4, 4},
      '{5, 40, 40, 1, 1, 15, 7, 9},
      '{0, 63, 0, 40, 40, 2, 1, 2}
  };
  localparam int unsigned EDGE_N = 8;  // err = +b, -b, +b+1, -b-1; b = D, then b = D + hyst

  function automatic agc_cfg_t cfg_of(input int unsigned inst);
    agc_cfg_t cfg = AGC_CFG_DEFAULT;
    cfg.gain_min = CFG_TABLE[inst][0];
    cfg.gain_max = CFG_TABLE[inst][1];
    cfg.gain_init = CFG_TABLE[inst][2];
    cfg.dead_band = CFG_TABLE[inst][3];
    cfg.hyst = CFG_TABLE[inst][4];
    cfg.attack_step = CFG_TABLE[inst][5];
    cfg.decay_step = CFG_TABLE[inst][6];
    cfg.clip_step = CFG_TABLE[inst][7];
    return cfg;
  endfunction

  logic                  clk;
  logic                  rst_n;
  agc_lvl_t              lvl;
  logic                  enable;
  logic                  hold;
  logic     [ LVL_W-1:0] target;
  logic                  clear      [INST_N];
  logic                  restart    [INST_N];
  logic     [GAIN_W-1:0] gain       [INST_N];
  logic                  gain_upd   [INST_N];
  logic                  settled    [INST_N];
  logic     [ LVL_W-1:0] level      [INST_N];
  logic                  level_valid[INST_N];
  logic                  at_min     [INST_N];
  logic                  at_max     [INST_N];

  for (genvar inst = 0; inst < INST_N; inst++) begin : g_ctrl
    agc_ctrl #(
        .CFG  (cfg_of(inst)),
        .LVL_T(agc_lvl_t)
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n),
        .lvl_i        (lvl),
        .enable_i     (enable),
        .hold_i       (hold),
        .target_i     (target),
        .clear_o      (clear[inst]),
        .restart_o    (restart[inst]),
        .gain_o       (gain[inst]),
        .gain_upd_o   (gain_upd[inst]),
        .settled_o    (settled[inst]),
        .level_o      (level[inst]),
        .level_valid_o(level_valid[inst]),
        .at_min_o     (at_min[inst]),
        .at_max_o     (at_max[inst])
    );
  end

  agc_tb_rand rng = new(64'h00A6_C0F1_0000_0003);

  longint unsigned clock_count = 0;
  int unsigned n_errors = 0;
  longint unsigned n_checks = 0;
  int unsigned n_dec[INST_N][5] = '{default: '{default: 0}};
  // random window ends at err = +-b, +-(b + 1): b = D not settled (0 .. 3), D + hyst settled (4 .. 7)
  int unsigned n_edge_hits[INST_N][EDGE_N] = '{default: '{default: 0}};
  int unsigned n_directed = 0;
  int unsigned n_limit_nop[INST_N] = '{default: 0};  // a step decided at a limit, no change
  int unsigned n_hold_events = 0;
  int unsigned n_disabled_events = 0;
  int unsigned n_edge_events = 0;
  int unsigned n_enable_edges = 0;
  int unsigned n_target_changes = 0;
  int unsigned n_resets = 0;
  int unsigned target_latched = 0;
  bit en_prev = 1'b0;
  bit en_prev2 = 1'b0;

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

  function automatic void compare();
    for (int inst = 0; inst < INST_N; inst++) begin
      int out = agcm_ctrl_out(inst);
      n_checks++;
      if (gain[inst] !== out[5:0] || gain_upd[inst] !== out[6] || settled[inst] !== out[7] ||
          level[inst] !== out[18:8] || level_valid[inst] !== out[19] || at_min[inst] !== out[20] ||
          at_max[inst] !== out[21])
        fail($sformatf(
             "inst %0d gain %0d upd %b settled %b level %0d lv %b min %b max %b, expected %0d %b %b %0d %b %b %b",
             inst,
             gain[inst],
             gain_upd[inst],
             settled[inst],
             level[inst],
             level_valid[inst],
             at_min[inst],
             at_max[inst],
             out[5:0],
             out[6],
             out[7],
             out[18:8],
             out[19],
             out[20],
             out[21]
             ));
      if (restart[inst] !== gain_upd[inst])
        fail($sformatf("inst %0d restart_o %b, gain_upd_o %b", inst, restart[inst], gain_upd[inst]
             ));
    end
  endfunction

  // One clock: compare the registered outputs, drive the inputs, check clear_o, step.
  task automatic drive(input bit valid, input bit win_end, input bit clip_over, input int lvl_value,
                       input bit en, input bit hd, input int tgt);
    @(negedge clk);
    compare();
    apply(valid, win_end, clip_over, lvl_value, en, hd, tgt);
  endtask

  task automatic apply(input bit valid, input bit win_end, input bit clip_over, input int lvl_value,
                       input bit en, input bit hd, input int tgt);
    clock_count++;
    lvl.valid = valid;
    lvl.win_end = win_end;
    lvl.clip_over = clip_over;
    lvl.level = LVL_W'(lvl_value);
    enable = en;
    hold = hd;
    if (LVL_W'(tgt) != target) n_target_changes++;
    target = LVL_W'(tgt);
    #1;
    for (int inst = 0; inst < INST_N; inst++) begin
      agc_cfg_t cfg;
      int expect_clear = agcm_ctrl_clear(inst, int'(en));
      int gain_before;
      int settled_before;
      int dec;
      cfg = cfg_of(inst);
      if (clear[inst] !== expect_clear[0])
        fail($sformatf("inst %0d clear_o %b, expected %b", inst, clear[inst], expect_clear[0]));
      gain_before = agcm_ctrl_out(inst) & 63;
      settled_before = (agcm_ctrl_out(inst) >> 7) & 1;
      agcm_ctrl_step(inst, int'(valid), int'(win_end), int'(clip_over), lvl_value, int'(en),
                     int'(hd), tgt);
      dec = agcm_ctrl_decision(inst);
      n_dec[inst][dec]++;
      if (dec != AGCM_DEC_NONE && dec != AGCM_DEC_INBAND && (agcm_ctrl_out(
              inst
          ) & 63) == gain_before)
        n_limit_nop[inst]++;
      if (valid && win_end && en && en_prev && !hd && !clip_over) begin
        int err = lvl_value - int'(target_latched);
        int band = int'(cfg.dead_band) + (settled_before != 0 ? int'(cfg.hyst) : 0);
        int base = settled_before != 0 ? 4 : 0;
        if (err == band) n_edge_hits[inst][base]++;
        if (err == -band) n_edge_hits[inst][base+1]++;
        if (err == band + 1) n_edge_hits[inst][base+2]++;
        if (err == -band - 1) n_edge_hits[inst][base+3]++;
      end
    end
    if (valid && hd) n_hold_events++;
    if (valid && !en) n_disabled_events++;
    if (valid && en && !en_prev) n_edge_events++;
    if (en && !en_prev) begin
      n_enable_edges++;
      target_latched = tgt;
    end
    en_prev2 = en_prev;
    en_prev  = en;
  endtask

  task automatic reset_for(input int unsigned clocks);
    @(negedge clk);
    compare();
    rst_n = 1'b0;
    n_resets++;
    for (int inst = 0; inst < INST_N; inst++) agcm_reset(inst);
    en_prev  = 1'b0;
    en_prev2 = 1'b0;
    repeat (clocks) begin
      @(negedge clk);
      compare();
      clock_count++;
    end
    rst_n = 1'b1;
    apply(1'b0, 1'b0, 1'b0, 0, 1'b0, 1'b0, int'(target));
  endtask

  // Level of an event: a band edge of one of the configurations (D, or D + hyst as while
  // settled), near the target, or any.
  function automatic int draw_level();
    int unsigned cfg_idx = rng.below(INST_N);
    int band = int'(CFG_TABLE[cfg_idx][3]) + (rng.one_in(2) ? int'(CFG_TABLE[cfg_idx][4]) : 0);
    int value;
    case (rng.below(
        6
    ))
      0: value = int'(target_latched) + band;
      1: value = int'(target_latched) - band;
      2: value = int'(target_latched) + band + 1;
      3: value = int'(target_latched) - band - 1;
      4: value = int'(target_latched) + rng.range(-300, 300);
      default: value = rng.range(0, int'(LVL_MAX));
    endcase
    if (value < 0) value = 0;
    if (value > int'(LVL_MAX)) value = int'(LVL_MAX);
    return value;
  endfunction

  // One window end at level lvl_value, seven idle clocks before it; the decision of inst.
  task automatic directed_event(input bit clip_over, input int lvl_value, input int unsigned inst,
                                output int dec);
    repeat (7) drive(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));
    drive(1'b1, !clip_over, clip_over, lvl_value, 1'b1, 1'b0, int'(target));
    dec = agcm_ctrl_decision(inst);
  endtask

  // Directed band edges for every configuration, in both settled states: the decision
  // written out from section "Control law" (band D + hyst while settled_o is high, D
  // otherwise), checked on the model and on the block's settled_o, gain_o (the model is
  // compared in every clock as well).
  task automatic directed_edges();
    for (int unsigned inst = 0; inst < INST_N; inst++) begin
      agc_cfg_t cfg = cfg_of(inst);
      int dead_band = int'(cfg.dead_band);
      int hyst = int'(cfg.hyst);
      int errs[8] = '{
          dead_band,
          -dead_band,
          dead_band + 1,
          -dead_band - 1,
          dead_band + hyst,
          -dead_band - hyst,
          dead_band + hyst + 1,
          -dead_band - hyst - 1
      };
      for (int state = 0; state < 2; state++) begin
        foreach (errs[k]) begin
          int band = dead_band + (state != 0 ? hyst : 0);
          int expect_dec = errs[k] > band ? AGCM_DEC_ATTACK :
              errs[k] < -band ? AGCM_DEC_DECAY : AGCM_DEC_INBAND;
          int dec;
          int gain_before;
          int gain_expect;
          // settle with an in-band window (err 0 is in every band), or leave it with a clip
          if (state != 0) directed_event(1'b0, int'(target_latched), inst, dec);
          else directed_event(1'b1, int'(target_latched), inst, dec);
          @(negedge clk);
          compare();
          if (settled[inst] !== (state != 0))
            fail($sformatf("inst %0d: settled_o %b before the directed edge", inst, settled[inst]));
          gain_before = int'(gain[inst]);
          apply(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));
          directed_event(1'b0, int'(target_latched) + errs[k], inst, dec);
          n_directed++;
          if (dec != expect_dec)
            fail($sformatf(
                 "inst %0d D %0d hyst %0d settled %0d err %0d: model decision %0d, expected %0d",
                 inst,
                 dead_band,
                 hyst,
                 state,
                 errs[k],
                 dec,
                 expect_dec
                 ));
          gain_expect = expect_dec == AGCM_DEC_ATTACK ?
              (gain_before - int'(cfg.attack_step) < int'(cfg.gain_min) ? int'(cfg.gain_min) :
               gain_before - int'(cfg.attack_step)) : expect_dec == AGCM_DEC_DECAY ?
              (gain_before + int'(cfg.decay_step) > int'(cfg.gain_max) ? int'(cfg.gain_max) :
               gain_before + int'(cfg.decay_step)) : gain_before;
          @(negedge clk);
          compare();
          if (settled[inst] !== (expect_dec == AGCM_DEC_INBAND) || int'(gain[inst]) != gain_expect)
            fail($sformatf(
                 "inst %0d settled %0d err %0d: settled_o %b gain_o %0d, expected %b %0d",
                 inst,
                 state,
                 errs[k],
                 settled[inst],
                 gain[inst],
                 expect_dec == AGCM_DEC_INBAND,
                 gain_expect
                 ));
          apply(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));
        end
      end
    end
  endtask

  initial run();

  task automatic run();
    int tgt = 800;
    bit en = 1'b0;
    bit hd = 1'b0;
    rst_n = 1'b0;
    lvl = '0;
    enable = 1'b0;
    hold = 1'b0;
    target = LVL_W'(tgt);
    for (int inst = 0; inst < INST_N; inst++) begin
      agc_cfg_t cfg;
      cfg = cfg_of(inst);
      if (agcm_config(
              inst,
              int'(cfg.clks_per_sample),
              int'(cfg.win_log2),
              int'(cfg.blank_len),
              int'(cfg.gain_min),
              int'(cfg.gain_max),
              int'(cfg.gain_init),
              int'(cfg.dead_band),
              int'(cfg.hyst),
              int'(cfg.attack_step),
              int'(cfg.decay_step),
              int'(cfg.clip_step),
              int'(cfg.clip_max)
          ) == 0) begin
        $display("TEST FAILED: model refuses configuration %0d", inst);
        $fatal(1, "config");
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apply(1'b0, 1'b0, 1'b0, 0, 1'b0, 1'b0, tgt);
    drive(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, tgt);  // enable edge: target latched
    directed_edges();
    en = 1'b1;
    for (int unsigned ev = 0; ev < EVENTS; ev++) begin
      // Events at least 8 clocks apart, as the meter's pipeline delivers them.
      int unsigned gap = 8 + rng.below(8);
      int unsigned flags = rng.below(8);
      bit ev_end = flags != 0 ? flags[0] || flags[2] : 1'b1;
      bit ev_clip = flags[1];
      int ev_level = draw_level();
      int unsigned gate_mode = (ev / 5000) % 4;  // calm, hold pulses, enable pulses, both
      for (int unsigned clk_idx = 0; clk_idx < gap; clk_idx++) begin
        bit last = clk_idx == gap - 1;
        if (gate_mode == 0) begin
          en = 1'b1;
          hd = 1'b0;
        end else begin
          if (gate_mode != 2) hd = rng.one_in(hd ? 3 : 12);
          if (gate_mode >= 2) en = rng.one_in(en ? 20 : 2) ? !en : en;
          else en = 1'b1;
        end
        // target_i changes while enabled (ignored), and when low away from a rising edge.
        if (rng.one_in(50) && ((en && en_prev && en_prev2) || (!en && !en_prev))) begin
          tgt = (rng.one_in(2)) ? rng.range(600, 1000) : rng.range(0, 2047);
        end
        drive(last, last && ev_end, last && ev_clip, last ? ev_level : rng.range(0, 2047), en, hd,
              (en && !en_prev) ? int'(target) : tgt);
        if (en && !en_prev) tgt = int'(target);
      end
      if (ev % 40_000 == 39_999) reset_for(rng.range(1, 3));
    end
    repeat (4) drive(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));

    $display(
        "ctrl: %0d clock checks over %0d clocks; %0d enable edges, %0d target changes, %0d resets",
        n_checks, clock_count, n_enable_edges, n_target_changes, n_resets);
    $display("ctrl: events under hold %0d, with enable low %0d, in the enable edge clock %0d",
             n_hold_events, n_disabled_events, n_edge_events);
    for (int inst = 0; inst < INST_N; inst++) begin
      $display(
          "ctrl cfg %0d (D %0d hyst %0d): none %0d clip %0d attack %0d decay %0d inband %0d; not settled err +D %0d -D %0d +D+1 %0d -D-1 %0d; settled err +(D+h) %0d -(D+h) %0d +(D+h+1) %0d -(D+h+1) %0d; steps at a limit %0d",
          inst, CFG_TABLE[inst][3], CFG_TABLE[inst][4], n_dec[inst][0], n_dec[inst][1],
          n_dec[inst][2], n_dec[inst][3], n_dec[inst][4], n_edge_hits[inst][0],
          n_edge_hits[inst][1], n_edge_hits[inst][2], n_edge_hits[inst][3], n_edge_hits[inst][4],
          n_edge_hits[inst][5], n_edge_hits[inst][6], n_edge_hits[inst][7], n_limit_nop[inst]);
      for (int kind = 1; kind < 5; kind++)
      if (n_dec[inst][kind] == 0) fail($sformatf("cfg %0d: decision %0d never taken", inst, kind));
      for (int edge_kind = 0; edge_kind < int'(EDGE_N); edge_kind++)
      if (n_edge_hits[inst][edge_kind] == 0)
        fail($sformatf("cfg %0d: dead band edge %0d never hit", inst, edge_kind));
      if (n_limit_nop[inst] == 0) fail($sformatf("cfg %0d: no step at a limit", inst));
    end
    $display("ctrl: %0d directed band edge events", n_directed);
    if (n_directed != INST_N * 16) fail("directed band edges incomplete");
    if (n_hold_events == 0 || n_disabled_events == 0 || n_edge_events == 0)
      fail("hold, enable low or enable edge never met an event");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

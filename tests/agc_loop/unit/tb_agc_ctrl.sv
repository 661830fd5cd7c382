// Unit bench of agc_ctrl against the reference model (agc_loop specification, "Control law"):
// six configurations side by side, every output compared in every clock (clear_o and
// restart_o in the clock they are driven): directed events at the band edges settled
// (D + hyst) and not (D), then random events with levels at those edges and at the
// acquisition threshold, at the limits, with hold in the decision and commit clocks, loads
// in any clock (codes inside and outside the limits), enable edges, target changes and reset
// in operation; rssi_o against its definition.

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

  // gain_min, gain_max, gain_init, dead_band, hyst, attack, decay, clip_step, db_per_code,
  // acq_thresh, acq_gain, acq_max_step, rssi_offset per configuration: the shipped one, then
  // narrowed limits, wide bands, a fixed gain, the largest reciprocal, slow steps
  localparam int CFG_TABLE[INST_N][13] = '{
      '{0, 63, 32, 36, 32, 2, 2, 10, 16, 48, 14, 40, -512},
      '{10, 50, 10, 2, 5, 3, 1, 15, 4, 3, 16, 7, 1023},
      '{0, 63, 63, 255, 0, 15, 15, 1, 64, 255, 16, 63, -1024},
      '{20, 20, 20, 8, 16, 4, 4, 4, 16, 0, 16, 1, 0},
      '{5, 40, 40, 2, 1, 15, 7, 9, 4, 20, 16, 63, -300},
      '{0, 63, 0, 40, 40, 2, 1, 2, 32, 100, 8, 20, 500}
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
    cfg.db_per_code = CFG_TABLE[inst][8];
    cfg.acq_thresh = CFG_TABLE[inst][9];
    cfg.acq_gain = CFG_TABLE[inst][10];
    cfg.acq_max_step = CFG_TABLE[inst][11];
    cfg.rssi_offset = CFG_TABLE[inst][12];
    return cfg;
  endfunction

  logic                  clk;
  logic                  rst_n;
  agc_lvl_t              lvl;
  logic                  enable;
  logic                  hold;
  logic     [ LVL_W-1:0] target;
  logic                  load;
  logic     [GAIN_W-1:0] load_gain;
  logic                  clear      [INST_N];
  logic                  restart    [INST_N];
  logic     [GAIN_W-1:0] gain       [INST_N];
  logic                  gain_upd   [INST_N];
  logic                  settled    [INST_N];
  logic     [ LVL_W-1:0] level      [INST_N];
  logic                  level_valid[INST_N];
  logic                  at_min     [INST_N];
  logic                  at_max     [INST_N];
  logic     [RSSI_W-1:0] rssi       [INST_N];
  logic                  rssi_valid [INST_N];
  logic                  load_clamp [INST_N];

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
        .load_i       (load),
        .load_gain_i  (load_gain),
        .clear_o      (clear[inst]),
        .restart_o    (restart[inst]),
        .gain_o       (gain[inst]),
        .gain_upd_o   (gain_upd[inst]),
        .settled_o    (settled[inst]),
        .level_o      (level[inst]),
        .level_valid_o(level_valid[inst]),
        .rssi_o       (rssi[inst]),
        .rssi_valid_o (rssi_valid[inst]),
        .at_min_o     (at_min[inst]),
        .at_max_o     (at_max[inst]),
        .load_clamp_o (load_clamp[inst])
    );
  end

  agc_tb_rand rng = new(64'h00A6_C0F1_0000_0003);

  localparam int unsigned DEC_N = 6;  // NONE, CLIP, ATTACK, DECAY, INBAND, ACQUIRE
  localparam int unsigned THRESH_N = 4;  // err = +A, -A, +(A + 1), -(A + 1) outside the band

  longint unsigned clock_count = 0;
  int unsigned n_errors = 0;
  longint unsigned n_checks = 0;
  int unsigned n_dec[INST_N][DEC_N] = '{default: '{default: 0}};
  // random window ends at err = +-b, +-(b + 1): b = D not settled (0 .. 3), D + hyst settled (4 .. 7)
  int unsigned n_edge_hits[INST_N][EDGE_N] = '{default: '{default: 0}};
  int unsigned n_thresh_hits[INST_N][THRESH_N] = '{default: '{default: 0}};
  int unsigned n_directed = 0;
  int unsigned n_limit_nop[INST_N] = '{default: 0};  // a step decided at a limit, no change
  int unsigned n_zero_prop[INST_N] = '{default: 0};  // an ACQUIRE whose step is 0
  int unsigned n_hold_events = 0;
  int unsigned n_hold_commits = 0;  // a step decided, the hold high in its commit clock
  int unsigned n_disabled_events = 0;
  int unsigned n_edge_events = 0;
  int unsigned n_enable_edges = 0;
  int unsigned n_target_changes = 0;
  int unsigned n_resets = 0;
  int unsigned n_loads = 0;
  int unsigned n_load_discards = 0;  // events in a load clock or the two after
  int unsigned n_load_commits = 0;  // a load in the commit clock of a step
  int unsigned n_clamps[INST_N] = '{default: 0};
  int unsigned n_rssi[INST_N] = '{default: 0};
  int unsigned target_latched = 0;
  bit en_prev = 1'b0;
  bit en_prev2 = 1'b0;
  bit load_prev = 1'b0;
  int load_code_prev = 0;
  int load_age = 100;  // clocks since the last load clock (0: this one)
  // +trace_from=<clock> +trace_to=<clock>: the inputs and the model's state of configuration 0
  // and 4 in those clocks
  longint unsigned trace_from = 1;
  longint unsigned trace_to = 0;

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

  function automatic int clamp_code(input int unsigned inst, input int code);
    return code < CFG_TABLE[inst][0] ? CFG_TABLE[inst][0] :
        code > CFG_TABLE[inst][1] ? CFG_TABLE[inst][1] : code;
  endfunction

  // The proportional step written out from section "Control law" in double precision
  // (every configuration of the table has an exact acq_recip).
  function automatic int prop_of(input int unsigned inst, input int err);
    real codes = real'(err) * real'(CFG_TABLE[inst][10]) / (16.0 * real'(CFG_TABLE[inst][8]));
    int  prop = int'($floor(codes + 0.5));
    if (prop > CFG_TABLE[inst][11]) prop = CFG_TABLE[inst][11];
    if (prop < -CFG_TABLE[inst][11]) prop = -CFG_TABLE[inst][11];
    return prop;
  endfunction

  function automatic void compare();
    for (int inst = 0; inst < INST_N; inst++) begin
      int out = agcm_ctrl_out(inst);
      int ext = agcm_ctrl_out_ext(inst);
      int ext_rssi = agcm_ctrl_rssi(inst);
      int dut_rssi = int'($signed(rssi[inst]));
      n_checks++;
      if (gain[inst] !== out[5:0] || gain_upd[inst] !== out[6] || settled[inst] !== out[7] ||
          level[inst] !== out[18:8] || level_valid[inst] !== out[19] || at_min[inst] !== out[20] ||
          at_max[inst] !== out[21] || dut_rssi != ext_rssi || rssi_valid[inst] !== ext[13] ||
          load_clamp[inst] !== ext[14])
        fail($sformatf(
             "inst %0d gain %0d upd %b settled %b level %0d lv %b min %b max %b rssi %0d rv %b clamp %b, expected %0d %b %b %0d %b %b %b %0d %b %b",
             inst,
             gain[inst],
             gain_upd[inst],
             settled[inst],
             level[inst],
             level_valid[inst],
             at_min[inst],
             at_max[inst],
             $signed(
                 rssi[inst]
             ),
             rssi_valid[inst],
             load_clamp[inst],
             out[5:0],
             out[6],
             out[7],
             out[18:8],
             out[19],
             out[20],
             out[21],
             ext_rssi,
             ext[13],
             ext[14]
             ));
      // rules of section "Control law" checked without the model
      if (load_prev && rst_n) begin
        if (int'(gain[inst]) != clamp_code(inst, load_code_prev))
          fail($sformatf(
               "inst %0d: gain_o %0d after a load of %0d", inst, gain[inst], load_code_prev));
        if (settled[inst]) fail($sformatf("inst %0d: settled_o high after a load", inst));
        if (clamp_code(inst, load_code_prev) != load_code_prev) begin
          n_clamps[inst]++;
          if (!load_clamp[inst]) fail($sformatf("inst %0d: clamped load, flag low", inst));
        end
      end
      if (rssi_valid[inst] !== level_valid[inst])
        fail($sformatf("inst %0d: rssi_valid_o differs from level_valid_o", inst));
      if (level_valid[inst] === 1'b1) begin
        int expect_rssi = int'(level[inst]) - (int'(gain[inst]) * CFG_TABLE[inst][8] +
                                               CFG_TABLE[inst][12]);
        n_rssi[inst]++;
        if (int'($signed(rssi[inst])) != expect_rssi)
          fail($sformatf(
               "inst %0d: rssi_o %0d, level %0d at code %0d gives %0d",
               inst,
               $signed(
                   rssi[inst]
               ),
               level[inst],
               gain[inst],
               expect_rssi
               ));
        if (load_age < 3) fail($sformatf("inst %0d: level_valid_o of a discarded event", inst));
      end
      if (int'(gain[inst]) < CFG_TABLE[inst][0] || int'(gain[inst]) > CFG_TABLE[inst][1])
        fail($sformatf("inst %0d: gain_o outside its limits", inst));
    end
  endfunction

  // One clock: compare the registered outputs, drive the inputs, check clear_o, step.
  task automatic drive(input bit valid, input bit win_end, input bit clip_over, input int lvl_value,
                       input bit en, input bit hd, input int tgt, input bit ld = 1'b0,
                       input int ld_code = 0);
    @(negedge clk);
    compare();
    apply(valid, win_end, clip_over, lvl_value, en, hd, tgt, ld, ld_code);
  endtask

  task automatic apply(input bit valid, input bit win_end, input bit clip_over, input int lvl_value,
                       input bit en, input bit hd, input int tgt, input bit ld = 1'b0,
                       input int ld_code = 0);
    clock_count++;
    lvl.valid = valid;
    lvl.win_end = win_end;
    lvl.clip_over = clip_over;
    lvl.level = LVL_W'(lvl_value);
    enable = en;
    hold = hd;
    load = ld;
    load_gain = ld ? GAIN_W'(ld_code) : GAIN_W'(rng.below(64));  // ignored without a load
    if (LVL_W'(tgt) != target) n_target_changes++;
    target   = LVL_W'(tgt);
    load_age = ld ? 0 : load_age < 100 ? load_age + 1 : 100;
    if (clock_count >= trace_from && clock_count <= trace_to)
      $display(
          "trace %0d: lvl %b end %b clip %b level %0d en %b hold %b tgt %0d (latched %0d) load %b code %0d; cfg 0 delta %0d gain %0d, cfg 4 delta %0d gain %0d",
          clock_count,
          valid,
          win_end,
          clip_over,
          lvl_value,
          en,
          hd,
          tgt,
          target_latched,
          ld,
          ld_code,
          agcm_ctrl_delta(
              0
          ),
          agcm_ctrl_out(
              0
          ) & 63,
          agcm_ctrl_delta(
              4
          ),
          agcm_ctrl_out(
              4
          ) & 63
      );
    if (ld) n_loads++;
    if (valid && load_age < 3) n_load_discards++;
    #1;
    for (int inst = 0; inst < INST_N; inst++) begin
      agc_cfg_t cfg;
      int expect_clear = agcm_ctrl_clear(inst, int'(en));
      int expect_restart = agcm_ctrl_restart(inst, int'(en), int'(hd), int'(ld));
      int gain_before;
      int settled_before;
      int delta_before;
      int dec;
      cfg = cfg_of(inst);
      if (clear[inst] !== expect_clear[0])
        fail($sformatf("inst %0d clear_o %b, expected %b", inst, clear[inst], expect_clear[0]));
      if (restart[inst] !== expect_restart[0])
        fail($sformatf("inst %0d restart_o %b, expected %b", inst, restart[inst], expect_restart[0]
             ));
      if (ld && !restart[inst]) fail($sformatf("inst %0d: no restart_o in a load clock", inst));
      gain_before = agcm_ctrl_out(inst) & 63;
      settled_before = (agcm_ctrl_out(inst) >> 7) & 1;
      delta_before = agcm_ctrl_delta(inst);
      if (delta_before != 0 && en && en_prev && hd) n_hold_commits++;
      if (delta_before != 0 && ld && inst == 0) n_load_commits++;
      agcm_ctrl_step(inst, int'(valid), int'(win_end), int'(clip_over), lvl_value, int'(en),
                     int'(hd), tgt, int'(ld), ld_code);
      dec = agcm_ctrl_decision(inst);
      n_dec[inst][dec]++;
      if (dec == AGCM_DEC_ACQUIRE && agcm_ctrl_delta(inst) == 0) n_zero_prop[inst]++;
      if (dec != AGCM_DEC_NONE && dec != AGCM_DEC_INBAND && clamp_code(
              inst, gain_before + agcm_ctrl_delta(inst)
          ) == gain_before)
        n_limit_nop[inst]++;
      if (valid && win_end && en && en_prev && !hd && !clip_over && load_age >= 3) begin
        int err = lvl_value - int'(target_latched);
        int band = int'(cfg.dead_band) + (settled_before != 0 ? int'(cfg.hyst) : 0);
        int base = settled_before != 0 ? 4 : 0;
        int thresh = int'(cfg.acq_thresh);
        if (err == band) n_edge_hits[inst][base]++;
        if (err == -band) n_edge_hits[inst][base+1]++;
        if (err == band + 1) n_edge_hits[inst][base+2]++;
        if (err == -band - 1) n_edge_hits[inst][base+3]++;
        if (thresh > band) begin
          if (err == thresh) n_thresh_hits[inst][0]++;
          if (err == -thresh) n_thresh_hits[inst][1]++;
          if (err == thresh + 1) n_thresh_hits[inst][2]++;
          if (err == -thresh - 1) n_thresh_hits[inst][3]++;
        end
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
    en_prev = en;
    load_prev = ld;
    load_code_prev = ld_code;
  endtask

  task automatic reset_for(input int unsigned clocks);
    @(negedge clk);
    compare();
    rst_n = 1'b0;
    n_resets++;
    for (int inst = 0; inst < INST_N; inst++) agcm_reset(inst);
    en_prev   = 1'b0;
    en_prev2  = 1'b0;
    load_prev = 1'b0;
    load_age  = 100;
    repeat (clocks) begin
      @(negedge clk);
      compare();
      clock_count++;
    end
    rst_n = 1'b1;
    apply(1'b0, 1'b0, 1'b0, 0, 1'b0, 1'b0, int'(target));
  endtask

  // Level of an event: a band edge or a threshold edge of one of the configurations (D, or
  // D + hyst as while settled), near the target, or any.
  function automatic int draw_level();
    int unsigned cfg_idx = rng.below(INST_N);
    int band = CFG_TABLE[cfg_idx][3] + (rng.one_in(2) ? CFG_TABLE[cfg_idx][4] : 0);
    int thresh = CFG_TABLE[cfg_idx][9];
    int value;
    case (rng.below(
        10
    ))
      0: value = int'(target_latched) + band;
      1: value = int'(target_latched) - band;
      2: value = int'(target_latched) + band + 1;
      3: value = int'(target_latched) - band - 1;
      4: value = int'(target_latched) + thresh;
      5: value = int'(target_latched) - thresh;
      6: value = int'(target_latched) + thresh + 1;
      7: value = int'(target_latched) - thresh - 1;
      8: value = int'(target_latched) + rng.range(-700, 700);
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

  // Directed band and threshold edges for every configuration, in its four states (settled;
  // unsettled in an acquisition window, after a clip event; unsettled outside one, after a
  // window out of band; unsettled after a low window, a DECAY below -A): the decision written
  // out from section "Control law" (INBAND within D + hyst while settled_o is high, D
  // otherwise; ACQUIRE outside it in an acquisition window, above +acq_thresh or below
  // -acq_thresh after a low window, its step the error times acq_gain / 16 per db_per_code,
  // rounded and clamped; ATTACK or DECAY otherwise), checked on the model and on the block's
  // settled_o (the clock after the decision) and gain_o (the clock after its commit).
  task automatic directed_edges();
    for (int unsigned inst = 0; inst < INST_N; inst++) begin
      agc_cfg_t cfg = cfg_of(inst);
      int dead_band = int'(cfg.dead_band);
      int hyst = int'(cfg.hyst);
      int thresh = int'(cfg.acq_thresh);
      int errs[10] = '{
          dead_band,
          -dead_band,
          dead_band + 1,
          -dead_band - 1,
          dead_band + hyst,
          -dead_band - hyst,
          dead_band + hyst + 1,
          -dead_band - hyst - 1,
          thresh + 1,
          -thresh - 1
      };
      for (int state = 0; state < 4; state++) begin
        foreach (errs[k]) begin
          int band = dead_band + (state == 0 ? hyst : 0);
          bit acq_win = state == 1;
          bit low_q = state == 3;
          int err = errs[k];
          int expect_dec = (err <= band && err >= -band) ? AGCM_DEC_INBAND :
              (acq_win || err > thresh || (err < -thresh && low_q)) ? AGCM_DEC_ACQUIRE :
              err > band ? AGCM_DEC_ATTACK : AGCM_DEC_DECAY;
          int dec;
          int gain_before;
          int gain_expect;
          int delta;
          // settle with an in-band window (err 0 is in every band), or leave it with a clip,
          // and use up the acquisition window with a window out of band
          if (state == 0) begin
            directed_event(1'b0, int'(target_latched), inst, dec);
          end else begin
            directed_event(1'b1, int'(target_latched), inst, dec);
            if (state >= 2) directed_event(1'b0, int'(target_latched) + dead_band + 1, inst, dec);
            if (state == 3)
              directed_event(1'b0,
                             int'(target_latched) - (thresh > dead_band ? thresh : dead_band) - 1,
                             inst, dec);
          end
          repeat (3) drive(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));
          @(negedge clk);
          compare();
          if (settled[inst] !== (state == 0))
            fail($sformatf("inst %0d: settled_o %b before the directed edge", inst, settled[inst]));
          gain_before = int'(gain[inst]);
          apply(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));
          directed_event(1'b0, int'(target_latched) + err, inst, dec);
          n_directed++;
          if (dec != expect_dec)
            fail($sformatf(
                 "inst %0d D %0d hyst %0d A %0d state %0d err %0d: model decision %0d, expected %0d",
                 inst,
                 dead_band,
                 hyst,
                 thresh,
                 state,
                 err,
                 dec,
                 expect_dec
                 ));
          delta = expect_dec == AGCM_DEC_ACQUIRE ? -prop_of(inst, err) :
              expect_dec == AGCM_DEC_ATTACK ? -int'(cfg.attack_step) :
              expect_dec == AGCM_DEC_DECAY ? int'(cfg.decay_step) : 0;
          gain_expect = clamp_code(inst, gain_before + delta);
          // the decision clock's outputs (settled_o), then the commit clock's (gain_o)
          @(negedge clk);
          compare();
          if (settled[inst] !== (expect_dec == AGCM_DEC_INBAND) || int'(gain[inst]) != gain_before)
            fail($sformatf(
                 "inst %0d state %0d err %0d: after the decision clock settled_o %b gain_o %0d, expected %b %0d",
                 inst,
                 state,
                 err,
                 settled[inst],
                 gain[inst],
                 expect_dec == AGCM_DEC_INBAND,
                 gain_before
                 ));
          apply(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));
          @(negedge clk);
          compare();
          if (int'(gain[inst]) != gain_expect || gain_upd[inst] !== (gain_expect != gain_before))
            fail($sformatf(
                 "inst %0d state %0d err %0d: after the commit gain_o %0d upd %b, expected %0d",
                 inst,
                 state,
                 err,
                 gain[inst],
                 gain_upd[inst],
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
    load = 1'b0;
    load_gain = '0;
    target = LVL_W'(tgt);
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 1;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    for (int inst = 0; inst < INST_N; inst++) begin
      if (model_config(inst, cfg_of(inst)) == 0) begin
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
      int unsigned gate_mode = (ev / 5000) % 5;  // calm, hold, enable, both, loads
      for (int unsigned clk_idx = 0; clk_idx < gap; clk_idx++) begin
        bit last = clk_idx == gap - 1;
        bit ld;
        int ld_code;
        if (gate_mode == 0 || gate_mode == 4) begin
          en = 1'b1;
          hd = 1'b0;
        end else begin
          if (gate_mode != 2) hd = rng.one_in(hd ? 3 : 12);
          if (gate_mode >= 2) en = rng.one_in(en ? 20 : 2) ? !en : en;
          else en = 1'b1;
        end
        // loads in any clock, more of them in the load phases, some in bursts
        ld = rng.one_in(gate_mode == 4 ? 12 : 200) || (load_prev && rng.one_in(3));
        ld_code = rng.one_in(4) ? (rng.one_in(2) ? 0 : 63) : rng.range(0, 63);
        // target_i changes while enabled (ignored), and when low away from a rising edge.
        if (rng.one_in(50) && ((en && en_prev && en_prev2) || (!en && !en_prev))) begin
          tgt = (rng.one_in(2)) ? rng.range(600, 1000) : rng.range(0, 2047);
        end
        drive(last, last && ev_end, last && ev_clip, last ? ev_level : rng.range(0, 2047), en, hd,
              (en && !en_prev) ? int'(target) : tgt, ld, ld_code);
        if (en && !en_prev) tgt = int'(target);
      end
      if (ev % 40_000 == 39_999) reset_for(rng.range(1, 3));
    end
    repeat (4) drive(1'b0, 1'b0, 1'b0, 0, 1'b1, 1'b0, int'(target));

    $display(
        "ctrl: %0d clock checks over %0d clocks; %0d enable edges, %0d target changes, %0d resets",
        n_checks, clock_count, n_enable_edges, n_target_changes, n_resets);
    $display(
        "ctrl: events under hold %0d, with enable low %0d, in the enable edge clock %0d; steps meeting hold in their commit clock %0d",
        n_hold_events, n_disabled_events, n_edge_events, n_hold_commits);
    $display(
        "ctrl: %0d load clocks, %0d events discarded by them, %0d loads in a commit clock (configuration 0)",
        n_loads, n_load_discards, n_load_commits);
    for (int inst = 0; inst < INST_N; inst++) begin
      $display(
          "ctrl cfg %0d (D %0d hyst %0d A %0d): none %0d clip %0d attack %0d decay %0d inband %0d acquire %0d (%0d of step 0); not settled err +D %0d -D %0d +D+1 %0d -D-1 %0d; settled err +(D+h) %0d -(D+h) %0d +(D+h+1) %0d -(D+h+1) %0d; err +A %0d -A %0d +A+1 %0d -A-1 %0d; steps at a limit %0d; clamped loads %0d; rssi %0d",
          inst, CFG_TABLE[inst][3], CFG_TABLE[inst][4], CFG_TABLE[inst][9], n_dec[inst][0],
          n_dec[inst][1], n_dec[inst][2], n_dec[inst][3], n_dec[inst][4], n_dec[inst][5],
          n_zero_prop[inst], n_edge_hits[inst][0], n_edge_hits[inst][1], n_edge_hits[inst][2],
          n_edge_hits[inst][3], n_edge_hits[inst][4], n_edge_hits[inst][5], n_edge_hits[inst][6],
          n_edge_hits[inst][7], n_thresh_hits[inst][0], n_thresh_hits[inst][1],
          n_thresh_hits[inst][2], n_thresh_hits[inst][3], n_limit_nop[inst], n_clamps[inst],
          n_rssi[inst]);
      for (int kind = 1; kind < int'(DEC_N); kind++) begin
        // ATTACK and DECAY need a threshold above the band
        bit tracking = kind == AGCM_DEC_ATTACK || kind == AGCM_DEC_DECAY;
        if (n_dec[inst][kind] == 0 && !(tracking && CFG_TABLE[inst][9] <= CFG_TABLE[inst][3]))
          fail($sformatf("cfg %0d: decision %0d never taken", inst, kind));
      end
      for (int edge_kind = 0; edge_kind < int'(EDGE_N); edge_kind++)
      if (n_edge_hits[inst][edge_kind] == 0)
        fail($sformatf("cfg %0d: dead band edge %0d never hit", inst, edge_kind));
      for (int edge_kind = 0; edge_kind < int'(THRESH_N); edge_kind++)
      if (n_thresh_hits[inst][edge_kind] == 0 && CFG_TABLE[inst][9] > CFG_TABLE[inst][3] +
          CFG_TABLE[inst][4])
        fail($sformatf("cfg %0d: threshold edge %0d never hit", inst, edge_kind));
      if (n_limit_nop[inst] == 0) fail($sformatf("cfg %0d: no step at a limit", inst));
      if ((CFG_TABLE[inst][0] != 0 || CFG_TABLE[inst][1] != 63) && n_clamps[inst] == 0)
        fail($sformatf("cfg %0d: no clamped load", inst));
    end
    $display("ctrl: %0d directed band and threshold edge events", n_directed);
    if (n_directed != INST_N * 40) fail("directed edges incomplete");
    if (n_hold_events == 0 || n_disabled_events == 0 || n_edge_events == 0 || n_hold_commits == 0)
      fail("hold, enable low, enable edge or a held commit never met an event");
    if (n_loads == 0 || n_load_discards == 0 || n_load_commits == 0)
      fail("loads, discarded events or loads in a commit clock not met");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

// Unit bench of agc_meter with agc_mul and agc_log against the reference model (agc_loop
// specification, "Energy meter and level"): seven chains, one per window size 64 .. 4,096,
// with clip_max 0 and above and several blanking lengths, compared in every clock (multiplier
// requests, meas_o, lvl_o) over phases of random data from zero to full scale, enable and
// hold pulses in every frame cycle, restarts in frame cycle 7 (a committed change) and in
// any clock (a load, which abandons the sample in flight).

module tb_agc_meter
  import agc_pkg::*;
  import agcm_dpi_pkg::*;
  import agc_tb_rand_pkg::*;
;

  localparam int unsigned INST_N = 7;
  localparam int unsigned HALF_PERIOD = 6250;
  localparam longint unsigned MAX_CLOCKS = 64'd12_000_000;
  localparam int unsigned PHASES = 60;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned PACE = 8;
  localparam int RAIL_LOW = -2048;
  localparam int RAIL_HIGH = 2047;
  localparam int unsigned CLIP_MAX_OF[INST_N] = '{0, 1, 4, 4, 100, 0, 4095};
  localparam int unsigned BLANK_OF[INST_N] = '{0, 3, 64, 1, 200, 4095, 64};

  function automatic agc_cfg_t cfg_of(input int unsigned inst);
    agc_cfg_t cfg = AGC_CFG_DEFAULT;
    cfg.clks_per_sample = PACE;
    cfg.win_log2 = WIN_LOG2_MIN + inst;
    cfg.clip_max = CLIP_MAX_OF[inst];
    cfg.blank_len = BLANK_OF[inst];
    return cfg;
  endfunction

  logic         clk;
  logic         rst_n;
  agc_smp_t     smp;
  logic         enable;
  logic         hold;
  logic         restart[INST_N];
  agc_mul_req_t mul_req[INST_N];
  agc_mul_rsp_t mul_rsp[INST_N];
  agc_meas_t    meas   [INST_N];
  agc_lvl_t     lvl    [INST_N];

  for (genvar inst = 0; inst < INST_N; inst++) begin : g_chain
    localparam agc_cfg_t CFG = cfg_of(inst);
    agc_meter #(
        .CFG   (CFG),
        .SMP_T (agc_smp_t),
        .MREQ_T(agc_mul_req_t),
        .MRSP_T(agc_mul_rsp_t),
        .MEAS_T(agc_meas_t)
    ) meter (
        .clk      (clk),
        .rst_n    (rst_n),
        .smp_i    (smp),
        .enable_i (enable),
        .hold_i   (hold),
        .restart_i(restart[inst]),
        .mul_req_o(mul_req[inst]),
        .mul_rsp_i(mul_rsp[inst]),
        .meas_o   (meas[inst])
    );
    agc_mul #(
        .MREQ_T(agc_mul_req_t),
        .MRSP_T(agc_mul_rsp_t)
    ) mul (
        .clk  (clk),
        .rst_n(rst_n),
        .req_i(mul_req[inst]),
        .rsp_o(mul_rsp[inst])
    );
    agc_log #(
        .CFG   (CFG),
        .MEAS_T(agc_meas_t),
        .LVL_T (agc_lvl_t)
    ) conv (
        .clk   (clk),
        .rst_n (rst_n),
        .meas_i(meas[inst]),
        .lvl_o (lvl[inst])
    );
  end

  agc_tb_rand rng = new(64'h00A6_C0F1_0000_0002);

  longint unsigned clock_count = 0;
  int unsigned n_errors = 0;
  longint unsigned n_checks = 0;
  int unsigned n_win_end[INST_N] = '{default: 0};
  int unsigned n_clip_over[INST_N] = '{default: 0};
  int unsigned n_both[INST_N] = '{default: 0};
  int unsigned n_restart_ev[INST_N] = '{default: 0};
  int unsigned n_level_zero[INST_N] = '{default: 0};
  int unsigned n_level_max[INST_N] = '{default: 0};
  int unsigned n_kind[3] = '{default: 0};
  int unsigned n_gate_cycle[8] = '{default: 0};  // enable low or hold high in frame cycle c
  int unsigned n_resets = 0;
  int unsigned since_valid = 100;  // clocks since the last accepted sample's cycle 0
  int unsigned restart_at[INST_N] = '{default: 0};  // clock_count + 1 of a pending restart
  // Restarts at any clock (a host load): counted per frame cycle of the sample in flight, and
  // after one no request and no event until the next accepted sample.
  int unsigned load_inverse = 0;
  int unsigned n_load_cycle[8] = '{default: 0};
  int unsigned n_abandoned = 0;
  bit abandoned[INST_N] = '{default: 1'b0};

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
      int req = agcm_meter_req(inst);
      int flags;
      longint energy;
      int level;
      int meas_valid = agcm_meter_meas(inst, flags, energy);
      int lvl_valid;
      n_checks++;
      if (abandoned[inst] && (mul_req[inst].valid === 1'b1 || meas[inst].valid === 1'b1))
        fail($sformatf("inst %0d: a request or an event after a restart abandoned the sample", inst
             ));
      if (mul_req[inst].valid !== req[0]) begin
        fail($sformatf("inst %0d mul_req valid %b, expected %b", inst, mul_req[inst].valid, req[0]
             ));
      end else if (req[0] && (mul_req[inst].a !== req[12:1] || mul_req[inst].b !== req[24:13])) begin
        fail($sformatf(
             "inst %0d mul_req a %0d b %0d, expected %0d",
             inst,
             mul_req[inst].a,
             mul_req[inst].b,
             $signed(
                 req[12:1]
             )
             ));
      end
      if (meas[inst].valid !== meas_valid[0]) begin
        fail($sformatf(
             "inst %0d meas_o valid %b, expected %b", inst, meas[inst].valid, meas_valid[0]));
      end else if (meas_valid != 0) begin
        if (meas[inst].win_end !== flags[0] || meas[inst].clip_over !== flags[1] ||
            meas[inst].energy !== ENERGY_W'(energy))
          fail($sformatf(
               "inst %0d meas_o end %b clip %b E %0d, expected %b %b %0d",
               inst,
               meas[inst].win_end,
               meas[inst].clip_over,
               meas[inst].energy,
               flags[0],
               flags[1],
               energy
               ));
      end
      lvl_valid = agcm_meter_lvl(inst, flags, level);
      if (lvl[inst].valid !== lvl_valid[0]) begin
        fail($sformatf("inst %0d lvl_o valid %b, expected %b", inst, lvl[inst].valid, lvl_valid[0]
             ));
      end else if (lvl_valid != 0) begin
        if (lvl[inst].win_end !== flags[0] || lvl[inst].clip_over !== flags[1] ||
            lvl[inst].level !== LVL_W'(level))
          fail($sformatf(
               "inst %0d lvl_o end %b clip %b level %0d, expected %b %b %0d",
               inst,
               lvl[inst].win_end,
               lvl[inst].clip_over,
               lvl[inst].level,
               flags[0],
               flags[1],
               level
               ));
        if (flags[0]) n_win_end[inst]++;
        if (flags[1]) n_clip_over[inst]++;
        if (flags == 3) n_both[inst]++;
        if (flags[0] && level == 0) n_level_zero[inst]++;
        if (flags[0] && level >= 1060) n_level_max[inst]++;
      end
    end
  endfunction

  // One clock: compare, drive the inputs of this clock, step the model.
  task automatic drive(input bit valid, input int value_i, input int value_q, input bit en,
                       input bit hd);
    @(negedge clk);
    compare();
    apply(valid, value_i, value_q, en, hd);
  endtask

  // The inputs of the clock after the negedge just passed, and the model's step over it.
  task automatic apply(input bit valid, input int value_i, input int value_q, input bit en,
                       input bit hd);
    clock_count++;
    smp.valid = valid;
    if (valid) begin
      smp.i = SAMPLE_W'(value_i);
      smp.q = SAMPLE_W'(value_q);
      smp.full_scale = value_i == RAIL_LOW || value_i == RAIL_HIGH || value_q == RAIL_LOW ||
          value_q == RAIL_HIGH;
      since_valid = 0;
    end else if (since_valid < 100) begin
      since_valid++;
    end
    enable = en;
    hold   = hd;
    if (since_valid < 8 && (!en || hd)) n_gate_cycle[since_valid]++;
    for (int inst = 0; inst < INST_N; inst++) begin
      int flags;
      longint energy;
      bit restart_now = 1'b0;
      // An event's restart comes in its frame cycle 7, as the controller's gain_upd_o.
      if (restart_at[inst] != 0 && restart_at[inst] == clock_count) begin
        restart_now = 1'b1;
        restart_at[inst] = 0;
        n_restart_ev[inst]++;
      end
      // A load restarts in any clock, whatever the frame cycle.
      if (!restart_now && load_inverse != 0 && rng.one_in(load_inverse)) begin
        restart_now = 1'b1;
        if (since_valid < 8) n_load_cycle[since_valid]++;
        if (since_valid < 4) n_abandoned++;
      end
      restart[inst] = restart_now;
      if (restart_now) abandoned[inst] = 1'b1;
      else if (valid) abandoned[inst] = 1'b0;
      if (agcm_meter_meas(inst, flags, energy) != 0 && rng.one_in(2))
        restart_at[inst] = clock_count + 3;
      agcm_meter_step(inst, int'(smp.valid), int'(smp.i), int'(smp.q), int'(smp.full_scale),
                      int'(en), int'(hd), int'(restart_now));
      if (inst == 0 && valid) begin
        int kind = agcm_meter_kind(0);
        if (kind >= 0) n_kind[kind]++;
      end
    end
  endtask

  task automatic reset_for(input int unsigned clocks);
    @(negedge clk);
    compare();
    rst_n = 1'b0;
    smp.valid = 1'b0;
    n_resets++;
    for (int inst = 0; inst < INST_N; inst++) begin
      agcm_reset(inst);
      restart_at[inst] = 0;
      restart[inst] = 1'b0;
      abandoned[inst] = 1'b0;
    end
    repeat (clocks) begin
      @(negedge clk);
      compare();
      clock_count++;
    end
    rst_n = 1'b1;
    apply(1'b0, 0, 0, 1'b1, 1'b0);
  endtask

  // Amplitude classes of a phase: zero, tiny, small, mid, full scale, rails only.
  function automatic int draw_value(input int unsigned amp_class);
    case (amp_class)
      0: return 0;
      1: return rng.range(-1, 1);
      2: return rng.range(-30, 30);
      3: return rng.range(-600, 600);
      4:
      return rng.one_in(
          20
      ) ? (rng.one_in(
          2
      ) ? RAIL_LOW : RAIL_HIGH) : rng.range(
          RAIL_LOW, RAIL_HIGH
      );
      default: return rng.one_in(2) ? RAIL_LOW : RAIL_HIGH;
    endcase
  endfunction

  initial run();

  // An automatic task, so that every declaration in its loops is initialized on each pass.
  task automatic run();
    rst_n = 1'b0;
    smp = '0;
    enable = 1'b0;
    hold = 1'b0;
    for (int inst = 0; inst < INST_N; inst++) begin
      agc_cfg_t cfg = cfg_of(inst);
      restart[inst] = 1'b0;
      if (model_config(inst, cfg) == 0) begin
        $display("TEST FAILED: model refuses configuration %0d", inst);
        $fatal(1, "config");
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    apply(1'b0, 0, 0, 1'b1, 1'b0);
    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      // Quiet phases let the longest window complete; busy ones pulse enable and hold.
      bit busy = phase % 3 == 2;
      int unsigned amp_class = (phase < 12) ? phase % 6 : rng.below(6);
      int unsigned samples = busy ? 3000 : 9000;
      int unsigned gate_inverse = busy ? 40 : 0;
      bit en = 1'b1;
      bit hd = 1'b0;
      load_inverse = phase % 3 == 1 ? 1500 : 0;
      for (int unsigned smp_idx = 0; smp_idx < samples; smp_idx++) begin
        int unsigned gap = rng.one_in(4) ? PACE + rng.below(12) : PACE;
        for (int unsigned clk_idx = 0; clk_idx < gap; clk_idx++) begin
          if (gate_inverse != 0) begin
            en = !rng.one_in(gate_inverse);
            hd = rng.one_in(gate_inverse);
          end else begin
            en = 1'b1;
            hd = 1'b0;
          end
          drive(clk_idx == 0, draw_value(amp_class), draw_value(amp_class), en, hd);
        end
      end
      if (phase % 20 == 19) reset_for(rng.range(1, 3));
    end
    repeat (10) drive(1'b0, 0, 0, 1'b1, 1'b0);

    $display("meter: %0d chain-clock checks over %0d clocks, %0d resets", n_checks, clock_count,
             n_resets);
    $display(
        "meter: kinds (window 64) blank %0d idle %0d count %0d; gates in frame cycles 0..7: %0d %0d %0d %0d %0d %0d %0d %0d",
        n_kind[0], n_kind[1], n_kind[2], n_gate_cycle[0], n_gate_cycle[1], n_gate_cycle[2],
        n_gate_cycle[3], n_gate_cycle[4], n_gate_cycle[5], n_gate_cycle[6], n_gate_cycle[7]);
    for (int inst = 0; inst < INST_N; inst++) begin
      agc_cfg_t cfg = cfg_of(inst);
      $display(
          "meter N %0d clip_max %0d blank %0d: %0d window ends, %0d clip events (%0d both), restarts %0d in cycle 7; levels 0: %0d, >= 1060: %0d",
          1 << cfg.win_log2, cfg.clip_max, cfg.blank_len, n_win_end[inst], n_clip_over[inst],
          n_both[inst], n_restart_ev[inst], n_level_zero[inst], n_level_max[inst]);
      if (n_win_end[inst] < 3 || n_restart_ev[inst] == 0)
        fail($sformatf("inst %0d: too few windows or restarts", inst));
      if (cfg.clip_max < 200 && n_clip_over[inst] == 0)
        fail($sformatf("inst %0d: no clip event", inst));
    end
    $display(
        "meter: restarts at any clock in frame cycles 0..7: %0d %0d %0d %0d %0d %0d %0d %0d (%0d in cycles 0..3)",
        n_load_cycle[0], n_load_cycle[1], n_load_cycle[2], n_load_cycle[3], n_load_cycle[4],
        n_load_cycle[5], n_load_cycle[6], n_load_cycle[7], n_abandoned);
    for (int cyc = 0; cyc < 8; cyc++) begin
      if (n_gate_cycle[cyc] == 0) fail("a frame cycle saw no gate");
      if (n_load_cycle[cyc] == 0) fail("a frame cycle saw no restart at any clock");
    end
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

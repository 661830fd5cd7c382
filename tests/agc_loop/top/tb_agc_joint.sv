// Joint bench of agc_loop with volley_sync (agc_loop specification, "Verification"): one
// sample stream through the model of the analog gain stage feeds both blocks, volley_sync's
// det_o is the AGC's hold_i (no hold timeout: the shipped configuration). Seeded frames at
// input levels from 35 to 65 dB, each after a stretch of white noise at the frame's level for
// the loop to settle on. Both blocks are checked against their models clock for clock; the
// gain must not move while det_o is high (T5), and the frames must be detected as in
// volley_sync's target test (timing within 8 samples, offset within 0.02 spacings, for at
// least 95 % of the frames).

module tb_agc_joint
  import agc_pkg::*;
  import agcm_dpi_pkg::*;
  import vsm_dpi_pkg::*;
;

  localparam agc_cfg_t CFG = AGC_CFG_DEFAULT;
  localparam int unsigned HALF_PERIOD = 6250;
  localparam int unsigned PACE = CFG.clks_per_sample;
  localparam int unsigned MAX_ERRORS = 20;
  localparam int TARGET = 800;
  localparam real GAIN_ERR = 0.10;
  localparam int THRESH = 128;  // |P| > R / 2, volley_sync's target test
  localparam real SNR_DB = 30.0;
  localparam real FRAME_RMS = 300.0;
  localparam int N_PAYLOAD = 2;
  localparam real SPACING_LSB = 65536.0;  // cfo_o LSB per subcarrier spacing
  localparam int unsigned TIMING_TOL = 8;
  localparam real CFO_TOL = 0.02;
  // 8 windows of noise before a frame: the loop settles within 6 (T1)
  localparam int unsigned SETTLE_SAMPLES = 8 << CFG.win_log2;
  localparam int unsigned CYC_SYM = 1;  // volley_sync frame cycles (its "Interface")
  localparam int unsigned CYC_DET = 36;
  localparam int unsigned CYC_CFO = 70;
  localparam int unsigned ARM_BLACKOUT = 8;  // clocks after arm_i rises with outputs in flux
  localparam int unsigned ARM_KEEPOUT = 12;  // clocks after arm_i rises before a strobe

  logic                            clk;
  logic                            rst_n;
  logic                            smp_valid;
  logic signed [     SAMPLE_W-1:0] smp_i;
  logic signed [     SAMPLE_W-1:0] smp_q;
  logic                            arm;
  logic                            det;
  logic                            sym_start;
  logic signed [vs_pkg::CFO_W-1:0] cfo;
  logic                            cfo_valid;
  logic                            frozen;
  logic                            vs_clip;
  logic                            vs_overrun;
  logic        [              7:0] ro_data;
  logic                            ro_valid;
  logic                            ro_last;
  logic                            enable;
  logic        [        LVL_W-1:0] target;
  logic        [       GAIN_W-1:0] gain;
  logic                            gain_upd;
  logic                            settled;
  logic        [        LVL_W-1:0] level;
  logic                            level_valid;
  logic                            at_min;
  logic                            at_max;
  logic                            clip;
  logic                            overrun;
  logic signed [       RSSI_W-1:0] rssi;
  logic                            rssi_valid;
  logic                            load_clamp;
  logic                            hold_tmo;

  volley_sync vs (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_i(smp_valid),
      .smp_i_i    (smp_i),
      .smp_q_i    (smp_q),
      .arm_i      (arm),
      .thresh_i   (8'(THRESH)),
      .ro_next_i  (1'b0),
      .det_o      (det),
      .sym_start_o(sym_start),
      .cfo_o      (cfo),
      .cfo_valid_o(cfo_valid),
      .frozen_o   (frozen),
      .clip_o     (vs_clip),
      .overrun_o  (vs_overrun),
      .ro_data_o  (ro_data),
      .ro_valid_o (ro_valid),
      .ro_last_o  (ro_last)
  );

  agc_loop #(
      .CFG(CFG)
  ) agc (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid_i  (smp_valid),
      .smp_i_i      (smp_i),
      .smp_q_i      (smp_q),
      .enable_i     (enable),
      .hold_i       (det),
      .target_i     (target),
      .load_i       (1'b0),
      .load_gain_i  ('0),
      .gain_o       (gain),
      .gain_upd_o   (gain_upd),
      .settled_o    (settled),
      .level_o      (level),
      .level_valid_o(level_valid),
      .at_min_o     (at_min),
      .at_max_o     (at_max),
      .rssi_o       (rssi),
      .rssi_valid_o (rssi_valid),
      .clip_o       (clip),
      .overrun_o    (overrun),
      .load_clamp_o (load_clamp),
      .hold_tmo_o   (hold_tmo)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  longint unsigned max_clocks = 64'd60_000_000;
  longint unsigned watchdog_clocks = 0;
  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > max_clocks) begin
      $display("TEST FAILED: watchdog, %0d clocks", watchdog_clocks);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------- state
  longint unsigned clock_count = 0;  // the clock being driven; compare sees clock_count + 1
  int unsigned n_errors = 0;
  int applied_code = 32;
  int gain_prev = 32;
  bit hold_prev = 1'b0;
  bit hold_prev2 = 1'b0;  // det_o in the decision clock of a change
  int unsigned n_changes = 0;
  int unsigned n_held_clocks = 0;
  // what the stream feeds: 0 nothing, 1 settling noise, 2 frame samples
  int unsigned source = 0;
  real frame_offset_db = 0.0;
  int frame_len = 0;
  int frame_pos = 0;
  int frame_idx0 = -1;
  int unsigned since_strobe = 1000;
  // volley_sync expectations from its model, by clock
  bit det_expect = 1'b0;
  longint unsigned det_at[$];
  bit det_value[$];
  longint unsigned sym_at[$];
  longint unsigned cfo_at[$];
  int cfo_value[$];
  longint unsigned blackout_until = 0;
  // per frame
  bit cap_detected = 1'b0;
  int cap_boundary = 0;
  int cap_cfo = 0;
  int unsigned n_cfo_checked = 0;
  int unsigned n_sym_checked = 0;
  int unsigned n_det_edges = 0;
  string frame_changes = "";  // gain changes during the frame: codes@frame sample

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_ERRORS) $display("ERROR at clock %0d: %s", clock_count + 1, msg);
  endfunction

  function automatic void compare();
    longint unsigned now = clock_count + 1;
    int out = agcm_top_out(0);
    int ext = agcm_top_out_ext(0);
    int ext_rssi = agcm_ctrl_rssi(0);
    if (gain !== out[5:0] || gain_upd !== out[6] || settled !== out[7] || level !== out[18:8] ||
        level_valid !== out[19] || at_min !== out[20] || at_max !== out[21] || clip !== out[22] ||
        overrun !== out[23] || int'(rssi) != ext_rssi || rssi_valid !== ext[13] ||
        load_clamp !== ext[14] || hold_tmo !== ext[15])
      fail($sformatf("agc_loop outputs differ from the model: gain %0d, model %0d", gain, out[5:0]
           ));
    if (int'(gain) != gain_prev) begin
      n_changes++;
      if (hold_prev || hold_prev2)
        fail("gain_o changed with hold_i (det_o) high in its decision or commit clock");
      if (source == 2)
        frame_changes = {frame_changes, $sformatf(" %0d@%0d", int'(gain) - gain_prev, frame_pos)};
    end
    gain_prev = int'(gain);
    // volley_sync against its model's events
    while (det_at.size() > 0 && det_at[0] <= now) begin
      void'(det_at.pop_front());
      det_expect = det_value.pop_front();
      n_det_edges++;
    end
    if (now >= blackout_until && det !== det_expect)
      fail($sformatf("volley_sync det_o %b, model %b", det, det_expect));
    while (sym_at.size() > 0 && sym_at[0] < now) begin
      fail("volley_sync sym_start_o pulse missing");
      void'(sym_at.pop_front());
    end
    if (sym_at.size() > 0 && sym_at[0] == now) begin
      void'(sym_at.pop_front());
      n_sym_checked++;
      if (sym_start !== 1'b1) fail("volley_sync sym_start_o low in its model's clock");
    end else if (sym_start === 1'b1 && now >= blackout_until) begin
      fail("volley_sync sym_start_o pulse the model does not have");
    end
    if (cfo_at.size() > 0 && cfo_at[0] == now + 1 && cfo_valid !== 1'b0 && now >= blackout_until)
      fail("volley_sync cfo_valid_o high before its model's clock");
    if (cfo_at.size() > 0 && cfo_at[0] == now) begin
      int expect_cfo = cfo_value.pop_front();
      void'(cfo_at.pop_front());
      n_cfo_checked++;
      if (cfo_valid !== 1'b1 || int'(cfo) != expect_cfo)
        fail($sformatf("volley_sync cfo_valid_o %b cfo_o %0d, model %0d", cfo_valid, cfo, expect_cfo
             ));
    end
  endfunction

  // Push an accepted sample into volley_sync's model and book what the RTL must show.
  function automatic void book(input int value_i, input int value_q, input longint unsigned t_s);
    int idx = vsm_est_push(value_i, value_q);
    int events = vsm_est_events(idx);
    if (source == 2 && frame_pos == 0) frame_idx0 = idx;
    if ((events & VSM_EV_DET_RISE) != 0) begin
      det_at.push_back(t_s + 1 + CYC_DET);
      det_value.push_back(1'b1);
    end
    if ((events & VSM_EV_DET_FALL) != 0) begin
      det_at.push_back(t_s + 1 + CYC_DET);
      det_value.push_back(1'b0);
    end
    if ((events & VSM_EV_SYM) != 0) sym_at.push_back(t_s + 1 + CYC_SYM);
    if ((events & VSM_EV_CFO) != 0) begin
      cfo_at.push_back(t_s + 1 + CYC_CFO);
      cfo_value.push_back(vsm_est_cfo());
      if (source == 2 && frame_idx0 >= 0) begin
        cap_detected = 1'b1;
        cap_boundary = vsm_est_boundary() - frame_idx0;
        cap_cfo = vsm_est_cfo();
      end
    end
  endfunction

  function automatic void tick();
    bit strobe = 1'b0;
    int packed_smp = 0;
    compare();
    clock_count++;
    if (int'(gain) != applied_code) begin
      applied_code = int'(gain);
      agcm_chan_gain(applied_code);
    end
    if (source != 0 && since_strobe >= PACE) begin
      strobe = 1'b1;
      since_strobe = 1;
      if (source == 1) begin
        packed_smp = agcm_chan_sample();
      end else begin
        int word = vsm_gen_sample(frame_pos);
        packed_smp = agcm_chan_sample_of(int'($signed(word[11:0])), int'($signed(word[23:12])),
                                         frame_offset_db);
      end
    end else if (since_strobe < 1000) begin
      since_strobe++;
    end
    smp_valid = strobe;
    smp_i = packed_smp[11:0];
    smp_q = packed_smp[23:12];
    if (det) n_held_clocks++;
    hold_prev2 = hold_prev;
    hold_prev  = det;
    void'(agcm_top_step(
        0, int'(strobe), int'(smp_i), int'(smp_q), int'(enable), int'(det), int'(target), 0, 0
    ));
    if (strobe) begin
      book(int'(smp_i), int'(smp_q), clock_count);
      if (source == 2) begin
        frame_pos++;
        if (frame_pos >= frame_len) source = 0;
      end
    end
  endfunction

  task automatic clocks(input int count);
    repeat (count) begin
      @(negedge clk);
      tick();
    end
  endtask

  // Arm volley_sync between two samples: no strobe from arm_i rising until the arm pulse has
  // passed; its model is armed at the same point of the stream.
  task automatic arm_volley();
    int unsigned saved = source;
    source = 0;
    clocks(int'(PACE));
    @(negedge clk);
    arm = 1'b1;
    tick();
    blackout_until = clock_count + ARM_BLACKOUT;
    det_at.delete();
    det_value.delete();
    sym_at.delete();
    cfo_at.delete();
    cfo_value.delete();
    det_expect = 1'b0;
    vsm_est_arm(THRESH);
    clocks(int'(ARM_KEEPOUT));
    arm = 1'b0;
    source = saved;
  endtask

  // ---------------------------------------------------------------- seed names
  string cases_dir;
  string prefix;

  task automatic read_prefix(input string file);
    string path;
    string line;
    int fd;
    path = {cases_dir, "/", file};
    fd = $fopen(path, "r");
    prefix = "";
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s", path);
      $fatal(1, "cases");
    end
    while (prefix.len() == 0 && $fgets(
        line, fd
    ) > 0) begin
      for (int k = 0; k < line.len(); k++) begin
        byte ch = line.getc(k);
        if (ch == "#") break;
        if (ch > " ") prefix = {prefix, string'(ch)};
      end
    end
    $fclose(fd);
    if (prefix.len() == 0) begin
      $display("TEST FAILED: no seed name in %s", path);
      $fatal(1, "cases");
    end
  endtask

  initial run();

  task automatic run();
    int n_frames = 40;
    int n_ok = 0;
    int n_detected = 0;
    int worst_b = 0;
    real worst_cfo = 0.0;
    int frame_changes_before_det = 0;
    string misses[$];
    rst_n = 1'b0;
    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    arm = 1'b0;
    enable = 1'b0;
    target = LVL_W'(TARGET);
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "../../tests/cases";
    if (!$value$plusargs("frames=%d", n_frames)) n_frames = 40;
    read_prefix("agc_joint_volley.txt");
    if (model_config(0, CFG) == 0) begin
      $display("TEST FAILED: model refuses the configuration");
      $fatal(1, "config");
    end
    agcm_reset(0);
    vsm_est_reset();
    // white noise between the frames
    agcm_chan_init(agcm_seed({prefix, "/stage"}), GAIN_ERR, int'(CFG.gain_init), 50.0, SNR_DB);
    if (agcm_chan_signal(AGCM_SIG_NOISE) == 0) fail("the stage's model refuses noise");
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    enable = 1'b1;  // an input of the clock that tick() drives and steps the model over
    tick();
    for (int frame = 0; frame < n_frames; frame++) begin
      string name = $sformatf("%s-%03d", prefix, frame);
      real cfo_set = -3.5 + 7.0 * real'(vsm_seed({name, "/cfo"})) / 4294967296.0;
      int lead_in = 300 + int'(vsm_seed({name, "/lead-in"}) % 1201);
      int n_taps = 2 + int'(vsm_seed({name, "/taps"}) % 2);
      real level_db = 35.0 + 30.0 * real'(vsm_seed({name, "/level"})) / 4294967296.0;
      real frame_db = 10.0 * $log10(2.0 * FRAME_RMS * FRAME_RMS);
      int truth_b;
      real truth_cfo;
      int b_err;
      real cfo_err;
      int changes_at_frame;
      int gain_at_frame;
      string reason;
      // release any frame held by volley_sync, let the loop settle on noise at the level
      arm_volley();
      agcm_chan_level(level_db);
      source = 1;
      begin
        int settle_end = SETTLE_SAMPLES;
        for (int k = 0; k < settle_end; k++) clocks(int'(PACE));
      end
      frame_len =
          vsm_gen_frame(vsm_seed(name), SNR_DB, cfo_set, FRAME_RMS, lead_in, N_PAYLOAD, n_taps);
      if (frame_len <= 0) begin
        fail($sformatf("%s: no frame generated", name));
        continue;
      end
      truth_b = vsm_gen_boundary();
      truth_cfo = vsm_gen_cfo();
      frame_offset_db = level_db - frame_db;
      frame_pos = 0;
      frame_idx0 = -1;
      cap_detected = 1'b0;
      arm_volley();
      gain_at_frame = int'(gain);
      changes_at_frame = int'(n_changes);
      frame_changes = "";
      source = 2;
      while (source == 2) clocks(1);
      clocks(100 * int'(PACE));  // the last model events reach the outputs
      reason  = "";
      b_err   = 0;
      cfo_err = 0.0;
      if (!cap_detected) begin
        reason = "no estimate";
      end else begin
        n_detected++;
        b_err   = cap_boundary - truth_b;
        cfo_err = real'(cap_cfo) / SPACING_LSB - truth_cfo;
        if ((b_err < 0 ? -b_err : b_err) > worst_b) worst_b = b_err < 0 ? -b_err : b_err;
        if ((cfo_err < 0.0 ? -cfo_err : cfo_err) > worst_cfo)
          worst_cfo = cfo_err < 0.0 ? -cfo_err : cfo_err;
        if (b_err > int'(TIMING_TOL) || b_err < -int'(TIMING_TOL))
          reason = $sformatf("timing %0d samples", b_err);
        if (cfo_err > CFO_TOL || cfo_err < -CFO_TOL)
          reason = {reason, reason.len() > 0 ? ", " : "", $sformatf("offset %.4f sp", cfo_err)};
      end
      if (reason.len() == 0) n_ok++;
      else misses.push_back($sformatf("%s at %.1f dB: %s", name, level_db, reason));
      frame_changes_before_det += int'(n_changes) - changes_at_frame;
      $display(
          "joint %s: input %.1f dB, gain %0d at the frame, lead-in %0d, changes in the frame (codes@sample):%s; truth B %0d cfo %.3f sp, %s B %0d cfo %.4f sp (errors %0d, %.4f)",
          name, level_db, gain_at_frame, lead_in, frame_changes, truth_b, truth_cfo,
          cap_detected ? "estimate" : "no estimate", cap_detected ? cap_boundary : -1,
          real'(cap_cfo) / SPACING_LSB, b_err, cfo_err);
    end
    $display(
        "joint: %0d frames, %0d detected, %0d within %0d samples and %.2f spacings (worst %0d samples, %.4f sp); %0d gain changes in all, %0d during frames (none under hold), %0d clocks under hold",
        n_frames, n_detected, n_ok, TIMING_TOL, CFO_TOL, worst_b, worst_cfo, n_changes,
        frame_changes_before_det, n_held_clocks);
    $display(
        "joint: volley_sync against its model: %0d det_o edges, %0d sym_start_o pulses, %0d offsets checked",
        n_det_edges, n_sym_checked, n_cfo_checked);
    foreach (misses[k]) $display("miss: %s", misses[k]);
    if (n_ok * 100 < 95 * n_frames)
      fail($sformatf("%0d of %0d frames within the tolerances, fewer than 95 %%", n_ok, n_frames));
    if (n_held_clocks == 0 || n_cfo_checked == 0) fail("no frame held the loop");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

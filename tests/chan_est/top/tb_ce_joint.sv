// Joint bench of the receive chain volley_sync -> fft_framer -> chan_est (chan_est
// specification, "Verification"): frames of volley_sync's generator with its fixed
// preamble (element C the same in every frame, so the host loads the reference once),
// one sample stream into volley_sync and the framer, the framer's windows into chan_est,
// chan_est against its clock-by-clock model in every clock. Per frame: the estimate's
// NMSE against the true channel (double-precision estimator), the SNR estimate against
// the truth, and the first four payload symbols equalized by chan_est's estimate, QPSK
// decisions on every active subcarrier. +pulse=vs: volley_sync's pulse and offset drive
// the framer and chan_est; +pulse=truth: the bench drives them from the generator's truth.

module tb_ce_joint
  import vsm_dpi_pkg::*;
  import ce_vsm_pkg::*;
  import cem_dpi_pkg::*;
  import ce_tb_pkg::*;
;

  localparam ff_pkg::ff_cfg_t FF_CFG = ff_pkg::FF_CFG_DEFAULT;
  localparam ce_pkg::ce_cfg_t CE_CFG = ce_pkg::CE_CFG_DEFAULT;
  localparam int HALF_PERIOD = 5;
  localparam int PACE = 16;
  localparam int CP_LEN = 128;  // volley_sync's cp_len and the generator's cyclic prefix
  localparam int SYM = N + CP_LEN;
  localparam int B_OFF = int'(FF_CFG.cp_backoff) < CP_LEN ? int'(FF_CFG.cp_backoff) : CP_LEN;
  localparam int N_PAYLOAD = 4;  // payload symbols a frame, all scored
  localparam int THRESH = 128;
  localparam real FRAME_RMS = 300.0;  // LSB rms per component; a case's rms= overrides it
  localparam real SPACING_LSB = 65536.0;  // cfo LSB per subcarrier spacing
  localparam int SPACING_HALF = 32768;  // half a spacing in cfo LSB
  // the correction's table near a whole spacing: |m| below NEAR_LIM, one entry per four m
  localparam int NEAR_LIM = 352;
  localparam int NEAR_SHIFT = 2;
  localparam real CFO_LSB_CYCLES = 1.0 / 33554432.0;  // 2^-25 cycles per sample
  localparam int REF_MAG = 8192;  // |component| of the loaded reference C_R
  localparam real NMSE_TARGET_DB = -32.0;  // specification, "Targets", at 30 dB
  localparam real NMSE_SNR_DB = 30.0;
  localparam real SNR_TOL_DB = 1.0;
  localparam real OK_FRAMES_PCT = 95.0;
  localparam int ARM_KEEPOUT = 12;
  localparam int DRAIN_CLOCKS = 60_000;
  localparam longint MAX_CLOCKS = 64'd60_000_000;
  localparam int MAX_REPORTED = 40;
  localparam int MAX_ERRORS = 400;

  // ---------------------------------------------------------------- signals
  logic                                clk;
  logic                                rst_n;
  logic                                smp_valid;
  logic signed [ ff_pkg::SAMPLE_W-1:0] smp_i;
  logic signed [ ff_pkg::SAMPLE_W-1:0] smp_q;
  logic                                arm;
  logic                                det;
  logic                                vs_sym_start;
  logic signed [    vs_pkg::CFO_W-1:0] vs_cfo;
  logic                                vs_cfo_valid;
  logic                                frozen;
  logic                                vs_clip;
  logic                                vs_overrun;
  logic        [                  7:0] ro_data;
  logic                                ro_valid;
  logic                                ro_last;
  // the framer's pulse and offset: volley_sync's or the bench's
  logic                                sym_start;
  logic signed [    vs_pkg::CFO_W-1:0] cfo;
  logic                                cfo_valid;
  logic                                chain_enable;
  logic                                tr_sym_start;
  logic signed [    vs_pkg::CFO_W-1:0] tr_cfo;
  logic                                ff_valid;
  logic                                ff_ready;
  logic signed [   ff_pkg::DATA_W-1:0] ff_i;
  logic signed [   ff_pkg::DATA_W-1:0] ff_q;
  logic        [    ff_pkg::BIN_W-1:0] ff_bin;
  logic                                ff_last;
  logic                                ff_kind;
  logic        [    ff_pkg::IDX_W-1:0] ff_index;
  logic        [    ff_pkg::EXP_W-1:0] ff_exp;
  logic                                ff_inverse;
  logic                                ff_overrun;
  logic                                ff_restart;
  logic                                ff_drop;
  logic                                ff_nocfo;
  logic                                ff_abandon;
  logic        [    ff_pkg::CNT_W-1:0] ff_overrun_cnt;
  logic        [    ff_pkg::CNT_W-1:0] ff_restart_cnt;
  logic        [    ff_pkg::CNT_W-1:0] ff_drop_cnt;
  logic        [    ff_pkg::CNT_W-1:0] ff_abandon_cnt;
  logic                                ff_busy;
  logic        [    ff_pkg::IDX_W-1:0] sym_count;
  // chan_est
  logic                                ld_valid;
  logic                                ld_ready;
  logic                                ld_clear;
  logic        [    ce_pkg::BIN_W-1:0] ld_bin;
  logic signed [    ce_pkg::REF_W-1:0] ld_i;
  logic signed [    ce_pkg::REF_W-1:0] ld_q;
  logic                                ld_busy;
  logic                                tbl_complete;
  logic        [   ce_pkg::NBIN_W-1:0] tbl_count;
  logic                                out_valid;
  logic                                out_ready;
  logic signed [   ce_pkg::DATA_W-1:0] out_i;
  logic signed [   ce_pkg::DATA_W-1:0] out_q;
  logic        [    ce_pkg::BIN_W-1:0] out_bin;
  logic                                out_last;
  logic        [   ce_pkg::KIND_W-1:0] out_kind;
  logic        [    ce_pkg::IDX_W-1:0] out_index;
  logic signed [ce_pkg::OUT_EXP_W-1:0] out_exp;
  logic                                out_mask;
  logic                                q_valid;
  logic signed [    ce_pkg::LVL_W-1:0] q_signal;
  logic signed [    ce_pkg::LVL_W-1:0] q_noise;
  logic signed [    ce_pkg::LVL_W-1:0] q_snr;
  logic        [   ce_pkg::NBIN_W-1:0] q_bins;
  logic        [         CEM_NCNT-1:0] flags;
  logic        [    ce_pkg::CNT_W-1:0] counts               [CEM_NCNT];
  logic                                ce_busy;
  bit                                  pulse_from_vs = 1'b1;

  assign sym_start = pulse_from_vs ? vs_sym_start : tr_sym_start;
  assign cfo = pulse_from_vs ? vs_cfo : tr_cfo;
  assign cfo_valid = pulse_from_vs ? vs_cfo_valid : 1'b1;
  // the framer's enable_i, tied high; chan_est reads the framer's inputs on the same nets
  assign chain_enable = 1'b1;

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
      .sym_start_o(vs_sym_start),
      .cfo_o      (vs_cfo),
      .cfo_valid_o(vs_cfo_valid),
      .frozen_o   (frozen),
      .clip_o     (vs_clip),
      .overrun_o  (vs_overrun),
      .ro_data_o  (ro_data),
      .ro_valid_o (ro_valid),
      .ro_last_o  (ro_last)
  );

  fft_framer #(
      .CFG(FF_CFG)
  ) ff (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid_i  (smp_valid),
      .smp_i_i      (smp_i),
      .smp_q_i      (smp_q),
      .sym_start_i  (sym_start),
      .cfo_i        (cfo),
      .cfo_valid_i  (cfo_valid),
      .enable_i     (chain_enable),
      .ref_windows_i(2'd2),
      .sym_count_i  (sym_count),
      .inverse_i    (1'b0),
      .clr_i        (1'b0),
      .out_valid_o  (ff_valid),
      .out_ready_i  (ff_ready),
      .out_i_o      (ff_i),
      .out_q_o      (ff_q),
      .out_bin_o    (ff_bin),
      .out_last_o   (ff_last),
      .out_kind_o   (ff_kind),
      .out_index_o  (ff_index),
      .out_exp_o    (ff_exp),
      .out_inverse_o(ff_inverse),
      .overrun_o    (ff_overrun),
      .restart_o    (ff_restart),
      .drop_o       (ff_drop),
      .nocfo_o      (ff_nocfo),
      .abandon_o    (ff_abandon),
      .overrun_cnt_o(ff_overrun_cnt),
      .restart_cnt_o(ff_restart_cnt),
      .drop_cnt_o   (ff_drop_cnt),
      .abandon_cnt_o(ff_abandon_cnt),
      .busy_o       (ff_busy)
  );

  chan_est #(
      .CFG(CE_CFG)
  ) ce (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid_i      (ff_valid),
      .in_ready_o      (ff_ready),
      .in_i_i          (ff_i),
      .in_q_i          (ff_q),
      .in_bin_i        (ff_bin),
      .in_last_i       (ff_last),
      .in_kind_i       (ff_kind),
      .in_index_i      (ff_index),
      .in_exp_i        (ff_exp),
      .ref_windows_i   (2'd2),
      .sym_start_i     (sym_start),
      .cfo_i           (cfo),
      .cfo_valid_i     (cfo_valid),
      .enable_i        (chain_enable),
      .ld_valid_i      (ld_valid),
      .ld_ready_o      (ld_ready),
      .ld_clear_i      (ld_clear),
      .ld_bin_i        (ld_bin),
      .ld_i_i          (ld_i),
      .ld_q_i          (ld_q),
      .ld_busy_o       (ld_busy),
      .tbl_complete_o  (tbl_complete),
      .tbl_count_o     (tbl_count),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_i_o         (out_i),
      .out_q_o         (out_q),
      .out_bin_o       (out_bin),
      .out_last_o      (out_last),
      .out_kind_o      (out_kind),
      .out_index_o     (out_index),
      .out_exp_o       (out_exp),
      .out_mask_o      (out_mask),
      .q_valid_o       (q_valid),
      .q_signal_o      (q_signal),
      .q_noise_o       (q_noise),
      .q_snr_o         (q_snr),
      .q_bins_o        (q_bins),
      .clr_i           (1'b0),
      .noest_o         (flags[CEM_CNT_NOEST]),
      .single_o        (flags[CEM_CNT_SINGLE]),
      .incomplete_o    (flags[CEM_CNT_INCOMPLETE]),
      .ldframe_o       (flags[CEM_CNT_LDFRAME]),
      .missing_o       (flags[CEM_CNT_MISSING]),
      .noest_cnt_o     (counts[CEM_CNT_NOEST]),
      .single_cnt_o    (counts[CEM_CNT_SINGLE]),
      .incomplete_cnt_o(counts[CEM_CNT_INCOMPLETE]),
      .ldframe_cnt_o   (counts[CEM_CNT_LDFRAME]),
      .missing_cnt_o   (counts[CEM_CNT_MISSING]),
      .busy_o          (ce_busy)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------- bench state
  typedef struct {
    int kind;
    int index;
    int exponent;
    int re[N];
    int im[N];
    bit mask[N];
  } window_t;

  load_drv ldr = new();
  longint clock_count = 0;
  int n_errors = 0;
  int ready_pct = 100;
  string test_name = "joint";
  // the stream source
  bit streaming = 1'b0;
  int frame_len = 0;
  int frame_pos = 0;
  longint strobe_clock = -100;
  int strobe_pos = -1;
  longint prev_strobe_clock = -100;
  int prev_strobe_pos = -1;
  // the frame's pulse, seen or made
  int n_pulses = 0;
  int pulse_s0 = -1;
  int pulse_cfo = 0;
  bit pulse_cfo_valid = 1'b0;
  int truth_s0 = -1;
  longint tr_pulse_clock = -1;
  // chan_est's output windows of the frame, and its quality
  window_t windows[$];
  window_t cur;
  int cur_n = 0;
  bit q_seen = 1'b0;
  int q_snr_seen = 0;
  int q_bins_seen = 0;
  int q_h_seen = 0;  // the model's estimate h at the quality strobe
  // the preamble: element C's symbols, the same in every frame
  int c_bits[N];
  bit have_c = 1'b0;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", clock_count, msg);
    if (n_errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d errors, stopped", n_errors);
      $fatal(1, "errors");
    end
  endfunction

  // chan_est's outputs against its model, every clock.
  function automatic void compare();
    ce_outs_t d;
    string errs[$];
    d.in_ready = ff_ready;
    d.out_valid = out_valid;
    d.out_i = out_i;
    d.out_q = out_q;
    d.out_bin = out_bin;
    d.out_last = out_last;
    d.out_kind = out_kind;
    d.out_index = out_index;
    d.out_exp = out_exp;
    d.out_mask = out_mask;
    d.ld_ready = ld_ready;
    d.ld_busy = ld_busy;
    d.tbl_complete = tbl_complete;
    d.tbl_count = tbl_count;
    d.q_valid = q_valid;
    d.q_signal = q_signal;
    d.q_noise = q_noise;
    d.q_snr = q_snr;
    d.q_bins = q_bins;
    d.flags = flags;
    for (int k = 0; k < CEM_NCNT; k++) d.counts[k] = counts[k];
    d.busy = ce_busy;
    check_outputs(d, errs);
    foreach (errs[k]) fail({"chan_est: ", errs[k]});
  endfunction

  function automatic void take_output();
    if (cur_n == 0) begin
      cur.kind = int'(out_kind);
      cur.index = int'(out_index);
      cur.exponent = int'(out_exp);
    end
    if (cur_n < N) begin
      cur.re[cur_n]   = int'(out_i);
      cur.im[cur_n]   = int'(out_q);
      cur.mask[cur_n] = out_mask;
    end
    cur_n++;
    if (out_last || cur_n >= N) begin
      windows.push_back(cur);
      cur_n = 0;
    end
  endfunction

  // One clock at the negative edge: compare chan_est, take its output, drive the samples,
  // the bench's pulse, the load port and the consumer, and step the model with the
  // inputs chan_est sees in this clock.
  function automatic void tick();
    bit strobe = 1'b0;
    int word = 0;
    bit v_ld;
    load_xfer_t x;
    bit ready_now;
    bit sym_now;
    int cfo_now;
    bit cfo_valid_now;
    if (clock_count > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", clock_count);
      $fatal(1, "watchdog");
    end
    if (rst_n) compare();
    if (rst_n && sym_start === 1'b1) begin
      int s0 = strobe_clock <= clock_count - 2 ? strobe_pos : prev_strobe_pos;
      n_pulses++;
      pulse_s0 = s0;
      pulse_cfo = int'(cfo);
      pulse_cfo_valid = cfo_valid === 1'b1;
    end
    if (rst_n && q_valid === 1'b1) begin
      q_seen = 1'b1;
      q_snr_seen = int'(q_snr);
      q_bins_seen = int'(q_bins);
      q_h_seen = cem_blk_est_h();
    end
    ready_now = ready_pct >= 100 || cem_rng_range(0, 99) < ready_pct;
    if (rst_n && out_valid === 1'b1 && ready_now) take_output();
    // samples
    if (streaming && clock_count - strobe_clock >= PACE) begin
      strobe = 1'b1;
      word = vsm_gen_sample(frame_pos);
      prev_strobe_clock = strobe_clock;
      prev_strobe_pos = strobe_pos;
      strobe_clock = clock_count;
      strobe_pos = frame_pos;
      if (frame_pos == truth_s0) tr_pulse_clock = clock_count + 2;
      frame_pos++;
      if (frame_pos >= frame_len) streaming = 1'b0;
    end
    smp_valid = strobe;
    smp_i = word[11:0];
    smp_q = word[23:12];
    // the bench's pulse: frame cycle 1 of the true s0
    tr_sym_start = clock_count == tr_pulse_clock;
    // the framer's pulse and offset in this clock, from their sources (the nets follow
    // only after this function returns)
    sym_now = pulse_from_vs ? vs_sym_start === 1'b1 : tr_sym_start;
    cfo_now = pulse_from_vs ? int'(vs_cfo) : int'(tr_cfo);
    cfo_valid_now = pulse_from_vs ? vs_cfo_valid === 1'b1 : 1'b1;
    // load port and consumer
    ldr.drive(rst_n && ld_ready === 1'b1, v_ld, x);
    ld_valid = v_ld;
    ld_clear = x.clear;
    ld_bin = 9'(x.bin);
    ld_i = 16'(x.a);
    ld_q = 16'(x.b);
    out_ready = ready_now;
    if (rst_n)
      cem_blk_step(int'(ff_valid === 1'b1), int'($signed(ff_i)), int'($signed(ff_q)), int'(ff_bin),
                   int'(ff_last), int'(ff_kind), int'(ff_index), int'(ff_exp), 2, int'(v_ld),
                   int'(x.clear), x.bin, x.a, x.b, int'(ready_now), 0, int'(sym_now), cfo_now,
                   int'(cfo_valid_now), int'(chain_enable === 1'b1));
    clock_count++;
  endfunction

  task automatic clocks(input int count);
    repeat (count) begin
      @(negedge clk);
      tick();
    end
  endtask

  task automatic arm_volley();
    bit saved = streaming;
    streaming = 1'b0;
    clocks(PACE);
    arm = 1'b1;
    clocks(ARM_KEEPOUT);
    arm = 1'b0;
    streaming = saved;
  endtask

  // Reset of the three blocks (and chan_est's model) in operation.
  task automatic reset_all();
    bit saved = streaming;
    streaming = 1'b0;
    clocks(2);
    @(negedge clk);
    rst_n = 1'b0;
    cem_blk_reset();
    clock_count++;
    repeat (3) begin
      @(negedge clk);
      clock_count++;
    end
    @(negedge clk);
    rst_n = 1'b1;
    tick();
    cur_n = 0;
    clocks(4);
    streaming = saved;
  endtask

  // The reference as a host loads it: C_R,k = REF_MAG (+-1 +-j) from element C's QPSK
  // symbols, 0 on the unused bins.
  task automatic load_reference();
    ldr.flush();
    for (int k = 0; k < N; k++) begin
      load_xfer_t x;
      x.clear = 1'b0;
      x.bin = k;
      x.a = c_bits[k] < 0 ? 0 : ((c_bits[k] & 1) != 0 ? -REF_MAG : REF_MAG);
      x.b = c_bits[k] < 0 ? 0 : ((c_bits[k] & 2) != 0 ? -REF_MAG : REF_MAG);
      ldr.queue.push_back(x);
    end
    while (!(ldr.idle() && ld_ready === 1'b1 && tbl_complete === 1'b1)) clocks(1);
  endtask

  // ---------------------------------------------------------------- case list
  // One frame a line: its seed name, then optional key=value fields: cfo= (spacings,
  // else drawn from the name in -3.5 .. +3.5), snr= (dB, default 30), taps= (1 .. 4,
  // else drawn from the name), rms= (the generator's LSB rms per component, default
  // FRAME_RMS). A name starting with "reset-" is cut by a reset of the three blocks
  // inside element C and not scored.
  string names[$];
  real cfo_fixed[$];
  bit cfo_given[$];
  real snr_of[$];
  int taps_of[$];
  real rms_of[$];

  task automatic read_list(input string list);
    string dir;
    string path;
    string line;
    int fd;
    if (!$value$plusargs("cases=%s", dir)) dir = "tests/cases";
    path = {dir, "/", list, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: case list %s not readable", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      string tok[$];
      string t;
      real value;
      int ivalue;
      t = "";
      for (int pos = 0; pos < line.len(); pos++) begin
        if (line[pos] == "#") break;
        if (line[pos] == " " || line[pos] == "\t" || line[pos] == "\n" || line[pos] == "\r") begin
          if (t.len() > 0) tok.push_back(t);
          t = "";
        end else t = {t, line.substr(pos, pos)};
      end
      if (t.len() > 0) tok.push_back(t);
      if (tok.size() == 0) continue;
      names.push_back(tok[0]);
      cfo_given.push_back(1'b0);
      cfo_fixed.push_back(0.0);
      snr_of.push_back(30.0);
      taps_of.push_back(0);
      rms_of.push_back(FRAME_RMS);
      for (int k = 1; k < tok.size(); k++) begin
        if ($sscanf(tok[k], "cfo=%f", value) == 1) begin
          cfo_given[$] = 1'b1;
          cfo_fixed[$] = value;
        end else if ($sscanf(tok[k], "snr=%f", value) == 1) snr_of[$] = value;
        else if ($sscanf(tok[k], "taps=%d", ivalue) == 1) taps_of[$] = ivalue;
        else if ($sscanf(tok[k], "rms=%f", value) == 1 && value > 0.0) rms_of[$] = value;
        else $fatal(1, "TEST FAILED: %s: unparsed field %s", path, tok[k]);
      end
    end
    $fclose(fd);
    if (names.size() == 0) $fatal(1, "TEST FAILED: case list %s is empty", path);
  endtask

  // ---------------------------------------------------------------- one frame
  int n_scored = 0;
  int n_ok = 0;
  int n_dec_scored = 0;  // frames at 30 dB, where the decisions have their target
  int n_nmse_scored = 0;
  int lvl_n[int];
  real lvl_sum[int];
  real lvl_worst[int];
  int n_nmse_ok = 0;
  int n_snr_ok = 0;
  int n_snr_scored = 0;
  int n_h_table = 0;  // frames whose h comes from the near-whole-spacing table
  real nmse_sum_db = 0.0;
  real nmse_worst_db = -999.0;
  real snr_err_worst = 0.0;
  int n_decisions = 0;
  int n_decision_errors = 0;
  string misses[$];

  task automatic run_frame(input int fi);
    string name = names[fi];
    bit reset_frame = name.substr(0, 5) == "reset-";
    int unsigned seed = vsm_seed(name);
    real cfo_set = cfo_given[fi] ? cfo_fixed[fi] : -3.5 + 7.0 * real'(vsm_seed(
        {name, "/cfo"}
    )) / 4294967296.0;
    real snr_db = snr_of[fi];
    real rms = rms_of[fi];
    int lead_in = 300 + int'(vsm_seed({name, "/lead-in"}) % 1201);
    int n_taps = taps_of[fi] > 0 ? taps_of[fi] : 1 + int'(vsm_seed({name, "/taps"}) % 4);
    int truth_b;
    real f_true;
    real f_est;
    int b_est;
    int tau;
    int frame_errors;
    int drops0 = int'(ff_drop_cnt);
    int abandons0 = int'(ff_abandon_cnt);
    int ev0[CEM_NCNT];
    real err_sum = 0.0;
    real h_pow = 0.0;
    real nmse_db;
    real snr_true;
    real snr_est;
    int dec_errors = 0;
    int n_dec = 0;
    real evm_sum = 0.0;
    string reason = "";
    window_t est;
    for (int k = 0; k < CEM_NCNT; k++) ev0[k] = int'(counts[k]);
    frame_len = vsm_gen_frame(seed, snr_db, cfo_set, rms, lead_in, N_PAYLOAD, n_taps);
    if (frame_len <= 0) begin
      fail($sformatf("%s: no frame generated", name));
      return;
    end
    // the fixed preamble: element C the same as the loaded reference
    for (int k = 0; k < N; k++)
      if (vsm_gen_symbol(0, k) != c_bits[k]) begin
        fail($sformatf("%s: element C differs from the fixed preamble at bin %0d", name, k));
        break;
      end
    truth_b = vsm_gen_boundary();
    f_true = vsm_gen_cfo() / real'(N);
    truth_s0 = pulse_from_vs ? -1 : truth_b + SYM;
    tr_cfo = 20'($rtoi(f_true / CFO_LSB_CYCLES + (f_true >= 0.0 ? 0.5 : -0.5)));
    sym_count = ff_pkg::IDX_W'(N_PAYLOAD);
    frame_errors = n_errors;
    if (pulse_from_vs) arm_volley();
    n_pulses = 0;
    pulse_s0 = -1;
    windows = {};
    q_seen = 1'b0;
    frame_pos = 0;
    streaming = 1'b1;
    while (streaming) begin
      clocks(1);
      if (reset_frame && frame_pos == truth_b - 700) begin
        reset_all();
        reset_frame = 1'b0;
        lead_in = -1;
      end
    end
    begin
      int waited = 0;
      while ((ff_busy || ce_busy || out_valid || cur_n != 0) && waited < DRAIN_CLOCKS) begin
        clocks(1);
        waited++;
      end
      clocks(64);
      if (ff_busy || ce_busy || out_valid)
        fail($sformatf("%s: the chain still busy after the frame", name));
    end
    if (lead_in < 0) begin
      // cut by a reset: chan_est lost its table; nothing of the frame may come out
      if (windows.size() != 0)
        fail($sformatf("%s: %0d windows after a reset before the boundary", name, windows.size()));
      $display("ce_joint %s: reset in element C, %0d pulses, %0d windows; table reloaded", name,
               n_pulses, windows.size());
      load_reference();
      return;
    end
    n_scored++;
    if (n_pulses != 1 || pulse_s0 < 0) begin
      misses.push_back($sformatf("%s: %0d pulses", name, n_pulses));
      fail($sformatf("%s: %0d pulses", name, n_pulses));
      return;
    end
    b_est = pulse_s0 - SYM;
    tau   = b_est - truth_b;
    f_est = real'(pulse_cfo) * CFO_LSB_CYCLES;
    if (int'(ff_drop_cnt) != drops0 || int'(ff_abandon_cnt) != abandons0)
      fail($sformatf(
           "%s: the framer dropped %0d and abandoned %0d windows",
           name,
           int'(ff_drop_cnt) - drops0,
           int'(ff_abandon_cnt) - abandons0
           ));
    for (int k = 0; k < CEM_NCNT; k++)
      if (int'(counts[k]) != ev0[k]) fail($sformatf("%s: chan_est event %0d counted", name, k));
    if (windows.size() != 1 + N_PAYLOAD || windows[0].kind != CEM_KIND_EST ||
        windows[0].index != 2) begin
      fail($sformatf(
           "%s: %0d windows out of chan_est, not the estimate and %0d payloads",
           name,
           windows.size(),
           N_PAYLOAD
           ));
      misses.push_back($sformatf("%s: windows", name));
      return;
    end
    est = windows[0];
    // the truth: both copies' noise-free bins through the double-precision estimator
    cem_truth_clear();
    for (int d = 0; d < 8; d++) begin
      real tr, ti;
      vsm_gen_tap(d, tr, ti);
      cem_truth_tap(d, tr, ti);
    end
    for (int k = 0; k < N; k++) cem_truth_sym(k, c_bits[k]);
    cem_truth_frame(rms * $sqrt(2.0), f_true, f_est, longint'(truth_b), longint'(b_est), B_OFF);
    for (int k = 0; k < N; k++) begin
      real y0r, y0i, y1r, y1i, yr, yi, cr, ci, cc, hr, hi, er, ei;
      real scale = 2.0 ** est.exponent;
      if (c_bits[k] < 0) begin
        if (!est.mask[k]) fail($sformatf("%s: unused bin %0d not masked", name, k));
        continue;
      end
      if (est.mask[k]) fail($sformatf("%s: used bin %0d masked", name, k));
      cem_truth_ref(0, k, y0r, y0i);
      cem_truth_ref(1, k, y1r, y1i);
      yr = 0.5 * (y0r + y1r);
      yi = 0.5 * (y0i + y1i);
      cr = (c_bits[k] & 1) != 0 ? -REF_MAG : REF_MAG;
      ci = (c_bits[k] & 2) != 0 ? -REF_MAG : REF_MAG;
      cc = cr * cr + ci * ci;
      // H = Y / C_R
      hr = (yr * cr + yi * ci) / cc;
      hi = (yi * cr - yr * ci) / cc;
      er = real'(est.re[k]) * scale - hr;
      ei = real'(est.im[k]) * scale - hi;
      err_sum += er * er + ei * ei;
      h_pow += hr * hr + hi * hi;
    end
    nmse_db = 10.0 * $log10(err_sum / h_pow + 1e-30);
    // the NMSE target is the specification's at 30 dB
    if (snr_db == NMSE_SNR_DB) begin
      n_nmse_scored++;
      nmse_sum_db += nmse_db;
      if (nmse_db > nmse_worst_db) nmse_worst_db = nmse_db;
      if (nmse_db <= NMSE_TARGET_DB) n_nmse_ok++;
      else reason = $sformatf("NMSE %.2f dB", nmse_db);
    end
    // SNR estimate against the truth of the used bins
    snr_true = cem_truth_snr_db(snr_db);
    snr_est  = real'(q_snr_seen) / 16.0;
    if (!q_seen) reason = {reason, reason.len() > 0 ? ", " : "", "no quality strobe"};
    else begin
      // the correction's h, of the frame's pulse (chan_est specification, "Bit-true
      // arithmetic", the framer's share of D): near a whole spacing the table's entry of
      // |m|, m the offset's low 16 bits signed; elsewhere f (128 - f) of the step
      // fraction f, the low 7 bits
      int step_f = pulse_cfo & 127;
      int frac_m = pulse_cfo & 16'hffff;
      int h_due;
      if (frac_m >= SPACING_HALF) frac_m -= 2 * SPACING_HALF;
      if (frac_m < 0) frac_m = -frac_m;
      h_due = frac_m < NEAR_LIM ? cem_hw_near(frac_m >> NEAR_SHIFT) : step_f * (128 - step_f);
      if (!pulse_cfo_valid) h_due = 0;
      else if (frac_m < NEAR_LIM) n_h_table++;
      if (q_h_seen != h_due)
        fail($sformatf(
             "%s: the model's estimate h %0d, the frame's offset %0d gives %0d",
             name,
             q_h_seen,
             pulse_cfo,
             h_due
             ));
      n_snr_scored++;
      if ((snr_est - snr_true) > snr_err_worst || (snr_true - snr_est) > snr_err_worst)
        snr_err_worst = snr_est > snr_true ? snr_est - snr_true : snr_true - snr_est;
      if (snr_est - snr_true <= SNR_TOL_DB && snr_true - snr_est <= SNR_TOL_DB) n_snr_ok++;
      else
        reason = {
          reason, reason.len() > 0 ? ", " : "", $sformatf("SNR off by %.2f dB", snr_est - snr_true)
        };
      begin
        int lvl = $rtoi(snr_db + 0.5);
        if (!lvl_n.exists(lvl)) begin
          lvl_n[lvl] = 0;
          lvl_sum[lvl] = 0.0;
          lvl_worst[lvl] = 0.0;
        end
        lvl_n[lvl]++;
        lvl_sum[lvl] += snr_est - snr_true;
        if ((snr_est - snr_true) * (snr_est - snr_true) > lvl_worst[lvl] * lvl_worst[lvl])
          lvl_worst[lvl] = snr_est - snr_true;
      end
    end
    // payload: equalized by chan_est's estimate, QPSK decisions on every used bin
    for (int m = 1; m <= N_PAYLOAD; m++) begin
      window_t pay = windows[m];
      real ps = 2.0 ** pay.exponent;
      real hs = 2.0 ** est.exponent;
      if (pay.kind != CEM_KIND_PAY || pay.index != m) begin
        fail($sformatf("%s: window %0d kind %0d index %0d", name, m, pay.kind, pay.index));
        continue;
      end
      for (int k = 0; k < N; k++) begin
        int bits = vsm_gen_symbol(m, k);
        real yr, yi, hr, hi, hh, zr, zi;
        if (bits < 0 || c_bits[k] < 0) continue;
        yr = real'(pay.re[k]) * ps;
        yi = real'(pay.im[k]) * ps;
        hr = real'(est.re[k]) * hs;
        hi = real'(est.im[k]) * hs;
        hh = hr * hr + hi * hi;
        if (hh <= 0.0) begin
          dec_errors++;
          n_dec++;
          continue;
        end
        // Z = Y / Ĥ, scaled by the reference's magnitude to +-1 +-j
        zr = (yr * hr + yi * hi) / hh / real'(REF_MAG);
        zi = (yi * hr - yr * hi) / hh / real'(REF_MAG);
        n_dec++;
        if ((zr < 0.0) != ((bits & 1) != 0) || (zi < 0.0) != ((bits & 2) != 0)) dec_errors++;
        evm_sum += (zr - ((bits & 1) != 0 ? -1.0 : 1.0)) ** 2 + (zi - ((bits & 2) != 0 ? -1.0 : 1.0))
            ** 2;
      end
    end
    n_decisions += n_dec;
    n_decision_errors += dec_errors;
    if (n_dec != N_PAYLOAD * cem_truth_used())
      reason = {reason, reason.len() > 0 ? ", " : "", $sformatf("%0d decisions", n_dec)};
    if (dec_errors != 0 && snr_db == NMSE_SNR_DB)
      reason = {reason, reason.len() > 0 ? ", " : "", $sformatf("%0d decision errors", dec_errors)};
    if (n_errors != frame_errors) reason = {reason, reason.len() > 0 ? ", " : "", "checks failed"};
    if (snr_db == NMSE_SNR_DB && dec_errors == 0 && n_dec == N_PAYLOAD * cem_truth_used() &&
        n_errors == frame_errors)
      n_ok++;
    if (snr_db == NMSE_SNR_DB) n_dec_scored++;
    if (reason.len() > 0) misses.push_back($sformatf("%s: %s", name, reason));
    $display(
        "ce_joint %s: snr %.1f dB, rms %.0f, offset %.8f sp (fraction %0d/65536, step fraction %0d/128, h %0d), %0d taps | timing %0d, offset error %.5f sp | NMSE %.2f dB | SNR est %.2f dB, truth %.2f dB (error %.2f) | decisions %0d errors of %0d, EVM %.1f dB | %s",
        name, snr_db, rms, vsm_gen_cfo(), int'($signed(16'(pulse_cfo))), pulse_cfo & 127, q_h_seen,
        n_taps, tau, (f_est - f_true) * real'(N), nmse_db, snr_est, snr_true, snr_est - snr_true,
        dec_errors, n_dec, 10.0 * $log10(evm_sum / real'(n_dec > 0 ? 2 * n_dec : 1) + 1e-30),
        reason.len() == 0 ? "ok" : reason);
  endtask

  // ---------------------------------------------------------------- main
  initial run();

  task automatic run();
    string mode;
    string list;
    rst_n = 1'b0;
    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    arm = 1'b0;
    tr_sym_start = 1'b0;
    tr_cfo = '0;
    out_ready = 1'b1;
    ld_valid = 1'b0;
    ld_clear = 1'b0;
    ld_bin = '0;
    ld_i = '0;
    ld_q = '0;
    sym_count = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "joint";
    if (!$value$plusargs("list=%s", list)) list = {"ce_", test_name};
    if (!$value$plusargs("pulse=%s", mode)) mode = "vs";
    pulse_from_vs = mode != "truth";
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 100;
    read_list(list);
    $display("ce_%s: %0d frames from %s, pulse from %s, consumer ready %0d %%, back-off %0d",
             test_name, names.size(), list, pulse_from_vs ? "volley_sync" : "the truth", ready_pct,
             B_OFF);
    cem_rng_seed(cem_seed({"ce_", test_name, "/consumer"}));
    begin
      string pre[$];
      ce_tb_pkg::read_cases("ce_preamble", pre);
      vsm_gen_fixed_preamble(1, vsm_seed(pre[0]));
      // element C of the fixed preamble, from a frame of the generator
      void'(vsm_gen_frame(vsm_seed({pre[0], "/probe"}), 30.0, 0.0, FRAME_RMS, 0, 0, 1));
    end
    for (int k = 0; k < N; k++) c_bits[k] = vsm_gen_symbol(0, k);
    cem_blk_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    tick();
    load_reference();
    foreach (names[fi]) run_frame(fi);
    $display(
        "ce_%s: %0d frames scored; at 30 dB: NMSE within %.1f dB in %0d of %0d, mean %.2f dB, worst %.2f dB; SNR estimate within %.1f dB in %0d of %0d, worst error %.2f dB; decisions error-free in %0d of %0d frames at 30 dB (target %.0f %%), %0d errors of %0d decisions",
        test_name, n_scored, NMSE_TARGET_DB, n_nmse_ok, n_nmse_scored,
        n_nmse_scored > 0 ? nmse_sum_db / n_nmse_scored : 0.0, nmse_worst_db, SNR_TOL_DB, n_snr_ok,
        n_snr_scored, snr_err_worst, n_ok, n_dec_scored, OK_FRAMES_PCT, n_decision_errors,
        n_decisions);
    foreach (lvl_n[lvl])
      $display(
          "ce_%s: SNR %0d dB: %0d frames, mean error %.2f dB, worst %.2f dB (target +-%.1f)",
          test_name,
          lvl,
          lvl_n[lvl],
          lvl_sum[lvl] / lvl_n[lvl],
          lvl_worst[lvl],
          SNR_TOL_DB
      );
    $display("ce_%s: %0d frames with h from the near-whole-spacing table", test_name, n_h_table);
    foreach (misses[k]) $display("miss: %s", misses[k]);
    if (n_scored == 0) fail("no frame scored");
    // the SNR list holds frames near a whole spacing, where the table's h applies
    if (test_name == "snr" && n_h_table == 0) fail("no frame with h from the table");
    // Each half of the joint test scores at least 25 frames at 30 dB (50 in all).
    if (test_name == "joint" && n_dec_scored < 25) fail("fewer than 25 frames scored at 30 dB");
    if (n_nmse_ok != n_nmse_scored) fail("NMSE above its target in a frame at 30 dB");
    if (n_dec_scored > 0 && 100.0 * real'(n_ok) < OK_FRAMES_PCT * real'(n_dec_scored))
      fail("too few frames with error-free decisions");
    if (n_snr_ok != n_scored) fail("SNR estimate off by more than 1 dB in a frame");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

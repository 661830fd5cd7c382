// Joint bench of fft_framer with volley_sync (fft_framer specification, "Verification",
// ff_top_vs): one sample stream feeds both blocks, volley_sync's sym_start_o, cfo_o and
// cfo_valid_o drive the framer. Frames from volley_sync's generator; the payload windows,
// equalized by the true channel, the timing error, the back-off and the residual offset,
// must give error-free QPSK decisions on the used subcarriers.

module tb_ff_top_vs
  import vsm_dpi_pkg::*;
;

  localparam ff_pkg::ff_cfg_t CFG = ff_pkg::FF_CFG_DEFAULT;
  localparam int HALF_PERIOD = 5;
  localparam int PACE = 16;
  localparam int N = 512;
  localparam int CP_LEN = 128;  // volley_sync's cp_len and the generator's cyclic prefix
  localparam int SYM = N + CP_LEN;
  // every window starts B_OFF = min(cp_backoff, cp_len) samples before its nominal place
  // (specification, "Windows, ring and buffers")
  localparam int B_OFF = int'(CFG.cp_backoff) < CP_LEN ? int'(CFG.cp_backoff) : CP_LEN;
  localparam int USED = 200;  // subcarriers +-1 .. +-USED (specification, "Reference model")
  localparam int MAX_TAPS_DELAY = 7;
  localparam int MAX_PAYLOAD = 5;
  localparam int THRESH = 128;  // |P| > R / 2, volley_sync's target test
  localparam real SNR_DB = 30.0;
  localparam real FRAME_RMS = 300.0;
  localparam real SPACING_LSB = 65536.0;  // cfo_o LSB per subcarrier spacing
  localparam real CFO_LSB_CYCLES = 1.0 / 33554432.0;  // 2^-25 cycles per sample
  localparam real PI = 3.14159265358979323846;
  localparam real CHAN_ERR_DB = -20.0;  // channel of element C against the taps, at most
  localparam int ARM_KEEPOUT = 12;  // clocks after arm_i rises before a strobe
  localparam int DRAIN_CLOCKS = 40_000;  // after a frame: the backlog leaves in 6 x 4,666
  localparam longint MAX_CLOCKS = 64'd40_000_000;
  localparam int MAX_REPORTED = 40;

  // ---------------------------------------------------------------- the generator's PRNG
  // xoshiro256** seeded through splitmix64 (specification, "Reference model", Random
  // numbers), to regenerate the frame's transmitted symbols and taps in their draw order.
  class xoshiro;
    longint unsigned s[4];

    static function longint unsigned rotl(input longint unsigned x, input int k);
      return (x << k) | (x >> (64 - k));
    endfunction

    function void seed(input longint unsigned value);
      longint unsigned sm = value;
      for (int i = 0; i < 4; i++) begin
        longint unsigned z;
        sm += 64'h9e3779b97f4a7c15;
        z = sm;
        z = (z ^ (z >> 30)) * 64'hbf58476d1ce4e5b9;
        z = (z ^ (z >> 27)) * 64'h94d049bb133111eb;
        s[i] = z ^ (z >> 31);
      end
    endfunction

    function longint unsigned next();
      longint unsigned result = rotl(s[1] * 5, 7) * 9;
      longint unsigned shifted = s[1] << 17;
      s[2] ^= s[0];
      s[3] ^= s[1];
      s[1] ^= s[2];
      s[0] ^= s[3];
      s[2] ^= shifted;
      s[3] = rotl(s[3], 45);
      return result;
    endfunction

    function real uniform();
      return real'(longint'(next() >> 11)) / 9007199254740992.0;
    endfunction
  endclass

  // One delivered window.
  class window_c;
    int kind;
    int index;
    int exponent;
    int re[N];
    int im[N];
  endclass

  // ---------------------------------------------------------------- signals
  logic                               clk;
  logic                               rst_n;
  logic                               smp_valid;
  logic signed [ff_pkg::SAMPLE_W-1:0] smp_i;
  logic signed [ff_pkg::SAMPLE_W-1:0] smp_q;
  logic                               arm;
  logic                               det;
  logic                               sym_start;
  logic signed [   vs_pkg::CFO_W-1:0] cfo;
  logic                               cfo_valid;
  logic                               frozen;
  logic                               vs_clip;
  logic                               vs_overrun;
  logic        [                 7:0] ro_data;
  logic                               ro_valid;
  logic                               ro_last;
  logic                               out_valid;
  logic                               out_ready;
  logic signed [  ff_pkg::DATA_W-1:0] out_i;
  logic signed [  ff_pkg::DATA_W-1:0] out_q;
  logic        [   ff_pkg::BIN_W-1:0] out_bin;
  logic                               out_last;
  logic                               out_kind;
  logic        [   ff_pkg::IDX_W-1:0] out_index;
  logic        [   ff_pkg::EXP_W-1:0] out_exp;
  logic                               out_inverse;
  logic                               ff_overrun;
  logic                               ff_restart;
  logic                               ff_drop;
  logic                               ff_nocfo;
  logic                               ff_abandon;
  logic        [   ff_pkg::CNT_W-1:0] overrun_cnt;
  logic        [   ff_pkg::CNT_W-1:0] restart_cnt;
  logic        [   ff_pkg::CNT_W-1:0] drop_cnt;
  logic        [   ff_pkg::CNT_W-1:0] abandon_cnt;
  logic                               ff_busy;
  logic        [   ff_pkg::IDX_W-1:0] sym_count;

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

  fft_framer #(
      .CFG(CFG)
  ) ff (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid_i  (smp_valid),
      .smp_i_i      (smp_i),
      .smp_q_i      (smp_q),
      .sym_start_i  (sym_start),
      .cfo_i        (cfo),
      .cfo_valid_i  (cfo_valid),
      .enable_i     (1'b1),
      .ref_windows_i(2'd2),
      .sym_count_i  (sym_count),
      .inverse_i    (1'b0),
      .clr_i        (1'b0),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready),
      .out_i_o      (out_i),
      .out_q_o      (out_q),
      .out_bin_o    (out_bin),
      .out_last_o   (out_last),
      .out_kind_o   (out_kind),
      .out_index_o  (out_index),
      .out_exp_o    (out_exp),
      .out_inverse_o(out_inverse),
      .overrun_o    (ff_overrun),
      .restart_o    (ff_restart),
      .drop_o       (ff_drop),
      .nocfo_o      (ff_nocfo),
      .abandon_o    (ff_abandon),
      .overrun_cnt_o(overrun_cnt),
      .restart_cnt_o(restart_cnt),
      .drop_cnt_o   (drop_cnt),
      .abandon_cnt_o(abandon_cnt),
      .busy_o       (ff_busy)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------- bench state
  longint clock_count = 0;  // the clock whose negative edge tick() runs in
  int n_errors = 0;
  xoshiro consumer_rng = new();
  int ready_pct = 100;
  // stream source: 0 none, 1 the generated frame
  int source = 0;
  int frame_len = 0;
  int frame_pos = 0;
  longint strobe_clock = -100;  // clock of the latest strobe
  int strobe_pos = -1;  // its stream index
  longint prev_strobe_clock = -100;
  int prev_strobe_pos = -1;
  int frame_idx0 = -1;  // volley_sync model index of stream sample 0
  // what volley_sync showed and its model booked in this frame
  int n_pulses = 0;
  int pulse_s0 = -1;  // stream index of the pulse's sample
  int pulse_cfo = 0;
  bit pulse_cfo_valid = 1'b0;
  int pulse_cycle = -1;
  bit model_estimated = 1'b0;
  int model_b = 0;
  int model_cfo = 0;
  // output windows of this frame
  window_c windows[$];
  window_c cur_win;
  int cur_n = 0;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  // Outputs of clock clock_count, then the inputs of that clock.
  function automatic void tick();
    bit strobe = 1'b0;
    int word = 0;
    if (clock_count > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", clock_count);
      $fatal(1, "watchdog");
    end
    if (rst_n && sym_start === 1'b1) begin
      // the pulse refers to the last sample presented in an earlier clock: strobed at
      // least two clocks before
      int s0 = strobe_clock <= clock_count - 2 ? strobe_pos : prev_strobe_pos;
      longint s0_clock = strobe_clock <= clock_count - 2 ? strobe_clock : prev_strobe_clock;
      n_pulses++;
      pulse_s0 = s0;
      pulse_cfo = int'(cfo);
      pulse_cfo_valid = cfo_valid;
      pulse_cycle = int'(clock_count - s0_clock - 1);
    end
    out_ready = int'(consumer_rng.next() % 100) < ready_pct;
    if (rst_n && out_valid === 1'b1 && out_ready) take_output();
    if (source == 1 && clock_count - strobe_clock >= PACE) begin
      strobe = 1'b1;
      word = vsm_gen_sample(frame_pos);
      prev_strobe_clock = strobe_clock;
      prev_strobe_pos = strobe_pos;
      strobe_clock = clock_count;
      strobe_pos = frame_pos;
    end
    smp_valid = strobe;
    smp_i = word[11:0];
    smp_q = word[23:12];
    if (strobe) begin
      book(int'($signed(word[11:0])), int'($signed(word[23:12])));
      frame_pos++;
      if (frame_pos >= frame_len) source = 0;
    end
    clock_count++;
  endfunction

  // volley_sync's model takes every accepted sample; its estimate is the check of the
  // RTL's boundary and offset.
  function automatic void book(input int value_i, input int value_q);
    int idx = vsm_est_push(value_i, value_q);
    int events = vsm_est_events(idx);
    if (frame_pos == 0) frame_idx0 = idx;
    if ((events & VSM_EV_CFO) != 0 && frame_idx0 >= 0) begin
      model_estimated = 1'b1;
      model_b = vsm_est_boundary() - frame_idx0;
      model_cfo = vsm_est_cfo();
    end
  endfunction

  function automatic void take_output();
    if (cur_n == 0) begin
      cur_win = new();
      cur_win.kind = int'(out_kind);
      cur_win.index = int'(out_index);
      cur_win.exponent = int'(out_exp);
    end else if (int'(out_kind) != cur_win.kind || int'(out_index) != cur_win.index ||
                 int'(out_exp) != cur_win.exponent) begin
      fail($sformatf("meta changed inside a window at bin %0d", out_bin));
    end
    if (int'(out_bin) != cur_n) fail($sformatf("bin %0d where %0d was due", out_bin, cur_n));
    if (out_last !== (cur_n == N - 1)) fail($sformatf("out_last_o %b at bin %0d", out_last, cur_n));
    if (out_inverse !== 1'b0) fail("out_inverse_o set on a forward window");
    if (cur_n < N) begin
      cur_win.re[cur_n] = int'(out_i);
      cur_win.im[cur_n] = int'(out_q);
    end
    cur_n++;
    if (out_last || cur_n >= N) begin
      windows.push_back(cur_win);
      cur_n = 0;
    end
  endfunction

  task automatic clocks(input int count);
    repeat (count) begin
      @(negedge clk);
      tick();
    end
  endtask

  // Arm volley_sync between two samples (as its top-level bench does): no strobe from arm_i
  // rising until the arm pulse has passed; its model is armed at the same point.
  task automatic arm_volley();
    int saved = source;
    source = 0;
    clocks(PACE);
    arm = 1'b1;
    vsm_est_arm(THRESH);
    clocks(ARM_KEEPOUT);
    arm = 1'b0;
    source = saved;
  endtask

  // Reset in operation: both blocks and volley_sync's model.
  task automatic reset_both();
    int saved = source;
    source = 0;
    clocks(2);
    rst_n = 1'b0;
    clocks(4);
    rst_n = 1'b1;
    vsm_est_reset();
    cur_n = 0;
    clocks(4);
    source = saved;
  endtask

  // ---------------------------------------------------------------- the frame's truth
  // Transmitted QPSK signs (+1 or -1 per rail, 0 off the used subcarriers) by bin, element
  // C and payload symbols, and the taps, regenerated in the generator's draw order: short
  // symbol (24 subcarriers), element C, payload 1 .. n, taps.
  int c_re[N];
  int c_im[N];
  int pay_re[MAX_PAYLOAD][N];
  int pay_im[MAX_PAYLOAD][N];
  real tap_re[MAX_TAPS_DELAY+1];
  real tap_im[MAX_TAPS_DELAY+1];
  real chan_re[N];
  real chan_im[N];

  function automatic void draw_symbol(input xoshiro rng, input int band, output int sr[N],
                                      output int si[N]);
    for (int k = 0; k < N; k++) begin
      sr[k] = 0;
      si[k] = 0;
    end
    for (int k = -band; k <= band; k++) begin
      longint unsigned bits;
      int bin;
      if (k == 0) continue;
      bits = rng.next() >> 62;
      bin = (k + N) % N;
      sr[bin] = bits[0] ? -1 : 1;
      si[bin] = bits[1] ? -1 : 1;
    end
  endfunction

  function automatic void regenerate(input int unsigned seed, input int n_payload,
                                     input int n_taps);
    xoshiro rng = new();
    int short_re[N];
    int short_im[N];
    int used[MAX_TAPS_DELAY+1];
    real amp = 1.0;
    real power = 0.0;
    rng.seed(longint'(seed));
    draw_symbol(rng, 12, short_re, short_im);
    draw_symbol(rng, USED, c_re, c_im);
    for (int m = 0; m < n_payload; m++) draw_symbol(rng, USED, pay_re[m], pay_im[m]);
    for (int d = 0; d <= MAX_TAPS_DELAY; d++) begin
      used[d]   = 0;
      tap_re[d] = 0.0;
      tap_im[d] = 0.0;
    end
    used[0] = 1;
    for (int k = 0; k < n_taps; k++) begin
      int  d = 0;
      real phase;
      if (k > 0) begin
        do d = 1 + int'(rng.next() % 64'(MAX_TAPS_DELAY)); while (used[d] != 0);
        used[d] = 1;
      end
      phase = 2.0 * PI * rng.uniform();
      tap_re[d] = amp * $cos(phase);
      tap_im[d] = amp * $sin(phase);
      power += amp * amp;
      amp *= 0.5;
    end
    for (int d = 0; d <= MAX_TAPS_DELAY; d++) begin
      tap_re[d] /= $sqrt(power);
      tap_im[d] /= $sqrt(power);
    end
    // frequency response H(k) = sum_d h[d] e^(-j 2 pi k d / N)
    for (int k = 0; k < N; k++) begin
      chan_re[k] = 0.0;
      chan_im[k] = 0.0;
      for (int d = 0; d <= MAX_TAPS_DELAY; d++) begin
        real w = -2.0 * PI * real'(k * d) / real'(N);
        chan_re[k] += tap_re[d] * $cos(w) - tap_im[d] * $sin(w);
        chan_im[k] += tap_re[d] * $sin(w) + tap_im[d] * $cos(w);
      end
    end
  endfunction

  // The gain of subcarrier k of a window at offset o from the estimated boundary (o
  // includes the back-off), without the channel: out(k) 2^E = 8 (the rotator's fraction
  // bits) x amplitude x 1/sqrt(2 USED) x N x X(k) H(k) e^(j 2 pi k shift / N) x the
  // offset's phase at the window's middle. shift = tau - b is the window's start against
  // the symbol's true start, tau the timing error and b the back-off (specification,
  // "Interface", Phase of the bins). The offset's phase is e^(j 2 pi f B_est) (the
  // derotation is referenced to B_est) times the residual (f - cfo) over the window's
  // distance.
  function automatic void window_gain(input int k, input int o, input int shift, input int b_est,
                                      input real f_true, input real f_est, output real g_re,
                                      output real g_im);
    real mag = 8.0 * FRAME_RMS * $sqrt(2.0) / $sqrt(2.0 * USED) * real'(N);
    real ph = 2.0 * PI * (f_true * real'(b_est) + (f_true - f_est) * (real'(o) + 255.5)) +
        2.0 * PI * real'(k * shift) / real'(N);
    ph   = ph - 2.0 * PI * $floor(ph / (2.0 * PI));
    g_re = mag * $cos(ph);
    g_im = mag * $sin(ph);
  endfunction

  // ---------------------------------------------------------------- case list
  string names[$];
  real cfo_fixed[$];
  bit cfo_given[$];

  task automatic read_list();
    string dir;
    string path;
    string line;
    int fd;
    if (!$value$plusargs("cases=%s", dir)) dir = "tests/cases";
    path = {dir, "/ff_top_vs.txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) begin
      $display("TEST FAILED: case list %s not readable", path);
      $fatal(1, "cases");
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      string name;
      real value;
      int count;
      for (int pos = 0; pos < line.len(); pos++)
      if (line[pos] == "#") begin
        line = line.substr(0, pos - 1);
        break;
      end
      name  = "";
      count = $sscanf(line, "%s", name);
      if (count < 1 || name.len() == 0) continue;
      // a second field is the offset; a line with the name alone has count 1 here
      begin
        string first;
        count = $sscanf(line, "%s %f", first, value) == 2 ? 2 : 1;
      end
      names.push_back(name);
      cfo_given.push_back(count == 2);
      cfo_fixed.push_back(count == 2 ? value : 0.0);
    end
    $fclose(fd);
    if (names.size() == 0) begin
      $display("TEST FAILED: case list %s is empty", path);
      $fatal(1, "cases");
    end
  endtask

  // ---------------------------------------------------------------- one frame
  int n_frames_scored = 0;
  int n_frames_ok = 0;
  int n_decisions = 0;
  int n_decision_errors = 0;
  real worst_evm_db = -999.0;
  int worst_timing = 0;
  real worst_cfo_err = 0.0;
  string misses[$];

  task automatic run_frame(input int fi);
    string name = names[fi];
    bit reset_frame = name.substr(0, 5) == "reset-";
    int unsigned seed = vsm_seed(name);
    real cfo_set = cfo_given[fi] ? cfo_fixed[fi] : -3.5 + 7.0 * real'(vsm_seed(
        {name, "/cfo"}
    )) / 4294967296.0;
    int lead_in = 300 + int'(vsm_seed({name, "/lead-in"}) % 1201);
    int n_taps = 1 + int'(vsm_seed({name, "/taps"}) % 3);
    int n_payload = 3 + int'(vsm_seed({name, "/payload"}) % 3);
    int truth_b;
    real truth_cfo;
    int tau;
    real cfo_err;
    int b_est;
    int frame_errors = n_errors;
    int dec_errors = 0;
    int n_dec = 0;
    real evm_sum = 0.0;
    real evm_db;
    real chan_err = 0.0;
    real chan_pow = 0.0;
    real chan_db;
    int n_ref = 0;
    int n_pay = 0;
    int drops0 = int'(drop_cnt);
    string reason = "";
    frame_len = vsm_gen_frame(seed, SNR_DB, cfo_set, FRAME_RMS, lead_in, n_payload, n_taps);
    if (frame_len <= 0) begin
      fail($sformatf("%s: no frame generated", name));
      return;
    end
    truth_b   = vsm_gen_boundary();
    truth_cfo = vsm_gen_cfo();
    regenerate(seed, n_payload, n_taps);
    sym_count = ff_pkg::IDX_W'(n_payload);
    arm_volley();
    n_pulses = 0;
    pulse_s0 = -1;
    model_estimated = 1'b0;
    frame_idx0 = -1;
    windows = {};
    frame_pos = 0;
    source = 1;
    while (source == 1) begin
      clocks(1);
      if (reset_frame && frame_pos == truth_b - 700) begin
        reset_both();
        reset_frame = 1'b0;
        name = {name, " (reset in element C)"};
        lead_in = -1;  // marks the frame as cut
      end
    end
    // the backlog and the last payload windows leave, then the framer is idle
    begin
      int waited = 0;
      while ((ff_busy || out_valid || cur_n != 0) && waited < DRAIN_CLOCKS) begin
        clocks(1);
        waited++;
      end
      clocks(64);
      if (ff_busy || out_valid) fail($sformatf("%s: the framer still busy after the frame", name));
    end
    if (lead_in < 0) begin
      // cut by a reset: nothing of it may come out, and it is not scored
      if (n_pulses != 0 || windows.size() != 0)
        fail($sformatf(
             "%s: %0d pulses and %0d windows after a reset before the boundary",
             name,
             n_pulses,
             windows.size()
             ));
      $display("ff_top_vs %s: reset before the boundary, %0d pulses, %0d windows", name, n_pulses,
               windows.size());
      return;
    end
    n_frames_scored++;
    if (n_pulses != 1 || pulse_s0 < 0) begin
      fail($sformatf("%s: %0d pulses from volley_sync", name, n_pulses));
      misses.push_back($sformatf("%s: %0d pulses", name, n_pulses));
      $display("ff_top_vs %s: offset %.3f sp, %0d taps, %0d payload: %0d pulses, not scored", name,
               truth_cfo, n_taps, n_payload, n_pulses);
      return;
    end
    b_est = pulse_s0 - SYM;
    tau = b_est - truth_b;
    cfo_err = real'(pulse_cfo) / SPACING_LSB - truth_cfo;
    if (pulse_cycle != 1)
      fail($sformatf("%s: sym_start_o in frame cycle %0d of its sample, not 1", name, pulse_cycle));
    if (!pulse_cfo_valid) fail($sformatf("%s: cfo_valid_o low at the pulse", name));
    if (!model_estimated || model_b != b_est || model_cfo != pulse_cfo)
      fail($sformatf(
           "%s: volley_sync B %0d cfo %0d, its model %s B %0d cfo %0d",
           name,
           b_est,
           pulse_cfo,
           model_estimated ? "" : "(no estimate)",
           model_b,
           model_cfo
           ));
    if (ff_restart || ff_nocfo || ff_overrun || ff_abandon || abandon_cnt != 0 ||
        int'(drop_cnt) != drops0)
      fail($sformatf(
           "%s: framer flags restart %b nocfo %b overrun %b abandon %b, drops %0d",
           name,
           ff_restart,
           ff_nocfo,
           ff_overrun,
           ff_abandon,
           int'(drop_cnt) - drops0
           ));
    if (windows.size() != 2 + n_payload)
      fail($sformatf("%s: %0d windows delivered, %0d due", name, windows.size(), 2 + n_payload));
    foreach (windows[w]) begin
      window_c win = windows[w];
      int want_kind = w < 2 ? int'(ff_pkg::FF_KIND_REF) : int'(ff_pkg::FF_KIND_PAY);
      int want_index = w < 2 ? w : w - 1;
      int o = (w < 2 ? -N * (2 - w) : CP_LEN + (w - 2) * SYM) - B_OFF;
      real scale = real'(longint'(1) << win.exponent);
      if (win.kind != want_kind || win.index != want_index) begin
        fail($sformatf(
             "%s: window %0d kind %0d index %0d, due kind %0d index %0d",
             name,
             w,
             win.kind,
             win.index,
             want_kind,
             want_index
             ));
        continue;
      end
      for (int b = -USED; b <= USED; b++) begin
        int k = (b + N) % N;
        real g_re, g_im, y_re, y_im, gg, z_re, z_im, h_re, h_im, x_re, x_im;
        if (b == 0) continue;
        window_gain(k, o, tau - B_OFF, b_est, truth_cfo / real'(N),
                    real'(pulse_cfo) * CFO_LSB_CYCLES, g_re, g_im);
        y_re = real'(win.re[k]) * scale;
        y_im = real'(win.im[k]) * scale;
        // y / g
        gg   = g_re * g_re + g_im * g_im;
        z_re = (y_re * g_re + y_im * g_im) / gg;
        z_im = (y_im * g_re - y_re * g_im) / gg;
        if (w < 2) begin
          // element C: its channel H = z / X, X = (c_re + j c_im) / sqrt 2
          x_re = real'(c_re[k]) / $sqrt(2.0);
          x_im = real'(c_im[k]) / $sqrt(2.0);
          h_re = z_re * x_re + z_im * x_im;
          h_im = z_im * x_re - z_re * x_im;
          chan_err += (h_re - chan_re[k]) ** 2 + (h_im - chan_im[k]) ** 2;
          chan_pow += chan_re[k] ** 2 + chan_im[k] ** 2;
        end else begin
          int m = w - 2;
          real e_re, e_im;
          // equalized: z / H
          gg   = chan_re[k] ** 2 + chan_im[k] ** 2;
          e_re = (z_re * chan_re[k] + z_im * chan_im[k]) / gg;
          e_im = (z_im * chan_re[k] - z_re * chan_im[k]) / gg;
          x_re = real'(pay_re[m][k]) / $sqrt(2.0);
          x_im = real'(pay_im[m][k]) / $sqrt(2.0);
          n_dec++;
          if ((e_re < 0.0 ? -1 : 1) != pay_re[m][k] || (e_im < 0.0 ? -1 : 1) != pay_im[m][k])
            dec_errors++;
          evm_sum += (e_re - x_re) ** 2 + (e_im - x_im) ** 2;
        end
      end
      if (w < 2) n_ref++;
      else n_pay++;
    end
    evm_db  = n_dec > 0 ? 10.0 * $log10(evm_sum / real'(n_dec) + 1e-30) : 0.0;
    chan_db = chan_pow > 0.0 ? 10.0 * $log10(chan_err / chan_pow + 1e-30) : 0.0;
    n_decisions += n_dec;
    n_decision_errors += dec_errors;
    if (n_dec != n_payload * 2 * USED) reason = $sformatf("%0d decisions", n_dec);
    if (dec_errors != 0) reason = {reason, reason.len() > 0 ? ", " : "", "decision errors"};
    if (n_ref != 2 || chan_db > CHAN_ERR_DB)
      reason = {reason, reason.len() > 0 ? ", " : "", "channel of element C off the taps"};
    if (n_errors != frame_errors) reason = {reason, reason.len() > 0 ? ", " : "", "checks failed"};
    if (reason.len() == 0) n_frames_ok++;
    else begin
      misses.push_back($sformatf("%s: %s", name, reason));
      if (n_errors == frame_errors) fail($sformatf("%s: %s", name, reason));
    end
    if ((tau < 0 ? -tau : tau) > (worst_timing < 0 ? -worst_timing : worst_timing))
      worst_timing = tau;
    if ((cfo_err < 0.0 ? -cfo_err : cfo_err) > (worst_cfo_err < 0.0 ? -worst_cfo_err : worst_cfo_err))
      worst_cfo_err = cfo_err;
    if (n_dec > 0 && evm_db > worst_evm_db) worst_evm_db = evm_db;
    $display(
        "ff_top_vs %s: offset %.3f sp, %0d taps, %0d payload | timing error %0d samples, offset error %.5f sp | decision errors %0d of %0d, EVM %.2f %% (%.1f dB) | element C against the taps %.1f dB | %s",
        name, truth_cfo, n_taps, n_payload, tau, cfo_err, dec_errors, n_dec, 100.0 * $sqrt
        (evm_sum / real'(n_dec > 0 ? n_dec : 1)), evm_db, chan_db,
        reason.len() == 0 ? "ok" : reason);
  endtask

  // ---------------------------------------------------------------- main
  initial run();

  task automatic run();
    rst_n = 1'b0;
    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    arm = 1'b0;
    out_ready = 1'b1;
    sym_count = '0;
    read_list();
    $display("ff_top_vs: cp_len %0d, cp_backoff %0d, back-off b = %0d", CFG.cp_len, CFG.cp_backoff,
             B_OFF);
    if (int'(CFG.cp_len) != CP_LEN) fail("the framer's cp_len differs from the frames' cp_len");
    consumer_rng.seed(longint'(vsm_seed("ff_top_vs/consumer")));
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 90;
    vsm_est_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    foreach (names[fi]) run_frame(fi);
    $display(
        "ff_top_vs: %0d frames scored, %0d error-free; %0d decisions, %0d errors; worst timing error %0d samples, worst offset error %.5f sp, worst EVM %.1f dB",
        n_frames_scored, n_frames_ok, n_decisions, n_decision_errors, worst_timing, worst_cfo_err,
        worst_evm_db);
    foreach (misses[k]) $display("miss: %s", misses[k]);
    if (n_frames_scored == 0 || n_decisions == 0) fail("no frame scored");
    if (n_frames_ok != n_frames_scored)
      fail($sformatf(
           "%0d of %0d frames not error-free", n_frames_scored - n_frames_ok, n_frames_scored));
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

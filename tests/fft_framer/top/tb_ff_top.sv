// Top-level bench of fft_framer against the bit-true reference model over DPI-C
// (fft_framer specification, "Verification"): every bin, exponent, kind, index,
// inverse bit and last-of-window of every delivered window, the flags and counts;
// +test=frames|stream|sustain|stall|sqnr|corners; cp_len and cp_backoff from the
// parameters CP_LEN and CP_BACKOFF (the model frames with the same back-off).

module tb_ff_top;
  import ff_pkg::*;
  import ffm_dpi_pkg::*;
  import ff_tb_pkg::*;

  parameter int CP_LEN = 128;
  parameter int CP_BACKOFF = FFM_CP_BACKOFF;

  localparam ff_cfg_t CFG = '{
      clks_per_sample: 16,
      cp_len: CP_LEN,
      fft_len: 512,
      ring_depth: 2048,
      drop_margin: 16,
      cp_backoff: CP_BACKOFF
  };
  localparam int PACE = 16;
  localparam int N = 512;
  localparam int SYM = N + CP_LEN;
  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;
  localparam longint MAX_CLOCKS = 64'd60_000_000;
  localparam int BUDGET = 6144;  // clocks a window, specification "Performance budget"
  localparam real SQNR_FULL = 58.0;  // dB, specification "Accuracy targets"
  localparam real SQNR_BACKOFF = 50.0;

  logic                       clk;
  logic                       rst_n;
  logic                       smp_valid;
  logic signed [SAMPLE_W-1:0] smp_i;
  logic signed [SAMPLE_W-1:0] smp_q;
  logic                       sym_start;
  logic signed [   CFO_W-1:0] cfo;
  logic                       cfo_valid;
  logic                       enable;
  logic        [         1:0] ref_windows;
  logic        [   IDX_W-1:0] sym_count;
  logic                       inverse;
  logic                       clr;
  logic                       out_valid;
  logic                       out_ready;
  logic signed [  DATA_W-1:0] out_i;
  logic signed [  DATA_W-1:0] out_q;
  logic        [   BIN_W-1:0] out_bin;
  logic                       out_last;
  logic                       out_kind;
  logic        [   IDX_W-1:0] out_index;
  logic        [   EXP_W-1:0] out_exp;
  logic                       out_inverse;
  logic                       overrun;
  logic                       restart;
  logic                       drop;
  logic                       nocfo;
  logic        [   CNT_W-1:0] overrun_cnt;
  logic        [   CNT_W-1:0] restart_cnt;
  logic        [   CNT_W-1:0] drop_cnt;
  logic                       busy;

  fft_framer #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_valid_i  (smp_valid),
      .smp_i_i      (smp_i),
      .smp_q_i      (smp_q),
      .sym_start_i  (sym_start),
      .cfo_i        (cfo),
      .cfo_valid_i  (cfo_valid),
      .enable_i     (enable),
      .ref_windows_i(ref_windows),
      .sym_count_i  (sym_count),
      .inverse_i    (inverse),
      .clr_i        (clr),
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
      .overrun_o    (overrun),
      .restart_o    (restart),
      .drop_o       (drop),
      .nocfo_o      (nocfo),
      .overrun_cnt_o(overrun_cnt),
      .restart_cnt_o(restart_cnt),
      .drop_cnt_o   (drop_cnt),
      .busy_o       (busy)
  );

  // ---------------------------------------------------------------- bookkeeping
  longint cyc = 0;
  int errors = 0;
  string test_name;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", cyc, msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    if (cyc > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", cyc);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------- sample source
  int src_i[$];
  int src_q[$];
  int gap_extra = 0;
  int early_rate = 0;  // per mille of clocks with an early strobe
  longint next_strobe = 4;
  longint last_regular = -100;
  int noise_amp = 8;  // idle stream when the source is empty
  longint force_early_at = -1;  // an early strobe in this clock
  int n_regular = 0;  // regular strobes since reset: the index of the next is n_regular

  always @(negedge clk) begin : strobes
    smp_valid <= 1'b0;
    if (rst_n && cyc >= next_strobe) begin
      smp_valid <= 1'b1;
      if (src_i.size() > 0) begin
        smp_i <= 12'(src_i.pop_front());
        smp_q <= 12'(src_q.pop_front());
      end else begin
        smp_i <= 12'(ffm_rng_range(-noise_amp, noise_amp));
        smp_q <= 12'(ffm_rng_range(-noise_amp, noise_amp));
      end
      last_regular = cyc;
      n_regular++;
      next_strobe = cyc + PACE + (gap_extra > 0 ? ffm_rng_range(0, gap_extra) : 0);
    end else if (rst_n && cyc - last_regular < PACE && cyc - last_regular >= 1 &&
                 (cyc == force_early_at || (early_rate > 0 && ffm_rng_range(
            0, 999
        ) < early_rate))) begin
      smp_valid <= 1'b1;  // early: the front end discards it
      smp_i <= 12'(ffm_rng_range(-2048, 2047));
      smp_q <= 12'(ffm_rng_range(-2048, 2047));
    end
  end

  // ---------------------------------------------------------------- consumer
  int ready_pct = 100;
  longint stall_until = 0;
  int slow_period = 0;

  always @(negedge clk) begin : consumer
    if (cyc < stall_until) out_ready <= 1'b0;
    else if (slow_period > 0) out_ready <= (cyc % slow_period) == 0;
    else out_ready <= ffm_rng_range(0, 99) < ready_pct;
  end

  // ---------------------------------------------------------------- reference state
  typedef struct {
    longint sc;
    int i;
    int q;
  } acc_t;
  acc_t acc_q[$];  // accepted samples not yet given to the model
  bit have_last = 1'b0;
  longint last_accept = 0;
  int n_accepted = 0;  // since reset
  longint last_sc = -100;  // strobe clock of the latest accepted sample

  int exp_w[$];  // model windows computed and not yet delivered or missed
  longint w_ready_cyc[int];  // clock the model computed a window
  int n_model_windows = 0;
  bit stop_after_next = 1'b0;

  // expected flags and counts since reset or clr_i
  int exp_overrun = 0;
  int exp_restart = 0;
  bit exp_nocfo = 1'b0;
  int n_missing = 0;  // windows not delivered: drops (or forgotten by a restart)
  int n_missing_old = 0;  // of them the model's too old
  int n_forget_max = 0;  // missing windows a restart may have forgotten
  int restarted_lists[int];
  int n_pulses = 0;
  int n_enabled = 0;  // pulses with enable_i high since reset: the model's list numbers
  int n_restarts_total = 0;

  // output window being received
  int got_i[N];
  int got_q[N];
  int got_n = 0;
  int got_kind;
  int got_index;
  int got_exp;
  int got_inv;
  longint got_first_cyc;
  // loaded values seen on the engine's load port, window by window
  int y_i[$];
  int y_q[$];
  int cur_y_i[$];
  int cur_y_q[$];
  bit hold_valid = 1'b0;
  logic [64:0] hold_word;

  // delivered windows
  int n_delivered = 0;
  int n_delivered_kind[2] = '{0, 0};
  longint last_bin_cyc[$];  // clock of bin 511 of every delivered window
  longint last_pulse_cyc = 0;
  longint first_lat = -1;  // pulse to bin 511 of the first window after it
  bit want_first_lat = 1'b0;
  real sqnr_min = 999.0;
  real sqnr_sum = 0.0;
  int sqnr_n = 0;
  bit print_sqnr = 1'b0;

  function automatic longint frame_cycle_now();
    return cyc - last_sc - 1;
  endfunction

  task automatic model_catch_up();
    int count;
    count = ffm_blk_windows();
    while (n_model_windows < count) begin
      exp_w.push_back(n_model_windows);
      w_ready_cyc[n_model_windows] = cyc;
      n_model_windows++;
      if (stop_after_next) begin
        ffm_blk_stop();
        stop_after_next = 1'b0;
      end
    end
  endtask

  always @(posedge clk) begin : monitor
    bit accept;
    if (rst_n) begin
      // samples presented by the previous clock go to the model before a pulse
      while (acc_q.size() > 0 && acc_q[0].sc <= cyc - 2) begin
        ffm_blk_sample(acc_q[0].i, acc_q[0].q);
        void'(acc_q.pop_front());
        model_catch_up();
      end
      if (sym_start) handle_pulse();
      if (clr) begin
        exp_overrun = 0;
        exp_restart = 0;
        exp_nocfo = 1'b0;
        n_missing = 0;
        n_missing_old = 0;
        n_forget_max = 0;
      end
      accept = smp_valid && (!have_last || cyc - last_accept >= PACE);
      if (accept) begin
        have_last = 1'b1;
        last_accept = cyc;
        last_sc = cyc;
        acc_q.push_back('{cyc, int'(smp_i), int'(smp_q)});
        n_accepted++;
      end else if (smp_valid) begin
        exp_overrun++;
      end
      capture_load();
      check_output();
    end
    cyc <= cyc + 1;
  end

  task automatic handle_pulse();
    int r;
    n_pulses++;
    r = ffm_blk_pulse(int'(enable), int'(cfo), int'(cfo_valid), int'(ref_windows), int'(sym_count),
                      int'(inverse));
    if (enable) begin
      n_enabled++;
      if (r == 2) begin
        restarted_lists[n_enabled-2] = 1;
        exp_restart++;
        n_restarts_total++;
      end
      if (!cfo_valid) exp_nocfo = 1'b1;
      last_pulse_cyc = cyc;
      want_first_lat = 1'b1;
    end
    model_catch_up();
  endtask

  task automatic capture_load();
    if (!dut.ld.valid) return;
    if (dut.ld.first) begin
      cur_y_i = {};
      cur_y_q = {};
    end
    cur_y_i.push_back(int'(dut.ld.i));
    cur_y_q.push_back(int'(dut.ld.q));
    if (dut.ld.last) begin
      if (cur_y_i.size() != N) fail($sformatf("%0d values loaded in a window", cur_y_i.size()));
      foreach (cur_y_i[n]) begin
        y_i.push_back(cur_y_i[n]);
        y_q.push_back(cur_y_q[n]);
      end
    end
  endtask

  function automatic logic [64:0] out_word();
    return {out_i, out_q, out_bin, out_last, out_kind, out_index, out_exp, out_inverse};
  endfunction

  task automatic check_output();
    if (hold_valid && (!out_valid || out_word() != hold_word))
      fail("output changed while valid and not taken");
    hold_valid = out_valid && !out_ready;
    hold_word  = out_word();
    if (!(out_valid && out_ready)) return;
    if (int'(out_bin) != got_n) fail($sformatf("bin %0d where %0d was due", out_bin, got_n));
    if (out_last != (got_n == N - 1)) fail($sformatf("out_last_o %0d at bin %0d", out_last, got_n));
    if (got_n == 0) begin
      got_kind = int'(out_kind);
      got_index = int'(out_index);
      got_exp = int'(out_exp);
      got_inv = int'(out_inverse);
      got_first_cyc = cyc;
    end else if (int'(out_kind) != got_kind || int'(out_index) != got_index ||
                 int'(out_exp) != got_exp || int'(out_inverse) != got_inv) begin
      fail($sformatf("meta changed inside a window at bin %0d", got_n));
    end
    if (got_n < N) begin
      got_i[got_n] = int'(out_i);
      got_q[got_n] = int'(out_q);
    end
    got_n++;
    if (out_last || got_n == N) begin
      resolve_window();
      got_n = 0;
    end
  endtask

  function automatic bit window_matches(input int w, output int first_diff);
    int kind, index, inv, start, ph, e, list, too_old;
    int oi, oq;
    first_diff = -1;
    if (ffm_blk_win(w, kind, index, inv, start, ph, e, list, too_old) == 0) return 1'b0;
    if (kind != got_kind || index != got_index || inv != got_inv) return 1'b0;
    if (e != got_exp) first_diff = 512;
    for (int k = 0; k < N && first_diff < 0; k++) begin
      ffm_blk_bin(w, k, oi, oq);
      if (oi != got_i[k] || oq != got_q[k]) first_diff = k;
    end
    return 1'b1;
  endfunction

  function automatic int win_list(input int w);
    int kind, index, inv, start, ph, e, list, too_old;
    void'(ffm_blk_win(w, kind, index, inv, start, ph, e, list, too_old));
    return list;
  endfunction

  function automatic bit win_too_old(input int w);
    int kind, index, inv, start, ph, e, list, too_old;
    void'(ffm_blk_win(w, kind, index, inv, start, ph, e, list, too_old));
    return too_old != 0;
  endfunction

  // Count a window as missing: a drop, or forgotten if its list was restarted.
  function automatic void miss(input int w);
    n_missing++;
    if (win_too_old(w)) n_missing_old++;
    if (restarted_lists.exists(win_list(w))) n_forget_max++;
  endfunction

  task automatic resolve_window();
    int found;
    int first_meta;
    int diff;
    int meta_diff;
    found = -1;
    first_meta = -1;
    meta_diff = -1;
    if (got_n != N) fail($sformatf("window of %0d values", got_n));
    for (int j = 0; j < exp_w.size() && found < 0; j++) begin
      if (window_matches(exp_w[j], diff)) begin
        if (diff < 0) found = j;
        else if (first_meta < 0) begin
          first_meta = j;
          meta_diff  = diff;
        end
      end
    end
    if (found < 0) begin
      if (first_meta >= 0)
        fail($sformatf(
             "window kind %0d index %0d: %s differs from model window %0d",
             got_kind,
             got_index,
             meta_diff == 512 ? "exponent" : $sformatf(
                 "bin %0d", meta_diff
             ),
             exp_w[first_meta]
             ));
      else
        fail($sformatf(
             "window kind %0d index %0d inverse %0d exp %0d matches no model window",
             got_kind,
             got_index,
             got_inv,
             got_exp
             ));
      // keep the loaded-value queue aligned
      repeat (N) begin
        if (y_i.size() > 0) begin
          void'(y_i.pop_front());
          void'(y_q.pop_front());
        end
      end
      return;
    end
    for (int j = 0; j < found; j++) miss(exp_w[j]);
    if (win_too_old(exp_w[found]))
      fail($sformatf("model window %0d (too old or absent) was delivered", exp_w[found]));
    check_loaded_and_sqnr(exp_w[found]);
    for (int j = 0; j <= found; j++) void'(exp_w.pop_front());
    n_delivered++;
    n_delivered_kind[got_kind]++;
    last_bin_cyc.push_back(cyc);
    if (want_first_lat) begin
      first_lat = cyc - last_pulse_cyc;
      want_first_lat = 1'b0;
    end
  endtask

  // The engine's loaded values against the model's derotated ones, and the SQNR of the
  // output against a double-precision DFT of those same values.
  task automatic check_loaded_and_sqnr(input int w);
    int yi, yq;
    real rr, ri, sig, err, scale, sq;
    if (y_i.size() < N) begin
      fail("fewer loaded values than delivered windows");
      return;
    end
    for (int n = 0; n < N; n++) begin
      ffm_blk_loaded(w, n, yi, yq);
      if (yi != y_i[n] || yq != y_q[n]) begin
        fail($sformatf(
             "window %0d: loaded value %0d is %0d %0d, model %0d %0d", w, n, y_i[n], y_q[n], yi, yq
             ));
        break;
      end
    end
    for (int n = 0; n < N; n++) ffm_fft_put(0, n, y_i[n], y_q[n]);
    void'(ffm_fft_run(0, got_inv));
    sig   = 0.0;
    err   = 0.0;
    scale = 2.0 ** got_exp;
    for (int k = 0; k < N; k++) begin
      ffm_fft_ref(0, k, rr, ri);
      sig += rr * rr + ri * ri;
      err += (got_i[k] * scale - rr) ** 2 + (got_q[k] * scale - ri) ** 2;
    end
    sq = err > 0.0 ? 10.0 * $log10(sig / err) : 999.0;
    if (print_sqnr)
      $display(
          "  window %0d (kind %0d index %0d) exponent %0d: SQNR %.2f dB",
          w,
          got_kind,
          got_index,
          got_exp,
          sq
      );
    if (sq < sqnr_min) sqnr_min = sq;
    sqnr_sum += sq;
    sqnr_n++;
    repeat (N) begin
      void'(y_i.pop_front());
      void'(y_q.pop_front());
    end
  endtask

  // ---------------------------------------------------------------- stimulus helpers
  task automatic push_noise(input int count, input int amp);
    repeat (count) begin
      src_i.push_back(ffm_rng_range(-amp, amp));
      src_q.push_back(ffm_rng_range(-amp, amp));
    end
  endtask

  // Random QPSK OFDM symbols with their cyclic prefix, at a back-off.
  task automatic push_ofdm(input int symbols, input real backoff_db);
    repeat (symbols) begin
      void'(ffm_gen_ofdm12(backoff_db));
      for (int n = N - CP_LEN; n < N; n++) begin
        src_i.push_back(ffm_gen_i(n));
        src_q.push_back(ffm_gen_q(n));
      end
      for (int n = 0; n < N; n++) begin
        src_i.push_back(ffm_gen_i(n));
        src_q.push_back(ffm_gen_q(n));
      end
    end
  endtask

  // Pulse in frame cycle 1 of accepted sample number s (since reset), as volley_sync.
  task automatic pulse_at(input int s, input bit en, input bit cv, input int cfo_v, input int refs,
                          input int count, input bit inv);
    forever begin
      @(negedge clk);
      if (n_accepted == s + 1 && frame_cycle_now() == 1) break;
      if (n_accepted > s + 1) begin
        fail($sformatf("pulse for sample %0d came too late", s));
        break;
      end
    end
    pulse_now(en, cv, cfo_v, refs, count, inv);
  endtask

  task automatic pulse_now(input bit en, input bit cv, input int cfo_v, input int refs,
                           input int count, input bit inv);
    enable = en;
    cfo_valid = cv;
    cfo = CFO_W'(cfo_v);
    ref_windows = 2'(refs);
    sym_count = IDX_W'(count);
    inverse = inv;
    sym_start = 1'b1;
    @(negedge clk);
    sym_start = 1'b0;
  endtask

  // Wait until the model's list is done and the block has delivered what it will.
  task automatic wait_quiet(input longint max_clocks);
    longint deadline;
    int quiet;
    deadline = cyc + max_clocks;
    quiet = 0;
    while (quiet < 64 && cyc < deadline) begin
      @(negedge clk);
      if (!busy && !out_valid && !ffm_blk_active()) quiet++;
      else quiet = 0;
    end
    if (quiet < 64) fail($sformatf("block not idle within %0d clocks", max_clocks));
    while (exp_w.size() > 0) miss(exp_w.pop_front());
  endtask

  task automatic check_counts(input string where);
    int exp_drops_min;
    int exp_drops_max;
    exp_drops_min = n_missing - n_forget_max;
    exp_drops_max = n_missing;
    if (int'(overrun_cnt) != (exp_overrun > 255 ? 255 : exp_overrun) || overrun != (exp_overrun > 0))
      fail($sformatf(
           "%s: overrun %0d count %0d, expected %0d", where, overrun, overrun_cnt, exp_overrun));
    if (int'(restart_cnt) != (exp_restart > 255 ? 255 : exp_restart) || restart != (exp_restart > 0))
      fail($sformatf(
           "%s: restart %0d count %0d, expected %0d", where, restart, restart_cnt, exp_restart));
    if (int'(drop_cnt) < (exp_drops_min > 255 ? 255 : exp_drops_min) ||
        int'(drop_cnt) > (exp_drops_max > 255 ? 255 : exp_drops_max) ||
        drop != (drop_cnt != 0))
      fail($sformatf(
           "%s: drop %0d count %0d, expected %0d .. %0d (windows missing)",
           where,
           drop,
           drop_cnt,
           exp_drops_min,
           exp_drops_max
           ));
    if (nocfo != exp_nocfo) fail($sformatf("%s: nocfo %0d, expected %0d", where, nocfo, exp_nocfo));
    $display("%s: delivered %0d (ref %0d, payload %0d), missing %0d (too old %0d), drop_cnt %0d,",
             where, n_delivered, n_delivered_kind[0], n_delivered_kind[1], n_missing,
             n_missing_old, drop_cnt);
    $display("  overrun_cnt %0d, restart_cnt %0d, nocfo %0d", overrun_cnt, restart_cnt, nocfo);
  endtask

  function automatic int cfo_code(input real cycles_per_sample);
    return $rtoi(cycles_per_sample * 33554432.0 + (cycles_per_sample >= 0 ? 0.5 : -0.5));
  endfunction

  function automatic int rand_cfo();
    return cfo_code((ffm_rng_uniform() * 7.0 - 3.5) / 512.0);
  endfunction

  task automatic reset_in_operation();
    #(ffm_rng_range(1, 3));
    rst_n = 1'b0;
    sym_start = 1'b0;
    #1;
    if (out_valid !== 1'b0 || busy !== 1'b0 || drop_cnt !== 0 || overrun !== 1'b0)
      fail("outputs not cleared by reset");
    repeat (ffm_rng_range(2, 5)) @(negedge clk);
    ffm_blk_reset();
    acc_q = {};
    have_last = 1'b0;
    n_accepted = 0;
    n_regular = 0;
    n_enabled = 0;
    restarted_lists.delete();
    last_sc = -100;
    exp_w = {};
    n_model_windows = 0;
    stop_after_next = 1'b0;
    exp_overrun = 0;
    exp_restart = 0;
    exp_nocfo = 1'b0;
    n_missing = 0;
    n_missing_old = 0;
    n_forget_max = 0;
    got_n = 0;
    y_i = {};
    y_q = {};
    cur_y_i = {};
    cur_y_q = {};
    hold_valid = 1'b0;
    want_first_lat = 1'b0;
    src_i = {};
    src_q = {};
    next_strobe = cyc + ffm_rng_range(1, 40);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------- tests
  // Seeded frames of the model's generator, pulse and offset from its truth.
  task automatic test_frames();
    string names[$];
    int total;
    int b;
    int n_pay;
    int refs;
    int base;
    int cfo_v;
    read_cases("ff_top_frames", names);
    push_noise(300, 8);
    foreach (names[f]) begin
      n_pay = 2 + f % 4;
      refs = (f % 5 == 4) ? 1 : (f % 7 == 6) ? 0 : (f % 3 == 2) ? 3 : 2;
      total = ffm_gen_frame(
          ffm_seed(
              names[f]
          ),
          30.0,
          ffm_rng_uniform() * 7.0 - 3.5,
          12.0,
          ffm_rng_range(
              100, 400
          ),
          n_pay,
          1 + f % 3,
          CP_LEN
      );
      if (total <= 0) fail("frame generator failed");
      b = ffm_gen_boundary();
      cfo_v = cfo_code(ffm_gen_cfo());
      base = n_regular + src_i.size();
      for (int n = 0; n < total; n++) begin
        src_i.push_back(ffm_gen_i(n));
        src_q.push_back(ffm_gen_q(n));
      end
      ready_pct = (f % 2 == 0) ? 100 : 60;
      gap_extra = (f % 4 == 3) ? 6 : 0;
      pulse_at(base + b + N + CP_LEN, 1'b1, 1'b1, cfo_v, refs, n_pay, 1'(f == 3));
      $display("frame %s: B at sample %0d, cfo %0d, ref_windows %0d, %0d payload symbols%s",
               names[f], base + b, cfo_v, refs, n_pay, f == 3 ? ", inverse" : "");
      if (f == names.size() - 2) begin
        // reset in operation, with windows in the engine
        repeat (ffm_rng_range(3000, 9000)) @(negedge clk);
        check_counts("before reset");
        reset_in_operation();
        push_noise(300, 8);
        $display("reset in operation");
      end else begin
        wait_quiet(64'(n_pay + 4) * SYM * PACE + 40000);
        check_counts($sformatf("after frame %s", names[f]));
        if (n_missing != 0) fail("a window of a frame was not delivered");
      end
    end
    wait_quiet(64'd20 * SYM * PACE);
    check_counts("end");
    if (n_missing != 0) fail("a window of a frame was not delivered");
  endtask

  // Back-to-back payload symbols with a ready consumer: no drop, latency and period.
  task automatic test_stream();
    int s0;
    int windows;
    longint gap_max;
    longint gap_backlog_max;
    real steady;
    windows = 200;
    s0 = n_regular + src_i.size() + 2100 + 1;
    push_noise(2100, 200);
    push_ofdm(windows + 4, 12.0);
    pulse_at(s0, 1'b1, 1'b1, rand_cfo(), 2, windows - 2, 1'b0);
    wait_quiet(64'(windows + 6) * SYM * PACE);
    check_counts("stream");
    if (n_missing != 0 || drop_cnt != 0) fail("windows dropped with a ready consumer");
    if (n_delivered != windows)
      fail($sformatf("%0d windows delivered, expected %0d", n_delivered, windows));
    gap_max = 0;
    gap_backlog_max = 0;
    for (int j = 1; j < last_bin_cyc.size(); j++) begin
      longint gap;
      gap = last_bin_cyc[j] - last_bin_cyc[j-1];
      if (gap > gap_max) gap_max = gap;
      if (j <= 2 && gap > gap_backlog_max) gap_backlog_max = gap;
    end
    steady = real'(last_bin_cyc[last_bin_cyc.size()-1] - last_bin_cyc[100]) /
        real'(last_bin_cyc.size() - 1 - 100);
    $display("cp_len %0d: pulse to bin 511 of reference 0: %0d clocks (budget %0d)", CP_LEN,
             first_lat, BUDGET);
    $display("cp_len %0d: backlog windows (ref 0 -> ref 1 -> payload 1) every <= %0d clocks",
             CP_LEN, gap_backlog_max);
    $display(
        "cp_len %0d: steady state a window every %.1f clocks (symbol period %0d), largest gap %0d",
        CP_LEN, steady, SYM * PACE, gap_max);
    if (first_lat > BUDGET) fail("pulse to last bin of the first window over budget");
    if (gap_backlog_max > BUDGET) fail("backlog drained slower than one window every 6,144 clocks");
  endtask

  // The engine kept busy: a new pulse (three windows in the ring) whenever the framer
  // is idle, so a window always waits: the sustained window period.
  task automatic test_sustain();
    int lists;
    longint gap_max;
    real period;
    lists = 24;
    push_noise(2100, 200);
    push_ofdm(lists * 3 + 20, 12.0);
    wait (n_accepted > 2100);
    for (int l = 0; l < lists; l++) begin
      // the framer's own state only times the stimulus
      while (dut.framer_busy || n_accepted < 2100 + l * 40) @(negedge clk);
      while (frame_cycle_now() != 1) @(negedge clk);
      pulse_now(1'b1, 1'b1, rand_cfo(), 2, 1, 1'(l % 2));
    end
    wait_quiet(64'd200_000);
    check_counts("sustain");
    if (n_missing != 0 || drop_cnt != 0) fail("windows dropped with a ready consumer");
    gap_max = 0;
    for (int j = 2; j < last_bin_cyc.size(); j++)
      if (last_bin_cyc[j] - last_bin_cyc[j-1] > gap_max)
        gap_max = last_bin_cyc[j] - last_bin_cyc[j-1];
    period = real'(last_bin_cyc[last_bin_cyc.size()-1] - last_bin_cyc[1]) /
        real'(last_bin_cyc.size() - 2);
    $display(
        "cp_len %0d: sustained, %0d windows: a window every %.1f clocks, largest gap %0d (target: %0d or better)",
        CP_LEN, last_bin_cyc.size(), period, gap_max, BUDGET);
    if (period > BUDGET || gap_max > BUDGET) fail("sustained window period over 6,144 clocks");
  endtask

  // Stalled, slow and random consumers: whole windows missing, counted, the rest exact.
  task automatic test_stall();
    int windows;
    int phase_missing;
    int count_before;
    int base;
    windows = 160;
    base = n_regular + src_i.size();
    push_noise(2100, 200);
    push_ofdm(windows + 4, 12.0);
    pulse_at(base + 2101, 1'b1, 1'b1, rand_cfo(), 2, windows - 2, 1'b0);
    for (int cons_phase = 0; cons_phase < 8; cons_phase++) begin
      count_before  = n_delivered;
      phase_missing = n_missing;
      if (cons_phase % 4 == 0) begin
        ready_pct = 50;
      end else if (cons_phase % 4 == 1) begin
        stall_until = cyc + 30000 + 90000 * (cons_phase / 4);
      end else if (cons_phase % 4 == 2) begin
        slow_period = 12 + 28 * (cons_phase / 4);
      end else begin
        ready_pct = 5;
      end
      repeat (20 * SYM * PACE) @(negedge clk);
      $display("consumer phase %0d: %0d windows delivered, %0d missing so far", cons_phase,
               n_delivered - count_before, n_missing);
      slow_period = 0;
      ready_pct   = 100;
    end
    wait_quiet(64'(windows) * SYM * PACE);
    check_counts("stall");
    if (n_missing == 0) fail("no window was dropped by the stalls");
    if (n_delivered + n_missing != windows)
      fail($sformatf("%0d delivered + %0d missing != %0d windows", n_delivered, n_missing, windows
           ));
  endtask

  // Output SQNR against double precision, full scale and 30 dB backed off.
  task automatic test_sqnr();
    int windows;
    int base;
    windows = 40;
    print_sqnr = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      sqnr_min = 999.0;
      sqnr_sum = 0.0;
      sqnr_n = 0;
      base = n_regular + src_i.size();
      push_noise(2100, 8);
      push_ofdm(windows + 4, pass == 0 ? 12.0 : 42.0);
      pulse_at(base + 2100 + 1536 + CP_LEN + 4, 1'b1, 1'b1, rand_cfo(), 2, windows - 2, 1'b0);
      wait_quiet(64'(windows + 6) * SYM * PACE);
      $display("%s: %0d windows, SQNR min %.2f dB, mean %.2f dB (target >= %.0f dB each window)",
               pass == 0 ? "full scale (rms 12 dB below)" : "30 dB backed off (rms 42 dB below)",
               sqnr_n, sqnr_min, sqnr_sum / sqnr_n, pass == 0 ? SQNR_FULL : SQNR_BACKOFF);
      if (sqnr_n != windows) fail("not every window delivered");
      if (sqnr_min < (pass == 0 ? SQNR_FULL : SQNR_BACKOFF)) fail("SQNR target missed");
    end
    check_counts("sqnr");
  endtask

  // Reset right after power-up, early strobes, inverse, nocfo, enable low, restarts,
  // enable falling, clr_i, a pulse with the ring not yet full.
  task automatic test_corners();
    int s;
    int count_before;
    // a pulse with the ring still short after reset: the references are absent
    s = n_regular + src_i.size();
    push_ofdm(4, 12.0);
    pulse_at(s + 1100 + CP_LEN, 1'b1, 1'b1, rand_cfo(), 2, 1, 1'b0);
    wait_quiet(64'd200_000);
    check_counts("pulse with the ring short");
    if (n_missing_old < 1 || int'(drop_cnt) != n_missing) fail("absent windows not dropped");
    // early strobes with inverse windows and no offset estimate
    early_rate = 30;
    push_ofdm(8, 12.0);
    s = n_regular + src_i.size() + 2100;
    push_noise(2200, 100);
    push_ofdm(6, 12.0);
    pulse_at(s, 1'b1, 1'b0, rand_cfo(), 2, 3, 1'b1);
    wait_quiet(64'd400_000);
    early_rate = 0;
    check_counts("early strobes, inverse, nocfo");
    // enable low at the pulse: ignored
    count_before = n_delivered;
    push_ofdm(6, 12.0);
    pulse_at(n_regular + src_i.size() + 2 * SYM, 1'b0, 1'b1, rand_cfo(), 2, 2, 1'b0);
    wait_quiet(64'd200_000);
    if (n_delivered != count_before) fail("a pulse with enable_i low framed windows");
    // clr_i, with an early strobe in the same clock: that event is kept
    while (frame_cycle_now() != 3) @(negedge clk);
    force_early_at = cyc + 2;
    @(negedge clk);
    @(negedge clk);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    repeat (4) @(negedge clk);
    check_counts("clr_i with an early strobe in its clock");
    if (overrun_cnt != 1 || drop_cnt != 0 || restart_cnt != 0 || nocfo)
      fail("clr_i: flags and counts not cleared, or the event of its clock lost");
    // restarts: a pulse while real-time payload windows are pending
    for (int k = 0; k < 4; k++) begin
      push_ofdm(12, 12.0);
      s = n_regular + src_i.size() + 3 * SYM;
      pulse_at(s, 1'b1, 1'b1, rand_cfo(), ffm_rng_range(0, 2), 8, 1'b0);
      pulse_at(s + 2 * SYM + ffm_rng_range(10, SYM), 1'b1, 1'b1, rand_cfo(), 2, 2, 1'(k % 2));
      wait_quiet(64'd400_000);
    end
    check_counts("restarts");
    if (exp_restart != 4)
      fail($sformatf("%0d restarts by the model's reckoning, expected 4", exp_restart));
    // enable falling with sym_count 0: the pending window is delivered, then nothing
    push_ofdm(16, 12.0);
    s = n_regular + src_i.size() + 2 * SYM;
    pulse_at(s, 1'b1, 1'b1, rand_cfo(), 1, 0, 1'b0);
    while (n_accepted < s + 6 * SYM + 100) @(negedge clk);
    enable = 1'b0;
    stop_after_next = 1'b1;
    wait_quiet(64'd400_000);
    enable = 1'b1;
    check_counts("enable falling");
    // reset in operation, then a frame again
    push_ofdm(8, 12.0);
    pulse_at(n_regular + src_i.size() + 3 * SYM, 1'b1, 1'b1, rand_cfo(), 2, 4, 1'b0);
    repeat (20000) @(negedge clk);
    reset_in_operation();
    s = n_regular + src_i.size();
    push_noise(2100, 100);
    push_ofdm(4, 12.0);
    pulse_at(s + 2100 + SYM + CP_LEN, 1'b1, 1'b1, rand_cfo(), 2, 1, 1'b0);
    wait_quiet(64'd400_000);
    check_counts("after reset in operation");
    if (n_missing != 0) fail("a window was missing after reset");
  endtask

  initial begin
    string names[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    read_cases({"ff_top_", test_name}, names);
    ffm_rng_seed(ffm_seed(names[0]));
    ffm_blk_config(PACE, CP_LEN, CP_BACKOFF);
    $display("test %s, seed name %s, cp_len %0d, cp_backoff %0d (back-off b = %0d)", test_name,
             names[0], CP_LEN, CP_BACKOFF, ffm_backoff(CP_LEN, CP_BACKOFF));
    rst_n = 1'b0;
    sym_start = 1'b0;
    enable = 1'b1;
    cfo_valid = 1'b1;
    cfo = '0;
    ref_windows = 2'd2;
    sym_count = 16'd1;
    inverse = 1'b0;
    clr = 1'b0;
    smp_i = '0;
    smp_q = '0;
    out_ready = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "frames": test_frames();
      "stream": test_stream();
      "sustain": test_sustain();
      "stall": test_stall();
      "sqnr": test_sqnr();
      "corners": test_corners();
      default: fail({"unknown test ", test_name});
    endcase
    $display("clocks %0d, windows delivered %0d, restarts %0d", cyc, n_delivered, n_restarts_total);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

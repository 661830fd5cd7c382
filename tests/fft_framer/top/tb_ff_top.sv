// Top-level bench of fft_framer against the reference model over DPI-C (fft_framer
// specification, "Verification"): every clock as the clock-level model, every value as the
// bit-true block model, the flags and counts; +test=frames|stream|sustain|stall|sqnr|
// corners|gaps|timing|wrap|abandon; cp_len, cp_backoff and clks_per_sample from the
// parameters CP_LEN, CP_BACKOFF and CLKS_PER_SAMPLE.

module tb_ff_top;
  import ff_pkg::*;
  import ffm_dpi_pkg::*;
  import ff_tb_pkg::*;

  parameter int CP_LEN = 128;
  parameter int CP_BACKOFF = FFM_CP_BACKOFF;
  parameter int CLKS_PER_SAMPLE = 16;

  localparam ff_cfg_t CFG = '{
      clks_per_sample: CLKS_PER_SAMPLE,
      cp_len: CP_LEN,
      fft_len: 512,
      ring_depth: 2048,
      drop_margin: 16,
      cp_backoff: CP_BACKOFF
  };
  localparam int PACE = CLKS_PER_SAMPLE;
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
  logic                       abandon;
  logic        [   CNT_W-1:0] overrun_cnt;
  logic        [   CNT_W-1:0] restart_cnt;
  logic        [   CNT_W-1:0] drop_cnt;
  logic        [   CNT_W-1:0] abandon_cnt;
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
      .abandon_o    (abandon),
      .overrun_cnt_o(overrun_cnt),
      .restart_cnt_o(restart_cnt),
      .drop_cnt_o   (drop_cnt),
      .abandon_cnt_o(abandon_cnt),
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
  int gap_lo = 0;  // when set, regular strobes gap_lo to gap_hi clocks apart
  int gap_hi = 0;
  int early_rate = 0;  // per mille of clocks with an early strobe
  longint next_strobe = 4;
  longint last_regular = -100;
  int noise_amp = 8;  // idle stream when the source is empty
  longint force_early_at = -1;  // an early strobe in this clock
  int n_regular = 0;  // regular strobes since reset: the index of the next is n_regular

  function automatic int next_gap();
    if (gap_lo > 0) return gap_hi > gap_lo ? ffm_rng_range(gap_lo, gap_hi) : gap_lo;
    return PACE + (gap_extra > 0 ? ffm_rng_range(0, gap_extra) : 0);
  endfunction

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
      next_strobe = cyc + next_gap();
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

  // the window-level reckoning since reset or clr_i
  int exp_restart = 0;  // pulses that replaced an unfinished list of the block model
  int n_missing = 0;  // windows not delivered: dropped, abandoned or forgotten by a restart
  int n_missing_old = 0;  // of them too old when they became ready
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
  // loaded values by window, keyed by the model's list, kind and index
  class loaded_c;
    int yi[N];
    int yq[N];
    int n;
  endclass
  loaded_c loaded[string];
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
  // delivered windows kept for a test's own scoring
  class kept_win_c;
    int kind;
    int index;
    int exponent;
    int re[N];
    int im[N];
  endclass
  bit keep_windows = 1'b0;
  kept_win_c kept[$];

  function automatic void keep_window();
    kept_win_c kw = new();
    kw.kind = got_kind;
    kw.index = got_index;
    kw.exponent = got_exp;
    for (int k = 0; k < N; k++) begin
      kw.re[k] = got_i[k];
      kw.im[k] = got_q[k];
    end
    kept.push_back(kw);
  endfunction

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
        exp_restart = 0;
        n_missing = 0;
        n_missing_old = 0;
      end
      accept = smp_valid && (!have_last || cyc - last_accept >= PACE);
      if (accept) begin
        have_last = 1'b1;
        last_accept = cyc;
        last_sc = cyc;
        acc_q.push_back('{cyc, int'(smp_i), int'(smp_q)});
        n_accepted++;
      end
      capture_load();
      check_output();
      ctl_check();
      abandon_props();
      ffm_ctl_step(int'(smp_valid), int'(sym_start), int'(enable), int'(cfo), int'(cfo_valid),
                   int'(ref_windows), int'(sym_count), int'(inverse), int'(out_ready), int'(clr));
      if (sym_start && enable) after_pulse();
    end
    cyc <= cyc + 1;
  end

  // Every clock against the clock-level model: out_valid_o, the window, bin, value and
  // exponent of a valid output (the values from the block model's window of that list,
  // kind and index), every flag and count.
  int n_ctl_values = 0;
  int n_ctl_errors_seen = 0;
  task automatic ctl_check();
    int m_list, m_kind, m_index, m_inv, m_bin, m_valid;
    int w, oi, oq, kind, index, inv, start, ph, e, list, too_old;
    m_valid = ffm_ctl_out(m_list, m_kind, m_index, m_inv, m_bin);
    if (m_valid != int'(out_valid)) begin
      fail($sformatf(
           "out_valid_o %0d, the clock-level model %0d (its window list %0d kind %0d index %0d bin %0d)",
           out_valid,
           m_valid,
           m_list,
           m_kind,
           m_index,
           m_bin
           ));
    end else if (m_valid != 0) begin
      n_ctl_values++;
      if (int'(out_kind) != m_kind || int'(out_index) != m_index || int'(out_inverse) != m_inv ||
          int'(out_bin) != m_bin || out_last != (m_bin == N - 1))
        fail($sformatf(
             "output kind %0d index %0d inverse %0d bin %0d last %0d, the model kind %0d index %0d inverse %0d bin %0d",
             out_kind,
             out_index,
             out_inverse,
             out_bin,
             out_last,
             m_kind,
             m_index,
             m_inv,
             m_bin
             ));
      w = ffm_blk_find(m_list, m_kind, m_index);
      if (w < 0)
        fail($sformatf(
             "the model's window list %0d kind %0d index %0d not computed", m_list, m_kind, m_index
             ));
      else begin
        void'(ffm_blk_win(w, kind, index, inv, start, ph, e, list, too_old));
        ffm_blk_bin(w, m_bin, oi, oq);
        if (int'(out_i) != oi || int'(out_q) != oq || int'(out_exp) != e)
          fail($sformatf(
               "list %0d kind %0d index %0d bin %0d: %0d %0d exponent %0d, model %0d %0d exponent %0d",
               m_list,
               m_kind,
               m_index,
               m_bin,
               out_i,
               out_q,
               out_exp,
               oi,
               oq,
               e
               ));
      end
    end
    if (int'(overrun) != ffm_ctl_flag(
            FFM_FL_OVERRUN
        ) || int'(restart) != ffm_ctl_flag(
            FFM_FL_RESTART
        ) || int'(drop) != ffm_ctl_flag(
            FFM_FL_DROP
        ) || int'(abandon) != ffm_ctl_flag(
            FFM_FL_ABANDON
        ) || int'(nocfo) != ffm_ctl_flag(
            FFM_FL_NOCFO
        ))
      fail($sformatf(
           "flags overrun %0d restart %0d drop %0d abandon %0d nocfo %0d, the model %0d %0d %0d %0d %0d",
           overrun,
           restart,
           drop,
           abandon,
           nocfo,
           ffm_ctl_flag(
               FFM_FL_OVERRUN
           ),
           ffm_ctl_flag(
               FFM_FL_RESTART
           ),
           ffm_ctl_flag(
               FFM_FL_DROP
           ),
           ffm_ctl_flag(
               FFM_FL_ABANDON
           ),
           ffm_ctl_flag(
               FFM_FL_NOCFO
           )
           ));
    if (int'(overrun_cnt) != ffm_ctl_count(
            FFM_FL_OVERRUN
        ) || int'(restart_cnt) != ffm_ctl_count(
            FFM_FL_RESTART
        ) || int'(drop_cnt) != ffm_ctl_count(
            FFM_FL_DROP
        ) || int'(abandon_cnt) != ffm_ctl_count(
            FFM_FL_ABANDON
        ))
      fail($sformatf(
           "counts overrun %0d restart %0d drop %0d abandon %0d, the model %0d %0d %0d %0d",
           overrun_cnt,
           restart_cnt,
           drop_cnt,
           abandon_cnt,
           ffm_ctl_count(
               FFM_FL_OVERRUN
           ),
           ffm_ctl_count(
               FFM_FL_RESTART
           ),
           ffm_ctl_count(
               FFM_FL_DROP
           ),
           ffm_ctl_count(
               FFM_FL_ABANDON
           )
           ));
    if (ffm_ctl_errors() != n_ctl_errors_seen) begin
      n_ctl_errors_seen = ffm_ctl_errors();
      fail("the clock-level model found its own state inconsistent");
    end
  endtask

  task automatic handle_pulse();
    int r;
    n_pulses++;
    r = ffm_blk_pulse(int'(enable), int'(cfo), int'(cfo_valid), int'(ref_windows), int'(sym_count),
                      int'(inverse));
    if (enable) begin
      n_enabled++;
      if (r == 2) begin
        exp_restart++;
        n_restarts_total++;
      end
      last_pulse_cyc = cyc;
      want_first_lat = 1'b1;
    end
    model_catch_up();
  endtask

  function automatic string win_key(input int list, input int kind, input int index);
    return $sformatf("%0d/%0d/%0d", list, kind, index);
  endfunction

  // The engine's load port against the clock-level model (valid, first, last, window),
  // except in an abandon clock, where a value on it is not taken; the values are kept
  // by window for the check against the block model once the window is delivered.
  task automatic capture_load();
`ifndef GATE_LEVEL
    int m_list, m_kind, m_index, m_n, m_valid;
    string key;
    if (ffm_ctl_abandon_clock() != 0) return;
    m_valid = ffm_ctl_ld(m_list, m_kind, m_index, m_n);
    if (m_valid != int'(dut.ld.valid)) begin
      fail($sformatf("load port valid %0d, the clock-level model %0d", dut.ld.valid, m_valid));
      return;
    end
    if (m_valid == 0) return;
    if (dut.ld.first != (m_n == 0) || dut.ld.last != (m_n == N - 1) ||
        int'(dut.ld.meta.kind) != m_kind || int'(dut.ld.meta.index) != m_index)
      fail($sformatf(
           "load port first %0d last %0d kind %0d index %0d, the model value %0d of kind %0d index %0d",
           dut.ld.first,
           dut.ld.last,
           dut.ld.meta.kind,
           dut.ld.meta.index,
           m_n,
           m_kind,
           m_index
           ));
    key = win_key(m_list, m_kind, m_index);
    if (m_n == 0 || !loaded.exists(key)) begin
      loaded[key]   = new();
      loaded[key].n = 0;
    end
    if (loaded[key].n < N) begin
      loaded[key].yi[loaded[key].n] = int'(dut.ld.i);
      loaded[key].yq[loaded[key].n] = int'(dut.ld.q);
    end
    loaded[key].n++;
`endif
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

  // Count a window as missing: dropped, abandoned or forgotten by a restart.
  function automatic void miss(input int w);
    n_missing++;
    if (win_too_old(w)) n_missing_old++;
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
      return;
    end
    for (int j = 0; j < found; j++) miss(exp_w[j]);
    if (win_too_old(exp_w[found]))
      fail($sformatf("model window %0d (too old or absent) was delivered", exp_w[found]));
    check_loaded_and_sqnr(exp_w[found]);
    for (int j = 0; j <= found; j++) void'(exp_w.pop_front());
    n_delivered++;
    n_delivered_kind[got_kind]++;
    if (keep_windows) keep_window();
    last_bin_cyc.push_back(cyc);
    if (want_first_lat) begin
      first_lat = cyc - last_pulse_cyc;
      want_first_lat = 1'b0;
    end
  endtask

  // The engine's loaded values against the model's derotated ones, and the SQNR of the
  // output against a double-precision DFT of those same values.
  task automatic check_loaded_and_sqnr(input int w);
`ifndef GATE_LEVEL
    int yi, yq;
    int kind, index, inv, start, ph, e, list, too_old;
    real rr, ri, sig, err, scale, sq;
    string key;
    void'(ffm_blk_win(w, kind, index, inv, start, ph, e, list, too_old));
    key = win_key(list, kind, index);
    if (!loaded.exists(key) || loaded[key].n != N) begin
      fail($sformatf(
           "window %0d delivered, its %0d values not seen whole on the load port",
           w,
           loaded.exists(
               key
           ) ? loaded[key].n : 0
           ));
      return;
    end
    for (int n = 0; n < N; n++) begin
      ffm_blk_loaded(w, n, yi, yq);
      if (yi != loaded[key].yi[n] || yq != loaded[key].yq[n]) begin
        fail($sformatf(
             "window %0d: loaded value %0d is %0d %0d, model %0d %0d",
             w,
             n,
             loaded[key].yi[n],
             loaded[key].yq[n],
             yi,
             yq
             ));
        break;
      end
    end
    for (int n = 0; n < N; n++) ffm_fft_put(0, n, loaded[key].yi[n], loaded[key].yq[n]);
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
    loaded.delete(key);
`endif
  endtask

  // ---------------------------------------------------------------- abandon rule
  // Properties of the abandon rule (specification, "Framing") on the block's own
  // outputs and its framer's win_o, each window named by the clock-level model's list:
  // every win_o as the model's; the first window of a pulse sent 3 clocks after it; its
  // second (reference 1) within 566 clocks when the consumer takes every value; after
  // the pulse at most the one window that was unloading leaves before the new pulse's
  // first window, and nothing of an earlier pulse after it; sent minus delivered equals
  // the abandon count.
  longint p_pulse_cyc[int];
  int p_refs[int];
  bit p_ready[int];
  longint p_first_sent[int];
  longint p_ref1_sent[int];
  bit p_dropped[int];  // a window of the list dropped before its reference 1 was sent
  int p_latest = -1;
  bit p_unl_valid = 1'b0;
  int p_unl_list;
  int p_unl_kind;
  int p_unl_index;
  int p_old_after = 0;
  bit p_new_started = 1'b0;
  longint n_sent_total = 0;
  longint n_whole_total = 0;
  int n_pulse_w[2] = '{0, 0};  // pulses without / with a sample presented in the pulse clock
  int n_ref1_checked = 0;
  int n_first_checked = 0;

  function automatic void first_window_of(input int refs, output int kind, output int index);
    kind  = refs >= 1 ? FFM_KIND_REF : FFM_KIND_PAY;
    index = refs >= 2 ? 0 : 1;
  endfunction

  // The checks of a list once the next pulse has come (in clock t_next) or the test ends.
  function automatic void close_list(input int list, input longint t_next);
    longint t;
    if (!p_pulse_cyc.exists(list)) return;
    t = p_pulse_cyc[list];
    // a list whose ring is short (a drop before reference 1) has no such guarantee
    if (p_dropped.exists(list)) return;
    if (t_next > t + 2) begin
      n_first_checked++;
      if (!p_first_sent.exists(list))
        fail($sformatf("list %0d: its first window never sent", list));
      else if (p_first_sent[list] != t + 3)
        fail($sformatf(
             "list %0d: first window sent %0d clocks after the pulse, not 3",
             list,
             p_first_sent[list] - t
             ));
    end
    if (p_refs[list] >= 2 && p_ready[list] && t_next > t + 566) begin
      n_ref1_checked++;
      if (!p_ref1_sent.exists(list))
        fail($sformatf("list %0d: reference 1 not sent, the consumer ready", list));
      else if (p_ref1_sent[list] > t + 566)
        fail($sformatf(
             "list %0d: reference 1 sent %0d clocks after the pulse (at most 566)",
             list,
             p_ref1_sent[list] - t
             ));
    end
  endfunction

  task automatic after_pulse();
    int list;
    list = ffm_ctl_list();
    close_list(p_latest, cyc);
    p_pulse_cyc[list] = cyc;
    p_refs[list] = ref_windows >= 2 ? 2 : int'(ref_windows);
    p_ready[list] = 1'b1;
    p_unl_valid = ffm_ctl_unloading(p_unl_list, p_unl_kind, p_unl_index) != 0;
    p_old_after = 0;
    p_new_started = 1'b0;
    p_latest = list;
    n_pulse_w[frame_cycle_now()==0?1 : 0]++;
  endtask

  task automatic abandon_props();
    int m_list, m_kind, m_index, m_start, m_phase, m_valid, k, i;
    bit win_ok;
    m_valid = ffm_ctl_win_o(m_list, m_kind, m_index, m_start, m_phase);
`ifdef GATE_LEVEL
    win_ok = 1'b1;  // the netlist has no framer port: the model's win_o alone
`else
    win_ok = m_valid == int'(dut.win.valid);
    if (!win_ok) fail($sformatf("win_o %0d, the clock-level model %0d", dut.win.valid, m_valid));
    else if (m_valid != 0 && (int'(dut.win.meta.kind) != m_kind ||
             int'(dut.win.meta.index) != m_index || int'(dut.win.start) != m_start ||
             int'(dut.win.phase) != m_phase))
      fail($sformatf(
           "win_o kind %0d index %0d start %0d phase %0d, the model %0d %0d %0d %0d",
           dut.win.meta.kind,
           dut.win.meta.index,
           dut.win.start,
           dut.win.phase,
           m_kind,
           m_index,
           m_start,
           m_phase
           ));
`endif
    if (win_ok && m_valid != 0) begin
      n_sent_total++;
      if (p_refs.exists(m_list)) begin
        first_window_of(p_refs[m_list], k, i);
        if (m_kind == k && m_index == i && !p_first_sent.exists(m_list)) p_first_sent[m_list] = cyc;
        if (m_kind == FFM_KIND_REF && m_index == 1) p_ref1_sent[m_list] = cyc;
      end
    end
    if (out_valid && !out_ready && p_latest >= 0 && !p_ref1_sent.exists(p_latest))
      p_ready[p_latest] = 1'b0;
    if (ffm_ctl_event(1) != 0 && p_latest >= 0 && !p_ref1_sent.exists(p_latest))
      p_dropped[p_latest] = 1'b1;
    if (!(out_valid && out_ready)) return;
    m_valid = ffm_ctl_out(m_list, m_kind, m_index, i, k);
    if (out_last) n_whole_total++;
    if (out_bin != 0 || p_latest < 0) return;
    if (m_list != p_latest) begin
      p_old_after++;
      if (p_new_started || p_old_after > 1 || !p_unl_valid || m_list != p_unl_list ||
          m_kind != p_unl_kind || m_index != p_unl_index)
        fail($sformatf(
             "window of list %0d kind %0d index %0d left after the pulse of list %0d, not the one unloading",
             m_list,
             m_kind,
             m_index,
             p_latest
             ));
    end else if (!p_new_started) begin
      p_new_started = 1'b1;
      first_window_of(p_refs[p_latest], k, i);
      if (!p_dropped.exists(p_latest) && (int'(out_kind) != k || int'(out_index) != i))
        fail($sformatf(
             "list %0d: first window out kind %0d index %0d, not its first",
             p_latest,
             out_kind,
             out_index
             ));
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

  // Flags and counts are compared with the clock-level model in every clock (ctl_check);
  // here the window-level reckoning: windows the block model computed and the block did
  // not deliver are drops, abandoned or forgotten by a restart.
  task automatic check_counts(input string where);
    $display(
        "%s: delivered %0d (ref %0d, payload %0d), missing %0d (too old when ready %0d), drop_cnt %0d, abandon_cnt %0d,",
        where, n_delivered, n_delivered_kind[0], n_delivered_kind[1], n_missing, n_missing_old,
        drop_cnt, abandon_cnt);
    $display(
        "  overrun_cnt %0d, restart_cnt %0d, nocfo %0d; model: %0d abandon events, %0d abandoned",
        overrun_cnt, restart_cnt, nocfo, ffm_ctl_figure(0), ffm_ctl_figure(1));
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
    ffm_ctl_reset();
    acc_q = {};
    have_last = 1'b0;
    n_accepted = 0;
    n_regular = 0;
    n_enabled = 0;
    last_sc = -100;
    exp_w = {};
    n_model_windows = 0;
    stop_after_next = 1'b0;
    exp_restart = 0;
    n_missing = 0;
    n_missing_old = 0;
    got_n = 0;
    loaded.delete();
    hold_valid = 1'b0;
    want_first_lat = 1'b0;
    src_i = {};
    src_q = {};
    p_pulse_cyc.delete();
    p_refs.delete();
    p_ready.delete();
    p_first_sent.delete();
    p_ref1_sent.delete();
    p_dropped.delete();
    p_latest = -1;
    p_unl_valid = 1'b0;
    n_sent_total = 0;
    n_whole_total = 0;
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

  // The engine kept busy: a new pulse (three windows in the ring) as soon as the earlier
  // list's last window has begun to unload, so that a window always waits and nothing
  // is abandoned; the pulse is timed from the clock-level model's state. The sustained
  // window period, and the largest gap inside a backlog.
  function automatic bit model_engine_drained();
    for (int b = 0; b < 2; b++)
    if (ffm_ctl_phase(b) != FFM_PH_EMPTY && ffm_ctl_phase(b) != FFM_PH_UNLOAD) return 1'b0;
    return ffm_ctl_state() == FFM_ST_IDLE;
  endfunction

  task automatic test_sustain();
    int lists;
    longint gap_max;
    longint gap_backlog_max;
    real period;
    lists = 24;
    push_noise(2100, 200);
    push_ofdm(lists * 3 + 20, 12.0);
    wait (n_accepted > 2100);
    for (int l = 0; l < lists; l++) begin
      while (!model_engine_drained() || n_accepted < 2100 + l * 40) @(negedge clk);
      while (frame_cycle_now() != 1) @(negedge clk);
      pulse_now(1'b1, 1'b1, rand_cfo(), 2, 1, 1'(l % 2));
    end
    wait_quiet(64'd200_000);
    check_counts("sustain");
    if (n_missing != 0 || drop_cnt != 0 || abandon_cnt != 0)
      fail("windows dropped or abandoned with a ready consumer");
    gap_max = 0;
    gap_backlog_max = 0;
    for (int j = 2; j < last_bin_cyc.size(); j++) begin
      if (last_bin_cyc[j] - last_bin_cyc[j-1] > gap_max)
        gap_max = last_bin_cyc[j] - last_bin_cyc[j-1];
      // windows j-1 and j of the same list (three a list): the engine's own rate
      if (j % 3 != 0 && last_bin_cyc[j] - last_bin_cyc[j-1] > gap_backlog_max)
        gap_backlog_max = last_bin_cyc[j] - last_bin_cyc[j-1];
    end
    period = real'(last_bin_cyc[last_bin_cyc.size()-1] - last_bin_cyc[1]) /
        real'(last_bin_cyc.size() - 2);
    $display(
        "cp_len %0d: sustained, %0d windows: a window every %.1f clocks, largest gap %0d (target: %0d or better)",
        CP_LEN, last_bin_cyc.size(), period, gap_max, BUDGET);
    $display("cp_len %0d: inside a backlog a window every <= %0d clocks", CP_LEN, gap_backlog_max);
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

  // Pulse in frame cycle c (1 .. gap - 1) of accepted sample s, or for c = 0 in frame
  // cycle 0 of sample s + 1: either refers to s (specification, "Interface").
  task automatic pulse_at_cycle(input int s, input int c, input bit en, input bit cv,
                                input int cfo_v, input int refs, input int count, input bit inv);
    forever begin
      @(negedge clk);
      if (c > 0 && n_accepted == s + 1 && frame_cycle_now() == c) break;
      if (c == 0 && n_accepted == s + 2 && frame_cycle_now() == 0) break;
      if (n_accepted > s + 2 || (c > 0 && n_accepted == s + 2)) begin
        fail($sformatf("pulse for sample %0d in its cycle %0d came too late", s, c));
        break;
      end
    end
    pulse_now(en, cv, cfo_v, refs, count, inv);
  endtask

  // Samples slower than one per clks_per_sample clocks: per frame of the model's
  // generator a fixed gap (the shortest, the longest of 255, one between) or a gap
  // drawn per sample, some frames with early strobes; the pulse in a random clock of
  // its sample's gap. Every window against the model, none missing; a reset in
  // operation between two frames.
  task automatic test_gaps();
    string names[$];
    int lo[$];
    int hi[$];
    int total;
    int b;
    int n_pay;
    int base;
    int cfo_v;
    int c;
    int between;
    string early_note;
    string cycle_note;
    read_cases("ff_top_gaps", names);
    between = ffm_rng_range(PACE + 2, (PACE < 254 ? 254 : PACE + 40));
    if (PACE == 16) begin
      lo = {17, 255, between, 17, 17, 200};
      hi = {17, 255, between, 255, 20, 255};
    end else begin
      lo = {PACE, PACE + 1, between, PACE, PACE, PACE};
      hi = {PACE, PACE + 1, between, PACE + 40, PACE + 3, PACE};
    end
    push_noise(300, 8);
    foreach (names[f]) begin
      int g = f % lo.size();
      n_pay = 2 + f % 3;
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
      // the gap applies from the next strobe on (the queue before it is short)
      gap_lo = lo[g];
      gap_hi = hi[g];
      early_rate = (f % 3 == 1) ? 20 : 0;
      ready_pct = (f % 2 == 0) ? 100 : 70;
      c = ffm_rng_range(0, lo[g] - 1);
      early_note = early_rate > 0 ? " with early strobes" : "";
      cycle_note = c == 0 ? " of the next sample" : "";
      pulse_at_cycle(base + b + N + CP_LEN, c, 1'b1, 1'b1, cfo_v, 2, n_pay, 1'b0);
      $display(
          "frame %s: gaps %0d .. %0d clocks%s, pulse in cycle %0d%s, B at sample %0d, %0d payload symbols",
          names[f], lo[g], hi[g], early_note, c, cycle_note, base + b, n_pay);
      if (f == names.size() - 2) begin
        repeat (ffm_rng_range(3000, 9000)) @(negedge clk);
        check_counts("before reset");
        reset_in_operation();
        push_noise(300, 8);
        $display("reset in operation");
      end else begin
        wait_quiet(64'(n_pay + 4) * SYM * hi[g] + 40000);
        check_counts($sformatf("after frame %s", names[f]));
        if (n_missing != 0) fail("a window of a frame was not delivered");
      end
    end
    wait_quiet(64'd20 * SYM * 255);
    check_counts("end");
    if (n_missing != 0) fail("a window of a frame was not delivered");
    early_rate = 0;
    gap_lo = 0;
    gap_hi = 0;
  endtask

  // Boundary errors: the pulse placed from the frame's truth with a forced error tau (a
  // late boundary has tau > 0), the offset from the truth. Every window against the
  // model; the payload bins, divided by the transmitted gain, the true channel and the
  // window's known shift tau - b from the symbol (specification, "Interface", Phase of
  // the bins), give QPSK decisions that must be error-free for every tau from -8 to +8;
  // the taus of the case list beyond that are measured and printed.
  localparam real BOUNDARY_BACKOFF_DB = 14.0;
  task automatic test_timing();
    string names[$];
    int covered[int];
    int taus[$];
    int n_pay;
    int total;
    int truth_b;
    int base;
    int cfo_v;
    int b_off;
    real f_true;
    real f_est;
    real amp;
    real gain;
    read_cases("ff_top_timing", names);
    b_off = ffm_backoff(CP_LEN, CP_BACKOFF);
    amp = 2048.0 * (10.0 ** (-BOUNDARY_BACKOFF_DB / 20.0));
    // rotator's 8, the DFT's 512 and the generator's normalization 1 / sqrt(2 x 511)
    gain = 8.0 * amp * real'(N) / $sqrt(2.0 * real'(N - 1));
    keep_windows = 1'b1;
    push_noise(300, 8);
    foreach (names[f]) begin
      int tau;
      int dec;
      int errs;
      real evm_sum;
      real evm_db;
      string verdict;
      if ($sscanf(names[f], "ff_tau_%d", tau) != 1) begin
        fail($sformatf("case %s names no boundary error", names[f]));
        continue;
      end
      n_pay = 3;
      total = ffm_gen_frame(
          ffm_seed(
              names[f]
          ),
          30.0,
          ffm_rng_uniform() * 7.0 - 3.5,
          BOUNDARY_BACKOFF_DB,
          ffm_rng_range(
              200, 400
          ),
          n_pay,
          1 + f % 3,
          CP_LEN
      );
      if (total <= 0) fail("frame generator failed");
      truth_b = ffm_gen_boundary();
      f_true = ffm_gen_cfo();
      cfo_v = cfo_code(f_true);
      f_est = real'(cfo_v) / 33554432.0;
      base = n_regular + src_i.size();
      for (int n = 0; n < total; n++) begin
        src_i.push_back(ffm_gen_i(n));
        src_q.push_back(ffm_gen_q(n));
      end
      kept = {};
      ready_pct = (f % 2 == 0) ? 100 : 80;
      pulse_at(base + truth_b + tau + N + CP_LEN, 1'b1, 1'b1, cfo_v, 2, n_pay, 1'b0);
      wait_quiet(64'(n_pay + 4) * SYM * PACE + 40000);
      check_counts($sformatf("after frame %s", names[f]));
      if (n_missing != 0) fail("a window of a frame was not delivered");
      // score the payload windows
      dec = 0;
      errs = 0;
      evm_sum = 0.0;
      foreach (kept[w]) begin
        kept_win_c kw = kept[w];
        longint o;
        real scale;
        if (kw.kind != FFM_KIND_PAY) continue;
        o = ffm_win_offset(FFM_KIND_PAY, longint'(kw.index), CP_LEN, CP_BACKOFF);
        scale = real'(longint'(1) << kw.exponent);
        for (int k = 1; k < N; k++) begin
          real h_re, h_im, ph, g_re, g_im, y_re, y_im, gg, z_re, z_im, x_re, x_im;
          int sym;
          ffm_gen_chan(k, h_re, h_im);
          ph = 2.0 * 3.14159265358979323846 * (real'(k) * real'(tau - b_off) / real'(N) +
                                               f_true * real'(truth_b + tau) +
                                               (f_true - f_est) * (real'(o) + 255.5));
          g_re = gain * (h_re * $cos(ph) - h_im * $sin(ph));
          g_im = gain * (h_re * $sin(ph) + h_im * $cos(ph));
          y_re = real'(kw.re[k]) * scale;
          y_im = real'(kw.im[k]) * scale;
          gg = g_re * g_re + g_im * g_im;
          z_re = (y_re * g_re + y_im * g_im) / gg;
          z_im = (y_im * g_re - y_re * g_im) / gg;
          sym = ffm_gen_qpsk(kw.index, k);
          x_re = sym[0] ? -1.0 : 1.0;
          x_im = sym[1] ? -1.0 : 1.0;
          dec++;
          if ((z_re < 0.0) != (x_re < 0.0) || (z_im < 0.0) != (x_im < 0.0)) errs++;
          evm_sum += ((z_re - x_re) ** 2 + (z_im - x_im) ** 2) / 2.0;
        end
      end
      evm_db = dec > 0 ? 10.0 * $log10(evm_sum / real'(dec) + 1e-30) : 0.0;
      if (tau >= -8 && tau <= 8) begin
        covered[tau] = 1;
        verdict = (errs == 0 && dec == n_pay * (N - 1)) ? "error-free, as required" : "FAILED";
        if (dec != n_pay * (N - 1))
          fail($sformatf("tau %0d: %0d decisions, %0d due", tau, dec, n_pay * (N - 1)));
        if (errs != 0) fail($sformatf("tau %0d: %0d QPSK decision errors", tau, errs));
      end else begin
        verdict = "measured only";
      end
      $display(
          "boundary error tau %0d samples (window %0d from the symbol): %0d decisions, %0d errors, EVM %.1f dB: %s",
          tau, tau - b_off, dec, errs, evm_db, verdict);
      if (f == names.size() / 2) begin
        // reset in operation with the next frame's windows in the engine is not scored:
        // it runs between two frames, the block empty afterwards
        repeat (ffm_rng_range(100, 3000)) @(negedge clk);
        reset_in_operation();
        push_noise(2100, 8);
        $display("reset in operation");
      end
    end
    for (int t = -8; t <= 8; t++)
      if (!covered.exists(t)) fail($sformatf("boundary error %0d not in the case list", t));
    keep_windows = 1'b0;
    kept = {};
  endtask

  // The payload index wraps at 2^16 (sym_count_i = 0) and a list of sym_count_i = 65535
  // ends at 65535. Reaching index 65536 takes 65,536 symbols of real time (about 5e8
  // clocks); the bench jumps instead: at cp_len = 0, 65,408 windows are 511 x 2^16
  // samples, so after them every sample index, ring address and window start is the
  // same, and with cfo a multiple of 512 so is every phase; only the payload number
  // has moved on by 65,408. The bench moves the framer's payload number and the
  // model's list by that many windows in one clock (a jump in time), the model keeps
  // the true distance of every sample from B, and every window that follows is
  // checked against it.
  localparam int WRAP_JUMP = 65408;
  localparam int WRAP_AT = 120;  // payload window pending at the jump: 120 + 65,408 = 65,528
  task automatic test_wrap();
    int s0;
    int cfo_v;
    int labels  [$];
    int n_zero;
    int w_first;
`ifdef GATE_LEVEL
    fail("the wrap test forces the framer's symbol index: RTL only");
`else
    if (CP_LEN != 0) begin
      fail("the wrap test needs cp_len = 0");
      return;
    end
    keep_windows = 1'b1;
    for (int pass = 0; pass < 2; pass++) begin
      int count;
      int after;
      count = pass == 0 ? 0 : 65535;
      cfo_v = 512 * ffm_rng_range(-448, 448);
      kept = {};
      s0 = n_regular + src_i.size() + 2100 + 1;
      push_noise(2100, 200);
      push_ofdm(WRAP_AT + 40, 12.0);
      w_first = ffm_blk_windows();
      pulse_at(s0, 1'b1, 1'b1, cfo_v, 2, count, 1'b0);
      // the framer sends payload WRAP_AT - 1, then waits a symbol for WRAP_AT
      while (!(dut.win.valid && dut.win.meta.kind == FF_KIND_PAY &&
               int'(dut.win.meta.index) == WRAP_AT - 1))
      @(negedge clk);
      repeat (200) @(negedge clk);
      if (int'(dut.u_framer.nw_index_q) != WRAP_AT ||
          ffm_blk_windows() - w_first != 2 + WRAP_AT - 1)
        fail($sformatf(
             "before the jump: framer pending %0d, model windows of the list %0d",
             dut.u_framer.nw_index_q,
             ffm_blk_windows() - w_first
             ));
      if (ffm_blk_skip(longint'(WRAP_JUMP)) != 1 || ffm_ctl_skip(longint'(WRAP_JUMP)) != 1)
        fail("the model refused the jump");
      force dut.u_framer.nw_index_q = IDX_W'(WRAP_AT + WRAP_JUMP);
      @(negedge clk);
      release dut.u_framer.nw_index_q;
      $display("pass %0d: sym_count_i %0d, cfo %0d: payload %0d pending, moved on to %0d", pass,
               count, cfo_v, WRAP_AT, (WRAP_AT + WRAP_JUMP) % 65536);
      // pass 0: windows 65528 .. 65535, 0 .. 8, then enable_i falls; pass 1: the list ends
      after = pass == 0 ? 17 : 8;
      while (kept.size() < 2 + WRAP_AT - 1 + after && cyc < 64'd50_000_000) @(negedge clk);
      if (pass == 0) begin
        enable = 1'b0;
        stop_after_next = 1'b1;
      end
      wait_quiet(64'd200_000);
      enable = 1'b1;
      check_counts($sformatf("wrap pass %0d", pass));
      if (n_missing != 0 || drop_cnt != 0) fail("windows missing with a ready consumer");
      labels = {};
      foreach (kept[w]) if (kept[w].kind == FFM_KIND_PAY) labels.push_back(kept[w].index);
      for (int j = 1; j < labels.size(); j++)
      if (labels[j] != ((labels[j-1] == WRAP_AT - 1) ? (WRAP_AT + WRAP_JUMP) % 65536 :
                          (labels[j-1] + 1) % 65536))
        fail($sformatf("payload %0d followed by %0d", labels[j-1], labels[j]));
      n_zero = 0;
      foreach (labels[j]) if (labels[j] == 0) n_zero++;
      $display("pass %0d: %0d payload windows, the last %0d, index 0 seen %0d times", pass,
               labels.size(), labels.size() > 0 ? labels[labels.size()-1] : -1, n_zero);
      if (pass == 0 && (n_zero != 1 || labels.size() < WRAP_AT - 1 + 17))
        fail("sym_count_i = 0: the payload index did not wrap from 65535 to 0");
      if (pass == 1 && (labels.size() == 0 || labels[labels.size()-1] != 65535 || n_zero != 0))
        fail("sym_count_i = 65535: the list did not end with payload 65535");
    end
    // reset in operation while a list runs, then a short list
    push_ofdm(8, 12.0);
    pulse_at(n_regular + src_i.size() - 4 * N, 1'b1, 1'b1, rand_cfo(), 2, 0, 1'b0);
    repeat (30000) @(negedge clk);
    reset_in_operation();
    s0 = n_regular + src_i.size() + 2100 + 1;
    push_noise(2100, 100);
    push_ofdm(3, 12.0);
    pulse_at(s0, 1'b1, 1'b1, rand_cfo(), 2, 1, 1'b0);
    wait_quiet(64'd100_000);
    check_counts("after reset in operation");
    if (n_missing != 0) fail("a window was missing after reset");
    keep_windows = 1'b0;
    kept = {};
`endif
  endtask

  // A pulse in every state of the block against the clock-level model (specification,
  // "Framing", the abandon rule): each target is a state of the framer and the two
  // buffers, reached by waiting for it in the model's state and pulsing in that clock;
  // consumer ready, slow or stalled. Every clock as the model (windows, values, flags,
  // counts), the properties of abandon_props, the model's cover points, then the
  // counts saturating, clr_i in an abandon clock and a reset in operation.
  localparam int N_TARGETS = 21;
  localparam string TARGET_NAME[N_TARGETS] = '{
      "idle",
      "a window in the loader, the buffers empty",
      "loading, the other buffer transforming",
      "a buffer full, the framer settling",
      "full, the other buffer transforming",
      "transforming, the framer waiting",
      "transforming, the framer idle",
      "done, its first unload read in the pulse clock",
      "done behind a stalled unload",
      "unloading, the other buffer transforming",
      "unloading, the other buffer loading",
      "unloading alone",
      "bin 511 taken in the abandon clock",
      "stalled consumer, both buffers busy",
      "waiting, the engine empty",
      "two pulses in consecutive clocks",
      "loading and transforming, a sample presented in the pulse clock",
      "full and transforming, a sample presented in the pulse clock",
      "the last value of a load in the pulse clock",
      "the last clock of a transform",
      "bin 511 handed over in the pulse clock, the next window done"
  };
  int target_hits[N_TARGETS];

  function automatic bit model_has(input int ph);
    return ffm_ctl_phase(0) == ph || ffm_ctl_phase(1) == ph;
  endfunction

  function automatic bit target_now(input int tgt);
    int st;
    bit stalled;
    st = ffm_ctl_state();
    stalled = cyc < stall_until;
    case (tgt)
      0: return st == FFM_ST_IDLE && !ffm_ctl_active();
      1:
      return st == FFM_ST_LOAD && ffm_ctl_phase(
          0
      ) == FFM_PH_EMPTY && ffm_ctl_phase(
          1
      ) == FFM_PH_EMPTY;
      2: return st == FFM_ST_LOAD && model_has(FFM_PH_LOAD) && model_has(FFM_PH_XFORM);
      3: return st == FFM_ST_SETTLE && model_has(FFM_PH_FULL);
      4: return model_has(FFM_PH_FULL) && model_has(FFM_PH_XFORM);
      5: return st == FFM_ST_WAIT && model_has(FFM_PH_XFORM) && model_has(FFM_PH_EMPTY);
      6: return st == FFM_ST_IDLE && model_has(FFM_PH_XFORM) && model_has(FFM_PH_EMPTY);
      7: return ffm_ctl_phase(ffm_ctl_pointer(2)) == FFM_PH_DONE && !stalled;
      8: return stalled && model_has(FFM_PH_DONE) && model_has(FFM_PH_UNLOAD);
      9: return !stalled && model_has(FFM_PH_UNLOAD) && model_has(FFM_PH_XFORM);
      10: return !stalled && model_has(FFM_PH_UNLOAD) && model_has(FFM_PH_LOAD);
      11:
      return !stalled && model_has(FFM_PH_UNLOAD) && model_has(FFM_PH_EMPTY) && st != FFM_ST_LOAD;
      12: begin
        for (int b = 0; b < 2; b++)
        if (ffm_ctl_phase(
                b
            ) == FFM_PH_UNLOAD && ffm_ctl_taken(
                b
            ) == N - 2 && !stalled && ready_pct == 100)
          return 1'b1;
        return 1'b0;
      end
      13:
      return stalled && model_has(
          FFM_PH_UNLOAD
      ) && (model_has(
          FFM_PH_XFORM
      ) || model_has(
          FFM_PH_DONE
      ));
      14:
      return st == FFM_ST_WAIT && ffm_ctl_phase(
          0
      ) == FFM_PH_EMPTY && ffm_ctl_phase(
          1
      ) == FFM_PH_EMPTY;
      15: return model_has(FFM_PH_XFORM) || model_has(FFM_PH_LOAD);
      16: return st == FFM_ST_LOAD && model_has(FFM_PH_XFORM) && frame_cycle_now() == 0;
      17: return model_has(FFM_PH_FULL) && model_has(FFM_PH_XFORM) && frame_cycle_now() == 0;
      18: begin
        int l, k, i, n;
        return st == FFM_ST_LOAD && ffm_ctl_ld(l, k, i, n) != 0 && n == N - 1;
      end
      19: return ffm_ctl_xform_last(0) != 0 || ffm_ctl_xform_last(1) != 0;
      20: return model_has(FFM_PH_UNLOAD) && model_has(FFM_PH_DONE) && ffm_ctl_handover() == N - 1;
      default: return 1'b0;
    endcase
  endfunction

  // A target of the saturation and reset phases, on the list already running.
  task automatic wait_target(input int tgt);
    longint deadline;
    deadline = cyc + 100000;
    while (!target_now(tgt) && cyc < deadline) @(negedge clk);
    if (!target_now(tgt)) fail($sformatf("target \"%s\" not reached", TARGET_NAME[tgt]));
  endtask

  task automatic abandon_pulse();
    int refs;
    refs = ffm_rng_range(0, 9) < 8 ? 2 : ffm_rng_range(0, 1);
    pulse_now(1'b1, 1'(ffm_rng_range(0, 9) != 0), rand_cfo(), refs, ffm_rng_range(1, 4),
              1'(ffm_rng_range(0, 3) == 0));
  endtask

  task automatic test_abandon();
    int rounds;
    int misses;
    longint deadline;
    bit hit;
    rounds = 4;
    misses = 0;
    push_noise(2100, 200);
    push_ofdm(30, 12.0);
    wait (n_accepted > 2100);
    foreach (target_hits[t]) target_hits[t] = 0;
    for (int r = 0; r < rounds; r++) begin
      for (int tgt = 0; tgt < N_TARGETS; tgt++) begin
        hit = 1'b0;
        for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
          if (src_i.size() < 20 * SYM) push_ofdm(30, 12.0);
          ready_pct = 100;
          // something to abandon: a list with real-time payload behind its backlog
          if (tgt != 0 && !ffm_ctl_active()) begin
            @(negedge clk);
            pulse_now(1'b1, 1'b1, rand_cfo(), 2, ffm_rng_range(3, 5), 1'b0);
          end
          if (tgt == 10) begin
            // a pulse while a window unloads alone: its first window loads beside it
            deadline = cyc + 60000;
            while (!(model_has(
                FFM_PH_UNLOAD
            ) && model_has(
                FFM_PH_EMPTY
            ) && ffm_ctl_state() != FFM_ST_LOAD) && cyc < deadline)
            @(negedge clk);
            abandon_pulse();
          end
          // a slow consumer: the next window is done before the previous one is out
          if (tgt == 20) ready_pct = 8;
          if (tgt == 8 || tgt == 13) begin
            // stall the consumer once a window is unloading
            deadline = cyc + 60000;
            while (!model_has(FFM_PH_UNLOAD) && cyc < deadline) @(negedge clk);
            stall_until = cyc + ffm_rng_range(2000, 30000);
          end
          deadline = cyc + 60000;
          forever begin
            @(negedge clk);
            if (target_now(tgt)) begin
              hit = 1'b1;
              break;
            end
            if (cyc >= deadline) break;
          end
          if (!hit) continue;
          abandon_pulse();
          if (tgt == 15) abandon_pulse();
          target_hits[tgt]++;
          // let the new list run a while before the next target
          repeat (ffm_rng_range(0, 3000)) @(negedge clk);
        end
        if (!hit) misses++;
      end
    end
    stall_until = 0;
    ready_pct   = 100;
    wait_quiet(64'd400_000);
    close_list(p_latest, cyc + 100000);
    check_counts("abandon");
    foreach (target_hits[t]) $display("target %s: %0d pulses", TARGET_NAME[t], target_hits[t]);
    for (int c = 0; c < FFM_COV_N; c++) $display("model cover point %0d: %0d", c, ffm_ctl_cover(c));
    $display(
        "pulses without / with a sample in the pulse clock: %0d / %0d; first windows checked %0d, reference 1 latencies %0d",
        n_pulse_w[0], n_pulse_w[1], n_first_checked, n_ref1_checked);
    $display("windows sent %0d, delivered whole %0d, abandon_cnt %0d", n_sent_total, n_whole_total,
             abandon_cnt);
    foreach (target_hits[t])
      if (target_hits[t] < rounds)
        fail($sformatf(
             "target \"%s\" reached %0d times of %0d", TARGET_NAME[t], target_hits[t], rounds));
    for (int c = 0; c < FFM_COV_N; c++)
      if (ffm_ctl_cover(c) == 0) fail($sformatf("model cover point %0d not reached", c));
    if (n_pulse_w[0] == 0 || n_pulse_w[1] == 0) fail("pulse clocks with and without a sample");
    if (abandon_cnt == 255) fail("abandon count saturated before the invariant was checked");
    if (n_sent_total - n_whole_total != longint'(abandon_cnt))
      fail($sformatf(
           "%0d windows sent, %0d delivered whole: %0d abandoned, abandon_cnt %0d",
           n_sent_total,
           n_whole_total,
           n_sent_total - n_whole_total,
           abandon_cnt
           ));
    // counts saturating: a pulse every 600 to 900 clocks finds a load and a transform
    $display("counts to saturation from clock %0d", cyc);
    while ((abandon_cnt < 255 || restart_cnt < 255) && cyc < 64'd40_000_000) begin
      if (src_i.size() < 20 * SYM) push_ofdm(30, 12.0);
      abandon_pulse();
      repeat (ffm_rng_range(600, 900)) @(negedge clk);
    end
    // clr_i in the abandon clock keeps that event: its count is the n of this pulse
    $display("counts saturated at clock %0d: abandon_cnt %0d, restart_cnt %0d", cyc, abandon_cnt,
             restart_cnt);
    wait_target(2);
    pulse_now(1'b1, 1'b1, rand_cfo(), 2, 2, 1'b0);
    clr = 1'b1;
    @(negedge clk);
    clr = 1'b0;
    repeat (3) @(negedge clk);
    $display(
        "clr_i in the abandon clock of a pulse found loading and transforming: abandon_cnt %0d, restart_cnt %0d",
        abandon_cnt, restart_cnt);
    if (abandon_cnt != 2 || restart_cnt != 1) fail("clr_i in the abandon clock lost its event");
    // reset in operation with both buffers busy, then a list again
    wait_target(4);
    reset_in_operation();
    push_noise(2100, 100);
    push_ofdm(6, 12.0);
    pulse_at(n_regular + 2100 + SYM + CP_LEN, 1'b1, 1'b1, rand_cfo(), 2, 2, 1'b0);
    wait_quiet(64'd200_000);
    check_counts("after reset in operation");
    if (n_missing != 0 || abandon_cnt != 0) fail("windows missing or abandoned after reset");
    if (misses > 0) $display("%0d targets missed an attempt", misses);
  endtask

  initial begin
    string names[$];
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    read_cases({"ff_top_", test_name}, names);
    ffm_rng_seed(ffm_seed(names[0]));
    ffm_blk_config(PACE, CP_LEN, CP_BACKOFF);
    ffm_ctl_config(PACE, CP_LEN, CP_BACKOFF);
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
      "gaps": test_gaps();
      "timing": test_timing();
      "wrap": test_wrap();
      "abandon": test_abandon();
      default: fail({"unknown test ", test_name});
    endcase
    $display(
        "clocks %0d, windows delivered %0d, restarts %0d; %0d output values checked clock by clock",
        cyc, n_delivered, n_restarts_total, n_ctl_values);
    if (n_ctl_values == 0) fail("no output value compared with the clock-level model");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

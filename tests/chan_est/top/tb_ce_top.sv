// chan_est top-level bench (chan_est specification, "Verification"): the whole block
// against the clock-by-clock reference model, every output compared in every clock;
// the stream, load, consumer and offset drivers draw from the model's PRNG on named
// seeds. +test= frames, errors, stall, reset, load, rate, random, clear or offset.

module tb_ce_top
  import cem_dpi_pkg::*;
  import ce_tb_pkg::*;
;

  localparam ce_pkg::ce_cfg_t CFG = ce_pkg::CE_CFG_DEFAULT;
  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 40;
  localparam int MAX_ERRORS = 400;
  localparam longint MAX_CLOCKS = 64'd30_000_000;
  localparam int SWEEP_CLKS = 512;  // the table sweep after reset
  localparam int CLEAR_CLKS = 513;  // a clear transfer to ld_ready_o high
  localparam int TABLE_CLKS = 17_920;  // 512 non-zero entries (specification, "Targets")
  localparam int EST_LAT = 8;  // estimate's last bin after reference 1's last
  localparam int Q_LAT_REF = 12;  // quality strobe after reference 1's last
  localparam int REPLAY_HOLD = 512;  // the framer held back by one replay, at most
  localparam longint CLEAR_MAX_CLOCKS = 64'd1_000_000;  // the clear test's watchdog
  localparam int CLEAR_STALL_CLKS = 200;  // consumer stall over an estimate's last bins
  localparam int CLEAR_CASES = 12;  // eleven estimates checked, one cut by a reset
  localparam int CLEAR_GAP_PCT = 10;  // idle clocks in the stream, one case
  localparam real OFS_RATIO_MIN = 0.5e-5;  // SN / SX of the offset test's copies
  localparam real OFS_RATIO_MAX = 6e-5;
  // A correction moves SN_c by dh 2^-27 SX; at a tenth of SN or more the converter's
  // result moves (0.15 octave, six or more mantissa cells); the copies aim at an eighth.
  localparam real OFS_TELL = 0.1;
  localparam real OFS_AIM = 8.0;
  // SN / SX at least this times a correction's share leaves SN_c above 0, at most this
  // times it clamps SN_c, with the spread of SN over a frame (a few per cent) to spare
  localparam real OFS_UNCLAMPED = 1.25;
  localparam real OFS_CLAMPED = 0.8;
  localparam int OFS_NOISE_PULSE_PCT = 2;  // sym_start_i high with enable_i low, per clock
  localparam int OFS_WAIT_MAX = 200_000;
  localparam int F_REF0 = 1;  // the model's frame state with reference window 0 stored
  // the offset test's case groups
  localparam int G_RESET = 0;
  localparam int G_FRAC = 1;
  localparam int G_NOCFO = 2;
  localparam int G_ENABLE = 3;
  localparam int G_IN_FRAME = 4;
  localparam int G_OPEN = 5;
  localparam int G_QSEQ = 6;
  localparam int G_TWO = 7;
  localparam int G_STALL = 8;
  localparam int G_LOST = 9;
  localparam int G_NEAR = 10;
  localparam int OFS_GROUPS = 11;

  // ---------------------------------------------------------------- signals
  logic                                clk;
  logic                                rst_n;
  logic                                in_valid;
  logic                                in_ready;
  logic signed [   ce_pkg::DATA_W-1:0] in_i;
  logic signed [   ce_pkg::DATA_W-1:0] in_q;
  logic        [    ce_pkg::BIN_W-1:0] in_bin;
  logic                                in_last;
  logic                                in_kind;
  logic        [    ce_pkg::IDX_W-1:0] in_index;
  logic        [ ce_pkg::IN_EXP_W-1:0] in_exp;
  logic        [                  1:0] ref_windows;
  logic                                sym_start;
  logic signed [    ce_pkg::CFO_W-1:0] cfo;
  logic                                cfo_valid;
  logic                                enable;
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
  logic                                clr;
  logic        [         CEM_NCNT-1:0] flags;
  logic        [    ce_pkg::CNT_W-1:0] counts       [CEM_NCNT];
  logic                                busy;

  chan_est #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_i_i          (in_i),
      .in_q_i          (in_q),
      .in_bin_i        (in_bin),
      .in_last_i       (in_last),
      .in_kind_i       (in_kind),
      .in_index_i      (in_index),
      .in_exp_i        (in_exp),
      .ref_windows_i   (ref_windows),
      .sym_start_i     (sym_start),
      .cfo_i           (cfo),
      .cfo_valid_i     (cfo_valid),
      .enable_i        (enable),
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
      .clr_i           (clr),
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
      .busy_o          (busy)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------- bench state
  stream_src src = new();
  consumer cons = new();
  load_drv ldr = new();
  longint clock_count = 0;
  int n_errors = 0;
  bit clr_next = 1'b0;
  int nref = 2;
  string test_name = "frames";
  // what the drivers did in the clock just driven
  bit in_taken_now;
  stream_val_t in_val_now;
  bit ld_taken_now;
  load_xfer_t ld_val_now;
  // figures
  longint t_ref1_last = -1;  // clock reference 1's last bin was taken
  longint worst_est_lat = 0;
  longint worst_q_lat = 0;
  int n_est_lat = 0;
  int n_q_lat = 0;
  longint held_run = 0;  // clocks in a row with in_valid high and in_ready low
  longint held_worst = 0;
  longint held_total = 0;
  longint values_in = 0;
  longint values_out = 0;
  int windows_out[4];
  int n_replays = 0;
  bit was_replay = 1'b0;
  bit est_pending = 1'b0;
  bit q_pending = 1'b0;
  bit ev_seen[CEM_NCNT];
  bit clr_on_event = 1'b0;
  int clr_with_event = 0;
  // the table as loaded (bench side, for generating meaningful windows)
  int tbl_a[N];
  int tbl_b[N];
  // output window monitor: the stream convention at the output
  int mon_n = 0;
  int mon_kind = 0;
  int mon_index = 0;
  int mon_exp = 0;
  // clear test
  clear_check clc;
  bit clear_on = 1'b0;
  int clear_cases = 0;
  // the frame offset: the pulse of the next clock, the bench's own pending and frame h
  // (chan_est specification, "Schedule", Frame offset), the windows sent and the two-copy
  // estimates whose quality is due
  bit ofs_on = 1'b0;  // the offset test's checks of each quality strobe
  bit ofs_noise = 1'b0;  // offset, flags and ignored pulses drawn at random between pulses
  bit ofs_strict = 1'b0;  // every reference 0 opens in the clock after its bin 0 is taken
  bit pulse_req = 1'b0;
  int pulse_cfo;
  bit pulse_valid;
  bit pulse_enable;
  int ofs_pending_h = 0;
  int ofs_frame_h = 0;
  bit ofs_model_differs = 1'b0;
  longint taken_clock = -1;  // the clock of in_val_now, when taken
  longint ofs_pulse_clock = -1;
  longint ofs_ref0_taken = -1;  // the clock reference 0's bin 0 was taken
  longint ofs_open_clock = -1;  // the clock the latest reference 0 opened
  int ofs_f_before;
  longint ofs_again_before;
  longint ofs_est2_before;
  ofs_frame ofs_ref0_q[$];  // reference windows sent, until their bin 0 is taken
  ofs_frame ofs_ref1_q[$];
  ofs_frame ofs_x0_in;  // the frame of the latest reference 0 and 1 whose bin 0 was taken
  ofs_frame ofs_x1_in;
  ofs_frame ofs_x0_stored;  // the frame of the reference 0 stored at its opening
  ofs_est ofs_est_q[$];
  int ofs_g_due[OFS_GROUPS];
  int ofs_g_est[OFS_GROUPS];
  int ofs_g_visible[OFS_GROUPS];
  int ofs_g_decoy[OFS_GROUPS];
  int ofs_g_told[OFS_GROUPS];
  int ofs_g_clamp[OFS_GROUPS];
  string ofs_g_name[OFS_GROUPS] = '{
      "no pulse since reset, a reset after a pulse",
      "step fractions, negative and extreme offsets",
      "offset not valid at the pulse",
      "pulse with enable low",
      "pulse inside a frame",
      "pulse at the opening of reference 0",
      "pulse in the quality sequence",
      "two pulses before a reference 0",
      "consumer stalls",
      "reference window 1 lost",
      "offsets near a whole spacing (the table HW), the extremes"
  };

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED)
      $display("ERROR at clock %0d (time %0t): %s", clock_count, $time, msg);
    if (n_errors >= MAX_ERRORS) begin
      $display("TEST FAILED: %0d errors, stopped", n_errors);
      $fatal(1, "errors");
    end
  endfunction

  // ---------------------------------------------------------------- scoreboard
  // Every output of the clock against the model's (ce_tb_pkg::check_outputs).
  function automatic void compare();
    ce_outs_t d;
    string errs[$];
    d.in_ready = in_ready;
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
    d.busy = busy;
    check_outputs(d, errs);
    foreach (errs[k]) fail(errs[k]);
  endfunction

  // The output stream's own convention, independent of the model: 512 values a window in
  // bin order, last on bin 511, the meta constant over a window; estimates bounded.
  function automatic void monitor(input bit ready_now);
    if (!(rst_n && out_valid === 1'b1 && ready_now)) return;
    values_out++;
    if (mon_n == 0) begin
      mon_kind  = int'(out_kind);
      mon_index = int'(out_index);
      mon_exp   = int'(out_exp);
    end else if (int'(out_kind) != mon_kind || int'(out_index) != mon_index ||
                 int'(out_exp) != mon_exp)
      fail("meta changed inside an output window");
    if (int'(out_bin) != mon_n) fail($sformatf("output bin %0d where %0d was due", out_bin, mon_n));
    if (out_last !== (mon_n == N - 1)) fail($sformatf("out_last_o %b at bin %0d", out_last, mon_n));
    if (int'(out_kind) == CEM_KIND_EST) begin
      if (out_i > CEM_H_BOUND || out_i < -CEM_H_BOUND || out_q > CEM_H_BOUND ||
          out_q < -CEM_H_BOUND)
        fail($sformatf("estimate (%0d, %0d) beyond the bound", out_i, out_q));
      if (out_mask && (out_i != 0 || out_q != 0)) fail("a masked estimate bin not zero");
    end
    mon_n++;
    if (out_last || mon_n >= N) begin
      windows_out[int'(out_kind)]++;
      mon_n = 0;
    end
  endfunction

  // ---------------------------------------------------------------- one clock
  // At the negative edge: the outputs of this clock against the model, the figures, then
  // the inputs of this clock to the block and to the model.
  function automatic void tick();
    bit v_in;
    stream_val_t v;
    bit v_ld;
    load_xfer_t x;
    bit ready_now;
    if (clock_count > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", clock_count);
      $fatal(1, "watchdog");
    end
    compare();
    // the latencies after reference 1's last bin: the estimate's last bin and the
    // quality strobe, each in the first clock it shows
    if (rst_n && est_pending && out_valid === 1'b1 && out_last === 1'b1 &&
        int'(out_kind) == CEM_KIND_EST) begin
      longint lat = clock_count - t_ref1_last;
      est_pending = 1'b0;
      n_est_lat++;
      if (lat > worst_est_lat) worst_est_lat = lat;
    end
    if (rst_n && q_pending && q_valid === 1'b1) begin
      longint lat = clock_count - t_ref1_last;
      q_pending = 1'b0;
      n_q_lat++;
      if (lat > worst_q_lat) worst_q_lat = lat;
    end
    for (int k = 0; k < CEM_NCNT; k++) if (cem_blk_count(k) > 0) ev_seen[k] = 1'b1;
    if (ofs_on && rst_n && q_valid === 1'b1) ofs_check_q();
    if (clear_on) begin
      if (clock_count > CLEAR_MAX_CLOCKS) begin
        $display("TEST FAILED: watchdog, %0d clocks", clock_count);
        $fatal(1, "watchdog");
      end
      if (rst_n) clc.before_drive(clock_count);
    end
    // drivers
    src.drive(rst_n && in_ready === 1'b1, v_in, v);
    ldr.drive(rst_n && ld_ready === 1'b1, v_ld, x);
    ready_now = cons.ready();
    monitor(ready_now);
    in_taken_now = v_in && rst_n && in_ready === 1'b1;
    in_val_now   = v;
    if (in_taken_now) taken_clock = clock_count;
    ofs_inputs(1'b0);
    ld_taken_now = v_ld && rst_n && ld_ready === 1'b1;
    ld_val_now = x;
    in_valid = v_in;
    in_i = 16'(v.i);
    in_q = 16'(v.q);
    in_bin = 9'(v.bin);
    in_last = v.last;
    in_kind = v.kind;
    in_index = 16'(v.index);
    in_exp = 5'(v.exponent);
    ld_valid = v_ld;
    ld_clear = x.clear;
    ld_bin = 9'(x.bin);
    ld_i = 16'(x.a);
    ld_q = 16'(x.b);
    out_ready = ready_now;
    // a clear of the flags in a clock where an event reaches them, when asked for
    if (clr_on_event && cem_blk_events() != 0) begin
      clr_next = 1'b1;
      clr_on_event = 1'b0;
      clr_with_event++;
    end
    clr = clr_next;
    clr_next = 1'b0;
    ref_windows = 2'(nref);
    // figures of the input side
    if (rst_n) begin
      if (in_taken_now) begin
        values_in++;
        if (v.kind == 1'b0 && v.index != 0 && v.last) begin
          t_ref1_last = clock_count;
          est_pending = 1'b1;
          q_pending   = 1'b1;
        end
      end
      if (v_in && in_ready !== 1'b1) begin
        held_run++;
        held_total++;
        if (held_run > held_worst) held_worst = held_run;
      end else held_run = 0;
      if (cem_blk_replay() != 0 && !was_replay) n_replays++;
      was_replay = cem_blk_replay() != 0;
    end
    if (clear_on && rst_n)
      clc.before_step(clock_count, in_taken_now, v, ld_taken_now, x, ready_now, out_valid === 1'b1,
                      int'(out_i), int'(out_q), out_last === 1'b1, int'(out_kind), int'(out_index),
                      int'(out_exp), out_mask === 1'b1, q_valid === 1'b1, int'(q_signal),
                      int'(q_noise), int'(q_snr), int'(q_bins));
    if (rst_n) begin
      ofs_before_step();
      cem_blk_step(int'(v_in), v.i, v.q, v.bin, int'(v.last), int'(v.kind), v.index, v.exponent,
                   nref, int'(v_ld), int'(x.clear), x.bin, x.a, x.b, int'(ready_now), int'(clr),
                   int'(sym_start), int'(cfo), int'(cfo_valid), int'(enable));
      ofs_after_step();
    end
    if (clear_on && rst_n) begin
      clc.after_step(clock_count);
      foreach (clc.errs[k]) fail(clc.errs[k]);
      clc.errs.delete();
    end
    clock_count++;
  endfunction

  // One clock process runs tick() at every negative edge once reset_block has released
  // the reset (it also releases it), and the scenarios wait for it: a single call site
  // keeps the simulator from copying tick() into every scenario, which made the bench's
  // C++ too large to compile in reasonable time.
  event ticked;
  bit   ticking = 1'b0;
  bit   release_next = 1'b0;
  always @(negedge clk) begin
    if (release_next) begin
      rst_n = 1'b1;
      release_next = 1'b0;
      ticking = 1'b1;
      tick();
      ->ticked;
    end else if (ticking) begin
      tick();
      ->ticked;
    end
  end

  task automatic clocks(input int count);
    repeat (count) @(ticked);
  endtask

  // Reset in operation: rst_n low for a few clocks at a negative edge (the block resets
  // at once, the model with it); the drivers keep what they offer.
  task automatic reset_block(input int length);
    ticking = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    cem_blk_reset();
    ofs_reset();
    #1;
    tick_in_reset();
    repeat (length - 1) begin
      @(negedge clk);
      tick_in_reset();
    end
    // past this edge, so that the clock process releases the reset at the next one
    #1;
    release_next = 1'b1;
    @(ticked);
    mon_n = 0;
    t_ref1_last = -1;
  endtask

  // A clock in reset: the outputs are the reset values (the model's reset state).
  function automatic void tick_in_reset();
    bit v_in;
    stream_val_t v;
    bit v_ld;
    load_xfer_t x;
    compare();
    src.drive(1'b0, v_in, v);
    ldr.drive(1'b0, v_ld, x);
    in_valid  = v_in;
    ld_valid  = v_ld;
    out_ready = cons.ready();
    ofs_inputs(1'b1);
    clock_count++;
  endfunction

  task automatic wait_idle(input int limit = 200_000);
    int waited = 0;
    while (!(src.idle() && ldr.idle() && busy === 1'b0 && out_valid === 1'b0) && waited < limit) begin
      clocks(1);
      waited++;
    end
    if (waited >= limit) fail("the block did not become idle");
    clocks(2);
  endtask

  task automatic wait_ld_idle(input int limit = 100_000);
    int waited = 0;
    while (!(ldr.idle() && ld_ready === 1'b1) && waited < limit) begin
      clocks(1);
      waited++;
    end
    if (waited >= limit) fail("the load port did not become ready");
  endtask

  // ---------------------------------------------------------------- scenario steps
  function automatic void push_window(input bit kind, input int index, input int exponent,
                                      input int vi[N], input int vq[N]);
    for (int k = 0; k < N; k++) begin
      stream_val_t v;
      v.i = vi[k];
      v.q = vq[k];
      v.bin = k;
      v.last = k == N - 1;
      v.kind = kind;
      v.index = index & 16'hFFFF;
      v.exponent = exponent;
      src.queue.push_back(v);
    end
  endfunction

  function automatic void push_table(input int ta[N], input int tb[N], input bit shuffle);
    int order[N];
    for (int k = 0; k < N; k++) order[k] = k;
    if (shuffle)
      for (int k = N - 1; k > 0; k--) begin
        int j = cem_rng_range(0, k);
        int t = order[k];
        order[k] = order[j];
        order[j] = t;
      end
    for (int k = 0; k < N; k++) begin
      load_xfer_t x;
      x.clear = 1'b0;
      x.bin = order[k];
      x.a = ta[order[k]];
      x.b = tb[order[k]];
      ldr.queue.push_back(x);
      tbl_a[order[k]] = ta[order[k]];
      tbl_b[order[k]] = tb[order[k]];
    end
  endfunction

  function automatic void push_clear();
    load_xfer_t x;
    x.clear = 1'b1;
    x.bin = cem_rng_range(0, N - 1);
    x.a = cem_rng_range(-32768, 32767);
    x.b = cem_rng_range(-32768, 32767);
    ldr.queue.push_back(x);
  endfunction

  function automatic void new_table(input int kind, input bit shuffle);
    int ta[N];
    int tb[N];
    gen_table(kind, ta, tb);
    push_clear();
    push_table(ta, tb, shuffle);
  endfunction

  // One frame of windows: reference 0, reference 1 (as nref says) and payloads 1 .. n;
  // kind 3 values are a channel times the loaded table with noise.
  function automatic void push_frame(input int value_kind, input int n_payload, input bit with_ref0,
                                     input bit with_ref1, input int first_payload);
    real base_re[N];
    real base_im[N];
    int vi[N];
    int vq[N];
    real peak = real'(cem_rng_range(64, STORE_MAX - 2000));
    real noise = peak * (0.001 + 0.1 * cem_rng_uniform());
    gen_base(tbl_a, tbl_b, peak, base_re, base_im);
    if (with_ref0) begin
      gen_values(value_kind, base_re, base_im, noise, vi, vq);
      push_window(1'b0, 0, cem_rng_range(0, 18), vi, vq);
    end
    if (with_ref1) begin
      gen_values(value_kind, base_re, base_im, noise, vi, vq);
      push_window(1'b0, 1, cem_rng_range(0, 18), vi, vq);
    end
    for (int p = 0; p < n_payload; p++) begin
      gen_values(cem_rng_range(0, 3), base_re, base_im, noise, vi, vq);
      push_window(1'b1, first_payload + p, cem_rng_range(0, 18), vi, vq);
    end
  endfunction

  // ---------------------------------------------------------------- tests
  // frames: frames of every value kind after tables of every kind, random gaps and a
  // consumer ready 90 % of the clocks; loads between frames.
  task automatic test_frames(input string name);
    src.gap_pct = 10;
    cons.ready_pct = 90;
    for (int t = 0; t < 4; t++) begin
      new_table(t, t != 0);
      wait_ld_idle();
      for (int f = 0; f < 3; f++) begin
        push_frame(f == 0 ? 3 : cem_rng_range(0, 3), cem_rng_range(1, 3), 1'b1, 1'b1, 1);
        wait_idle();
      end
    end
    // equal copies (SN = 0) and all-zero windows (SX = 0)
    begin
      int  vi[N];
      int  vq[N];
      real br[N];
      real bi[N];
      gen_values(0, br, bi, 0.0, vi, vq);
      push_window(1'b0, 0, 5, vi, vq);
      push_window(1'b0, 1, 5, vi, vq);
      gen_values(2, br, bi, 0.0, vi, vq);
      push_window(1'b0, 0, 0, vi, vq);
      push_window(1'b0, 1, 18, vi, vq);
      push_window(1'b1, 1, 0, vi, vq);
      wait_idle();
    end
    // the estimate at its bound: references of magnitude just above 2^14 along 1 + j
    // (|q| = 4096) and full-scale copies along the same direction: 16383
    begin
      int ta[N];
      int tb[N];
      int vi[N];
      int vq[N];
      for (int k = 0; k < N; k++) begin
        ta[k] = (k % 2 == 0) ? 11586 : -11586;
        tb[k] = (k % 3 == 0) ? -11586 : 11586;
        vi[k] = ta[k] > 0 ? STORE_MAX : -STORE_MAX;
        vq[k] = tb[k] > 0 ? STORE_MAX : -STORE_MAX;
      end
      push_clear();
      push_table(ta, tb, 1'b0);
      wait_ld_idle();
      push_window(1'b0, 0, 7, vi, vq);
      push_window(1'b0, 1, 7, vi, vq);
      wait_idle();
    end
  endtask

  // errors: every error case of the specification, each checked against the model, and
  // each required to have happened at least once.
  task automatic test_errors(input string name);
    int  vi[N];
    int  vq[N];
    real br[N];
    real bi[N];
    src.gap_pct = 5;
    cons.ready_pct = 95;
    // payload before any estimate (after reset): noest
    gen_values(0, br, bi, 0.0, vi, vq);
    push_window(1'b1, 1, 3, vi, vq);
    push_window(1'b1, 2, 3, vi, vq);
    wait_idle();
    // an estimate from an incomplete table (half loaded), then the rest of the table
    begin
      int ta[N];
      int tb[N];
      gen_table(0, ta, tb);
      push_clear();
      for (int k = 0; k < N / 2; k++) begin
        load_xfer_t x;
        x.clear = 1'b0;
        x.bin = k;
        x.a = ta[k];
        x.b = tb[k];
        ldr.queue.push_back(x);
        tbl_a[k] = ta[k];
        tbl_b[k] = tb[k];
      end
      wait_ld_idle();
      push_frame(3, 1, 1'b1, 1'b1, 1);
      wait_idle();
      push_table(ta, tb, 1'b1);
      wait_ld_idle();
    end
    // single reference, configured (nref = 1): EST1, single, no missing
    nref = 1;
    push_frame(3, 2, 1'b0, 1'b1, 1);
    wait_idle();
    // nref = 0: payload only, noest
    nref = 0;
    push_frame(3, 2, 1'b0, 1'b0, 1);
    wait_idle();
    nref = 3;  // acts as 2
    // reference 0 dropped by the framer: EST1, single, missing
    push_frame(3, 1, 1'b0, 1'b1, 1);
    wait_idle();
    // reference 1 dropped: the replay of reference 0, single, missing 1 + (n - 1)
    push_frame(3, 2, 1'b1, 1'b0, 1);
    wait_idle();
    push_frame(3, 1, 1'b1, 1'b0, 3);
    wait_idle();
    // reference 0 replaced by a newer one (reference 1 of the older missing)
    push_frame(3, 0, 1'b1, 1'b0, 1);
    push_frame(3, 2, 1'b1, 1'b1, 1);
    wait_idle();
    // payload windows missing inside a frame, and a frame lost before its payloads
    push_frame(3, 1, 1'b1, 1'b1, 1);
    push_frame(3, 1, 1'b0, 1'b0, 4);
    push_frame(3, 1, 1'b0, 1'b0, 5);
    wait_idle();
    // a new frame whose references are all missing (index steps back), then continues
    push_frame(3, 2, 1'b0, 1'b0, 2);
    wait_idle();
    // payload index wrap: 65535 then 0 (delta 1) continues
    push_frame(3, 1, 1'b1, 1'b1, 65534);
    push_frame(3, 2, 1'b0, 1'b0, 65535);
    wait_idle();
    // a load during a frame (value transfers and a clear between the references)
    nref = 2;
    push_frame(3, 1, 1'b1, 1'b0, 1);
    begin
      int waited = 0;
      while (cem_blk_frame_state() != 1 && waited < 100_000) begin
        clocks(1);
        waited++;
      end
      for (int k = 0; k < 4; k++) begin
        load_xfer_t x;
        x.clear = 1'b0;
        x.bin = cem_rng_range(0, N - 1);
        x.a = cem_rng_range(-32768, 32767);
        x.b = cem_rng_range(-32768, 32767);
        ldr.queue.push_back(x);
      end
    end
    push_frame(3, 1, 1'b0, 1'b1, 1);
    wait_idle();
    // a clear during an estimate pass: the estimate keeps its table (its bins are
    // compared with the model's); then a clear and at once a frame whose estimate opens
    // while that clear's sweep waits for the stream: its bins not yet swept read as
    // unloaded
    push_frame(3, 0, 1'b1, 1'b0, 1);
    begin
      int waited = 0;
      src.burst = 1'b1;
      while (cem_blk_frame_state() != 1 && waited < 100_000) begin
        clocks(1);
        waited++;
      end
      push_frame(3, 1, 1'b0, 1'b1, 1);
      waited = 0;
      while (cem_blk_est_pass() == 0 && waited < 100_000) begin
        clocks(1);
        waited++;
      end
      clocks(100);
      push_clear();
      wait_idle();
      push_clear();
      push_frame(3, 0, 1'b1, 1'b1, 1);
      wait_idle();
      src.burst = 1'b0;
    end
    new_table(0, 1'b0);
    wait_ld_idle();
    // clr_i alone, and in the clock an event reaches the flags (the event is kept)
    push_frame(3, 1, 1'b0, 1'b0, 7);
    wait_idle();
    clr_next = 1'b1;
    clocks(1);
    for (int c = 0; c < 8; c++) begin
      clr_on_event = 1'b1;
      push_frame(3, 1, c % 2 == 0, 1'b0, 100 + 3 * c);
      wait_idle();
    end
    if (clr_with_event < 8) fail($sformatf("clr_i with an event only %0d times", clr_with_event));
    // saturating counts: 300 payload windows, each a new frame without references
    src.gap_pct = 0;
    cons.ready_pct = 100;
    for (int p = 0; p < 300; p++) begin
      gen_values(0, br, bi, 0.0, vi, vq);
      push_window(1'b1, 40000 + (p % 2) * 20000, 0, vi, vq);
      if (src.queue.size() > 4 * N) clocks(2 * N);
    end
    wait_idle();
    // every event happened
    for (int k = 0; k < CEM_NCNT; k++)
      if (!ev_seen[k]) fail($sformatf("event %0d never counted", k));
    if (cem_blk_count(CEM_CNT_NOEST) != 255) fail("noest count did not saturate at 255");
    if (n_replays < 3) fail($sformatf("%0d replays, at least 3 due", n_replays));
  endtask

  // stall: long consumer stalls (up to 3,000 clocks), also during replays and loads.
  task automatic test_stall(input string name);
    src.gap_pct = 3;
    cons.ready_pct = 70;
    cons.stall_pct = 20;
    cons.stall_max = 3000;
    ldr.gap_pct = 50;
    new_table(cem_rng_range(0, 3), 1'b1);
    for (int f = 0; f < 6; f++) begin
      push_frame(3, cem_rng_range(1, 3), 1'b1, f % 3 != 1, 1);
      if (f == 2) new_table(cem_rng_range(0, 3), 1'b1);
      wait_idle(2_000_000);
    end
  endtask

  // reset: rst_n in operation at random points: in windows, in replays, in loads and in
  // the sweep.
  task automatic test_reset(input string name);
    src.gap_pct = 5;
    cons.ready_pct = 90;
    for (int r = 0; r < 12; r++) begin
      new_table(cem_rng_range(0, 3), 1'b0);
      if (r % 3 == 0) clocks(cem_rng_range(1, 600));
      else wait_ld_idle();
      push_frame(3, 2, 1'b1, r % 4 != 2, 1);
      clocks(cem_rng_range(1, 2500));
      reset_block(cem_rng_range(1, 4));
      // the rest of a window cut by the reset is dropped; let the drivers finish
      clocks(cem_rng_range(0, 300));
      ldr.queue = {};  // what is offered stays offered until taken
      wait_idle(400_000);
    end
    new_table(0, 1'b0);
    wait_ld_idle();
    push_frame(3, 2, 1'b1, 1'b1, 1);
    wait_idle();
  endtask

  // load: the table load time (17,920 clocks for 512 non-zero entries after the sweep),
  // the clear (513 clocks) and the sweep after reset (512), then loads contending with
  // reference windows.
  task automatic test_load(input string name);
    longint t0;
    longint t_table;
    longint t_clear;
    longint t_sweep;
    int ta[N];
    int tb[N];
    cons.ready_pct = 100;
    // sweep after reset
    reset_block(2);
    t0 = clock_count - 1;
    while (ld_ready !== 1'b1 && clock_count - t0 < 4000) clocks(1);
    t_sweep = clock_count - 1 - t0;
    // clear
    push_clear();
    while (!ldr.idle()) clocks(1);
    t0 = clock_count - 1;
    clocks(1);
    while (ld_ready !== 1'b1 && clock_count - t0 < 4000) clocks(1);
    t_clear = clock_count - 1 - t0;
    // a full table of non-zero entries, each offered while ld_ready_o is high: from the
    // first transfer taken to ld_ready_o high after the last
    gen_table(1, ta, tb);
    for (int k = 0; k < N; k++) if (ta[k] == 0 && tb[k] == 0) ta[k] = 1;
    push_table(ta, tb, 1'b1);
    clocks(1);
    while (!ld_taken_now) clocks(1);
    t0 = clock_count - 1;
    while (!ldr.idle()) clocks(1);
    clocks(1);
    while (ld_ready !== 1'b1) clocks(1);
    t_table = clock_count - 1 - t0;
    $display(
        "ce_top_load %s: sweep after reset %0d clocks (specification %0d), clear %0d (%0d), full table %0d clocks (target %0d)",
        name, t_sweep, SWEEP_CLKS, t_clear, CLEAR_CLKS, t_table, TABLE_CLKS);
    if (t_sweep != SWEEP_CLKS) fail("sweep after reset");
    if (t_clear != CLEAR_CLKS) fail("clear time");
    if (t_table > TABLE_CLKS) fail("full table above its target");
    if (tbl_complete !== 1'b1) fail("table not complete after 512 entries");
    // zero entries, powers of two, extremes; loads while reference windows stream
    gen_table(3, ta, tb);
    push_table(ta, tb, 1'b1);
    src.gap_pct = 20;
    for (int f = 0; f < 4; f++) push_frame(3, 1, 1'b1, 1'b1, 1);
    wait_idle(400_000);
    gen_table(2, ta, tb);
    push_table(ta, tb, 1'b0);
    for (int f = 0; f < 3; f++) push_frame(3, 1, 1'b1, 1'b1, 1);
    wait_idle(400_000);
  endtask

  // rate: windows back to back at one value per clock, consumer always ready: the block
  // never holds the framer back except for a replay, the estimate's last bin 8 clocks and
  // the quality strobe 12 clocks after reference 1's last; then the framer's sustained
  // pace of one window per 4,662 clocks.
  task automatic test_rate(input string name);
    longint t0;
    longint n0;
    longint held0;
    cons.ready_pct = 100;
    src.gap_pct = 0;
    new_table(0, 1'b0);
    wait_ld_idle();
    clocks(10);
    t0 = clock_count;
    n0 = values_in;
    held0 = held_total;
    for (int f = 0; f < 40; f++) begin
      push_frame(3, 4, 1'b1, 1'b1, 1);
      while (src.queue.size() > 8 * N) clocks(N);
    end
    while (!src.idle()) clocks(1);
    $display("ce_top_rate %s: %0d values in %0d clocks back to back, held back %0d clocks", name,
             values_in - n0, clock_count - t0, held_total - held0);
    if (held_total != held0) fail("the block held the stream back with its consumer ready");
    if (values_in - n0 != 40 * 6 * N) fail("values lost");
    wait_idle();
    // the framer's sustained pace: one window every 4,662 clocks for 60 windows
    t0 = clock_count;
    for (int w = 0; w < 60; w++) begin
      longint start = clock_count;
      push_frame(3, 0, w % 2 == 0, w % 2 == 1, 1);
      while (clock_count - start < 4662) clocks(1);
    end
    wait_idle();
    // a replay holds the stream at most its 512 clocks
    held0 = held_total;
    held_worst = 0;
    push_frame(3, 3, 1'b1, 1'b0, 1);
    wait_idle();
    $display(
        "ce_top_rate %s: replay held the stream back %0d clocks in a row (%0d in all), limit %0d",
        name, held_worst, held_total - held0, REPLAY_HOLD);
    if (held_worst > REPLAY_HOLD) fail("a replay held the stream back beyond 512 clocks");
    $display(
        "ce_top_rate %s: estimate latency %0d clocks at worst over %0d (target %0d), quality strobe %0d over %0d (target %0d)",
        name, worst_est_lat, n_est_lat, EST_LAT, worst_q_lat, n_q_lat, Q_LAT_REF);
    if (n_est_lat == 0 || worst_est_lat != EST_LAT) fail("estimate latency");
    if (n_q_lat == 0 || worst_q_lat != Q_LAT_REF) fail("quality strobe latency");
  endtask

  // random: everything at once, long.
  task automatic test_random(input string name);
    src.gap_pct = cem_rng_range(0, 30);
    cons.ready_pct = cem_rng_range(50, 100);
    cons.stall_pct = 5;
    cons.stall_max = 600;
    ldr.gap_pct = 30;
    for (int f = 0; f < 16; f++) begin
      case (cem_rng_range(
          0, 9
      ))
        0: new_table(cem_rng_range(0, 3), cem_rng_range(0, 1));
        1: nref = cem_rng_range(0, 3);
        2: clr_next = 1'b1;
        default: ;
      endcase
      push_frame(cem_rng_range(0, 3), cem_rng_range(0, 4), cem_rng_range(0, 5) != 0, cem_rng_range(
                 0, 5) != 0, cem_rng_range(0, 3) == 0 ? cem_rng_range(1, 65535) : 1);
      if (cem_rng_range(0, 7) == 0) begin
        clocks(cem_rng_range(1, 3000));
        reset_block(cem_rng_range(1, 3));
        ldr.queue = {};  // what is offered stays offered until taken
      end
      if (cem_rng_range(0, 1) == 0) wait_idle(2_000_000);
      else while (src.queue.size() > 2 * N) clocks(64);
    end
    wait_idle(2_000_000);
  endtask

  // ---------------------------------------------------------------- clear test
  // A clear taken around an estimate's opening (chan_est specification, "Windows, frames
  // and errors", "Load during a frame: the rule"): every output against the model in
  // every clock as in every test, and each estimate window against the one expected from
  // the table standing after its opening clock (ce_tb_pkg::clear_check).

  // Clocks until a condition holds, at most limit (one place that runs the clocks).
  typedef enum int {
    UNTIL_NONE,        // the whole limit
    UNTIL_SRC_IDLE,    // the stream source idle
    UNTIL_CLEAR,       // the case's clear taken
    UNTIL_NO_Q_DUE,    // no quality strobe due
    UNTIL_TABLE_READY  // the table complete and the load port ready
  } until_e;

  function automatic bit clear_met(input until_e cond);
    case (cond)
      UNTIL_SRC_IDLE: return src.idle();
      UNTIL_CLEAR: return clc.clear_clock >= 0;
      UNTIL_NO_Q_DUE: return !clc.q_due;
      UNTIL_TABLE_READY: return tbl_complete === 1'b1 && ld_ready === 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  task automatic clear_run(input until_e cond, input int limit);
    int waited = 0;
    while (waited < limit && !clear_met(
        cond
    )) begin
      clocks(1);
      waited++;
    end
  endtask

  // A clear, then a full table of kind 0 (400 non-zero bins of 512), complete; with
  // bin0, bin 0 (unused in kind 0) loaded too, so that its mask can be seen.
  task automatic clear_load(input bit bin0);
    int ta[N];
    int tb[N];
    gen_table(0, ta, tb);
    if (bin0) begin
      ta[0] = cem_rng_range(1000, 20000);
      tb[0] = cem_rng_range(-20000, 20000);
    end
    push_clear();
    push_table(ta, tb, 1'b1);
    wait_ld_idle();
    // the last transfer is taken, its entry written LD_CLKS later
    clear_run(UNTIL_TABLE_READY, 2 * CEM_LD_CLKS);
    if (tbl_complete !== 1'b1) fail("the table not complete after its load");
    clc.load_done(ta, tb);
  endtask

  // One case: the table loaded, the frame's windows sent, the clear offered where the case
  // puts it, the estimate checked. Case 8 ends in a reset that cuts its estimate; 9 is a
  // frame after it. Cases 0, 10 and 11 (a clear in the opening clock) load bin 0 too.
  task automatic clear_case(input string name, input int c);
    string label;
    int op = OP_EST2;
    bit open_kind = 1'b0;
    int offset = -1;
    int expect_bins = EXPECT_UNTOUCHED;
    bit reload = 1'b1;
    bit with_ref0 = 1'b1;
    bit with_ref1 = 1'b1;
    bit with_payload = 1'b0;
    bit clear_before = 1'b0;
    bit reset_cut = 1'b0;
    bit stall = 1'b0;
    bit gaps = 1'b0;
    int e0 = cem_rng_range(0, 18);
    int e1 = cem_rng_range(0, 18);
    nref = 2;
    case (c)
      0: begin
        label = "two-copy, clear in the opening clock";
        offset = 0;
        expect_bins = EXPECT_ALL_MASKED;
      end
      1: begin
        label = "two-copy, clear before the opening";
        clear_before = 1'b1;
        expect_bins = EXPECT_ALL_MASKED;
      end
      2: begin
        label = "two-copy, stall over bins 510 and 511, clear after reference 1's last";
        stall = 1'b1;
      end
      3: begin
        label = "one-copy (EST1), clear during the pass";
        op = OP_EST1;
        nref = 1;
        offset = cem_rng_range(2, 450);
        with_ref0 = 1'b0;
        with_payload = 1'b1;
      end
      4: begin
        label = "replay (EST1R), clear during the replay";
        op = OP_EST1R;
        open_kind = 1'b1;
        offset = cem_rng_range(2, 450);
        with_ref1 = 1'b0;
        with_payload = 1'b1;
      end
      5: begin
        label = "two-copy, exponents 3 and 4, clear 1 clock after the opening";
        offset = 1;
        e0 = 3;
        e1 = 4;
      end
      6: begin
        // gaps in the stream: clocks in the pass where the held sweep finds the port free
        label  = "two-copy, gaps in the stream, clear 200 clocks after the opening";
        offset = 200;
        gaps   = 1'b1;
      end
      7: begin
        label = "the next two-copy estimate, from the cleared table";
        reload = 1'b0;
        expect_bins = EXPECT_ALL_MASKED;
      end
      8: begin
        label = "two-copy, a reset in operation after the clear";
        offset = cem_rng_range(2, 100);
        reset_cut = 1'b1;
      end
      10: begin
        label = "one-copy (EST1), clear in the opening clock";
        op = OP_EST1;
        nref = 1;
        offset = 0;
        with_ref0 = 1'b0;
        with_payload = 1'b1;
        expect_bins = EXPECT_ALL_MASKED;
      end
      11: begin
        label = "replay (EST1R), clear in the opening clock";
        op = OP_EST1R;
        open_kind = 1'b1;
        offset = 0;
        with_ref1 = 1'b0;
        with_payload = 1'b1;
        expect_bins = EXPECT_ALL_MASKED;
      end
      default: begin
        label = "two-copy after the reset";
      end
    endcase
    if (reload) clear_load(c == 0 || c == 10 || c == 11);
    src.burst   = !gaps;
    src.gap_pct = gaps ? CLEAR_GAP_PCT : 0;
    clc.refs(e0, e1);
    clc.watch(open_kind, 1, op, offset, expect_bins);
    clc.stall_arm = stall;
    if (with_ref0) push_window(1'b0, 0, clc.e0, clc.x0_i, clc.x0_q);
    if (clear_before) begin
      // the clear in the clock after reference 0's last bin is taken, reference 1 some
      // clocks later: the sweep under way at the opening
      clear_run(UNTIL_SRC_IDLE, 10_000);
      clc.clear_at = clock_count;
      clear_run(UNTIL_NONE, cem_rng_range(20, 300));
    end
    if (with_ref1) push_window(1'b0, 1, clc.e1, clc.x1_i, clc.x1_q);
    if (with_payload) begin
      int  vi[N];
      int  vq[N];
      real br[N];
      real bi[N];
      gen_values(0, br, bi, 0.0, vi, vq);
      push_window(1'b1, 1, cem_rng_range(0, 18), vi, vq);
    end
    if (reset_cut) begin
      clear_run(UNTIL_CLEAR, 10_000);
      if (clc.clear_clock < 0) fail("the clear before the reset was never taken");
      clear_run(UNTIL_NONE, cem_rng_range(50, 300));
      reset_block(2);
      clc.reset_state();
      $display(
          "ce_top_clear %s: %s: clear %0d clocks after the opening, reset %0d clocks after the opening",
          name, label, clc.clear_clock - clc.open_clock, clock_count - clc.open_clock);
    end
    wait_idle();
    if (!reset_cut) begin
      clear_run(UNTIL_NO_Q_DUE, 64);
      clc.finish(name, label);
      clear_cases++;
      if (clear_before && (clc.sweeping == 0 || clc.sweep_ptr == 0))
        fail("the sweep not under way at the opening");
      if (stall && !clc.stall_held) fail("the stall did not hold the estimate's last bins");
    end
  endtask

  // clear: a clear one clock and 200 clocks after a two-copy estimate's opening, during
  // a one-copy estimate and a replay, under a consumer stall over the estimate's last
  // bins; the controls a clear in the opening clock and one before it; the next estimate
  // from the cleared table; a reset in operation after a clear.
  task automatic test_clear(input string name);
    int cases0 = clear_cases;
    clc = new(ldr, cons);
    clc.stall_clks = CLEAR_STALL_CLKS;
    clear_on = 1'b1;
    src.gap_pct = 0;
    src.burst = 1'b1;
    cons.ready_pct = 100;
    for (int c = 0; c < CLEAR_CASES; c++) clear_case(name, c);
    if (clear_cases - cases0 != CLEAR_CASES - 1)
      fail($sformatf("%0d cases checked, %0d due", clear_cases - cases0, CLEAR_CASES - 1));
    clear_on = 1'b0;
    nref = 2;
  endtask

  // ---------------------------------------------------------------- frame offset
  // The offset inputs of a clock: a pulse asked for, else no pulse (sym_start_i low,
  // enable_i high) or, in the offset test, a random offset and flags with now and then
  // sym_start_i high and enable_i low; in reset, pulses that the reset must ignore.
  function automatic void ofs_inputs(input bit in_reset);
    if (!in_reset && pulse_req) begin
      sym_start = 1'b1;
      cfo = pulse_cfo[ce_pkg::CFO_W-1:0];
      cfo_valid = pulse_valid;
      enable = pulse_enable;
      pulse_req = 1'b0;
      ofs_pulse_clock = clock_count;
    end else if (ofs_noise) begin
      int wander = cem_rng_range(CFO_MIN, CFO_MAX);
      cfo = wander[ce_pkg::CFO_W-1:0];
      cfo_valid = cem_rng_range(0, 1) != 0;
      if (in_reset) begin
        sym_start = cem_rng_range(0, 1) != 0;
        enable = 1'b1;
      end else begin
        sym_start = cem_rng_range(0, 99) < OFS_NOISE_PULSE_PCT;
        enable = sym_start ? 1'b0 : cem_rng_range(0, 1) != 0;
      end
    end else begin
      sym_start = 1'b0;
      cfo = '0;
      cfo_valid = 1'b0;
      enable = 1'b1;
    end
  endfunction

  // Reset: pending and frame h are 0, no reference 0 stored, no quality due.
  function automatic void ofs_reset();
    if (ofs_on && ofs_est_q.size() != 0)
      fail("a reset with a quality strobe of the offset test due");
    ofs_est_q.delete();
    ofs_pending_h = 0;
    ofs_frame_h   = 0;
    ofs_x0_stored = null;
  endfunction

  function automatic void ofs_before_step();
    ofs_f_before = cem_blk_frame_state();
    ofs_again_before = cem_blk_cover(CEM_CV_REF0_AGAIN);
    ofs_est2_before = cem_blk_cover(CEM_CV_EST2);
  endfunction

  // After the model's step: the registers of "Frame offset" from the pulses the bench
  // drove and the openings of this clock (a reference 0 takes the pending h standing in
  // its opening clock, a pulse loads the pending h at the end of its clock), against the
  // model's; a two-copy estimate opened takes the frame h, its quality then due.
  function automatic void ofs_after_step();
    bit store_open = cem_blk_frame_state() == F_REF0 && (ofs_f_before != F_REF0 || cem_blk_cover(
        CEM_CV_REF0_AGAIN
    ) != ofs_again_before);
    if (store_open) begin
      if (ofs_strict && clock_count != ofs_ref0_taken + 1)
        fail($sformatf(
             "reference 0 opened %0d clocks after its bin 0 was taken, 1 due with the consumer ready",
             clock_count - ofs_ref0_taken
             ));
      ofs_frame_h = ofs_pending_h;
      ofs_open_clock = clock_count;
      ofs_x0_stored = ofs_x0_in;
    end
    if (in_taken_now && in_val_now.kind == 1'b0 && in_val_now.bin == 0) begin
      if (in_val_now.index == 0) begin
        ofs_ref0_taken = clock_count;
        ofs_x0_in = ofs_ref0_q.size() > 0 ? ofs_ref0_q.pop_front() : null;
      end else ofs_x1_in = ofs_ref1_q.size() > 0 ? ofs_ref1_q.pop_front() : null;
    end
    if (sym_start === 1'b1 && enable === 1'b1) begin
      int h = ofs_h(int'(cfo), cfo_valid === 1'b1);
      if (cem_corr_h(int'(cfo), int'(cfo_valid)) != h)
        fail($sformatf(
             "the model's h of offset %0d (valid %b): %0d, by its definition %0d",
             int'(cfo),
             cfo_valid,
             cem_corr_h(
                 int'(cfo), int'(cfo_valid)
             ),
             h
             ));
      ofs_pending_h = h;
    end
    if (ofs_on && cem_blk_cover(CEM_CV_EST2) != ofs_est2_before) begin
      if (ofs_x0_stored == null || ofs_x1_in == null)
        fail("a two-copy estimate of windows the offset test did not send");
      else begin
        ofs_est est = new();
        est.f0 = ofs_x0_stored;
        est.f1 = ofs_x1_in;
        est.h = ofs_frame_h;
        est.open_clock = clock_count;
        ofs_est_q.push_back(est);
      end
    end
    // reported in the first clock of a disagreement
    if (cem_blk_pending_h() != ofs_pending_h || cem_blk_frame_h() != ofs_frame_h) begin
      if (!ofs_model_differs)
        fail($sformatf(
             "the model's pending h %0d and frame h %0d; from the pulses and openings %0d and %0d",
             cem_blk_pending_h(),
             cem_blk_frame_h(),
             ofs_pending_h,
             ofs_frame_h
             ));
      ofs_model_differs = 1'b1;
    end else ofs_model_differs = 1'b0;
  endfunction

  // Copies made to tell h from another h: unless both clamp, a difference of the two
  // corrections of a tenth of SN or more must move the converter's result.
  function automatic void ofs_tell(input string label, input int h, input int other,
                                   input longint sx, input longint sn, input bit differ);
    real ratio = sx > 0 ? real'(sn) / real'(sx) : 0.0;
    int  dh = h > other ? h - other : other - h;
    bit  both_zero = ofs_sn_corr(sx, sn, h) == 0 && ofs_sn_corr(sx, sn, other) == 0;
    if (dh > 0 && !both_zero && real'(dh) * OFS_SX_PER_H >= OFS_TELL * ratio && !differ)
      fail($sformatf(
           "%s: h %0d and %0d give the same quality at SN / SX %.3g: the case cannot tell them apart",
           label,
           h,
           other,
           ratio
           ));
  endfunction

  // A quality strobe: the values expected from the bench's h and the sums of the copies
  // it sent, against the block's; the same sums with h = 0 and with the case's decoy h
  // show whether the correction was visible.
  function automatic void ofs_check_q();
    ofs_est est;
    longint sx;
    longint sn;
    longint snc;
    int n;
    int ec;
    int sig;
    int noise;
    int snr;
    int sig0;
    int noise0;
    int snr0;
    int group;
    bit visible;
    string decoy_txt = "";
    string clamp_txt = "";
    if (ofs_est_q.size() == 0) begin
      fail("a quality strobe with no two-copy estimate of the offset test due");
      return;
    end
    est   = ofs_est_q.pop_front();
    group = est.f1.group;
    ofs_sums(est.f0, est.f1, tbl_a, tbl_b, sx, sn, n, ec);
    snc = ofs_sn_corr(sx, sn, est.h);
    if (snc != cem_sn_corr(sx, sn, est.h))
      fail($sformatf("the model's SN_c %0d, by its definition %0d", cem_sn_corr(sx, sn, est.h), snc
           ));
    cem_qual_levels(sx, sn, n, ec, est.h, sig, noise, snr);
    cem_qual_levels(sx, sn, n, ec, 0, sig0, noise0, snr0);
    if (int'(q_signal) != sig || int'(q_noise) != noise || int'(q_snr) != snr || int'(q_bins) != n)
      fail($sformatf(
           "%s: quality signal %0d noise %0d snr %0d bins %0d; from the copies sent with h %0d: %0d %0d %0d %0d",
           est.f1.label,
           int'(q_signal),
           int'(q_noise),
           int'(q_snr),
           int'(q_bins),
           est.h,
           sig,
           noise,
           snr,
           n
           ));
    if (cem_blk_est_h() != est.h)
      fail($sformatf(
           "%s: the model's estimate h %0d, the bench's %0d", est.f1.label, cem_blk_est_h(), est.h
           ));
    if (est.f1.want_h >= 0 && est.f1.want_h != est.h)
      fail($sformatf(
           "%s: the case means h %0d, the pulses and openings gave %0d",
           est.f1.label,
           est.f1.want_h,
           est.h
           ));
    ofs_g_est[group]++;
    visible = snr != snr0 || noise != noise0;
    if (est.h != 0 && visible) ofs_g_visible[group]++;
    if (sn > 0 && snc == 0) ofs_g_clamp[group]++;
    ofs_tell(est.f1.label, est.h, 0, sx, sn, visible);
    if (est.f1.decoy_h >= 0 && est.f1.decoy_h != est.h) begin
      int sig_d;
      int noise_d;
      int snr_d;
      bit told;
      cem_qual_levels(sx, sn, n, ec, est.f1.decoy_h, sig_d, noise_d, snr_d);
      told = snr != snr_d || noise != noise_d;
      ofs_g_decoy[group]++;
      if (told) ofs_g_told[group]++;
      ofs_tell(est.f1.label, est.h, est.f1.decoy_h, sx, sn, told);
      decoy_txt = $sformatf("; decoy h %0d: q_snr_o %0d", est.f1.decoy_h, snr_d);
      if (!told) decoy_txt = {decoy_txt, " (the same)"};
    end
    if (sn > 0 && snc == 0) clamp_txt = " (SN_c clamped at 0)";
    $display(
        "ce_top_offset: %s: h %0d, SN / SX %.3g (aimed at %.3g), n %0d, Ec %0d: q_snr_o %0d q_noise_o %0d%s; h = 0: %0d %0d%s",
        est.f1.label, est.h, sx > 0 ? real'(sn) / real'(sx) : 0.0, est.f1.ratio, n, ec, snr, noise,
        clamp_txt, snr0, noise0, decoy_txt);
  endfunction

  // A random offset of step fraction frac (cfo mod 128) over the whole 20-bit range, away
  // from a whole spacing (h = f (128 - f)).
  function automatic int ofs_cfo(input int frac);
    int value;
    do
    value = cem_rng_range(CFO_MIN / OFS_FRACS, CFO_MAX / OFS_FRACS) * OFS_FRACS + frac;
    while (ofs_near(
        value
    ));
    return value;
  endfunction

  // A random offset whose fraction of a spacing (cfo mod 2^16, signed) is m.
  function automatic int ofs_cfo_near(input int m);
    int spacings = cem_rng_range(CFO_MIN / OFS_SPACING, CFO_MAX / OFS_SPACING);
    if (spacings == CFO_MIN / OFS_SPACING && m < 0) spacings++;
    return spacings * OFS_SPACING + m;
  endfunction

  // The SN / SX at which the quality tells h from h2 with margin for the draw's spread:
  // the smaller correction below SN and the larger above it (one clamps), or both below
  // SN and an eighth of it apart.
  function automatic void ofs_tell_ranges(input int h, input int h2, output real lo_a,
                                          output real hi_a, output real lo_b, output real hi_b);
    real share_lo = real'(h < h2 ? h : h2) * OFS_SX_PER_H;
    real share_hi = real'(h < h2 ? h2 : h) * OFS_SX_PER_H;
    lo_a = OFS_UNCLAMPED * share_lo;
    hi_a = OFS_CLAMPED * share_hi;
    lo_b = OFS_UNCLAMPED * share_hi;
    hi_b = OFS_AIM * (share_hi - share_lo);
  endfunction

  // The frame of a case: copies whose SN / SX lets the quality tell want_h from 0 and
  // from decoy_h where some SN / SX in range can (with clamp, one at which want_h's
  // correction exceeds SN, if any); copy 1's exponent above copy 0's in a quarter of the
  // frames.
  function automatic ofs_frame ofs_new(input int group, input string label, input int want_h,
                                       input int decoy_h, input bit clamp);
    ofs_frame fr = new();
    real pieces_lo[$];
    real pieces_hi[$];
    int others[$];
    int pick;
    real lo;
    real hi;
    int shift = cem_rng_range(0, 3) == 0 ? cem_rng_range(1, 2) : 0;
    int exp0 = cem_rng_range(0, 18 - shift);
    fr.label   = label;
    fr.group   = group;
    fr.want_h  = want_h;
    fr.decoy_h = decoy_h;
    pieces_lo.push_back(OFS_RATIO_MIN);
    pieces_hi.push_back(OFS_RATIO_MAX);
    // the decoy first: where not both can be told, the decoy wins
    if (decoy_h >= 0 && decoy_h != want_h) others.push_back(decoy_h);
    if (want_h > 0 && decoy_h != 0) others.push_back(0);
    foreach (others[k]) begin
      real tell_lo[2];
      real tell_hi[2];
      real next_lo[$];
      real next_hi[$];
      ofs_tell_ranges(want_h, others[k], tell_lo[0], tell_hi[0], tell_lo[1], tell_hi[1]);
      foreach (pieces_lo[p])
      for (int t = 0; t < 2; t++) begin
        real cut_lo = pieces_lo[p] > tell_lo[t] ? pieces_lo[p] : tell_lo[t];
        real cut_hi = pieces_hi[p] < tell_hi[t] ? pieces_hi[p] : tell_hi[t];
        if (cut_lo < cut_hi) begin
          next_lo.push_back(cut_lo);
          next_hi.push_back(cut_hi);
        end
      end
      // an h that nothing in range tells from this one leaves the pieces as they were
      if (next_lo.size() > 0) begin
        pieces_lo = next_lo;
        pieces_hi = next_hi;
      end
    end
    if (clamp) begin
      real limit = OFS_CLAMPED * real'(want_h) * OFS_SX_PER_H;
      real next_lo[$];
      real next_hi[$];
      foreach (pieces_lo[p])
      if (pieces_lo[p] < limit) begin
        next_lo.push_back(pieces_lo[p]);
        next_hi.push_back(pieces_hi[p] < limit ? pieces_hi[p] : limit);
      end
      if (next_lo.size() > 0) begin
        pieces_lo = next_lo;
        pieces_hi = next_hi;
      end
    end
    pick = cem_rng_range(0, pieces_lo.size() - 1);
    lo   = pieces_lo[pick];
    hi   = pieces_hi[pick];
    fr.make(tbl_a, tbl_b, lo * $pow(hi / lo, cem_rng_uniform()), exp0, shift);
    return fr;
  endfunction

  // A frame's windows into the stream: reference 0 and 1 as asked, payloads 1 .. n.
  function automatic void ofs_send(input ofs_frame fr, input bit with_ref0, input bit with_ref1,
                                   input int n_payload);
    int  vi[N];
    int  vq[N];
    real br[N];
    real bi[N];
    if (with_ref0) begin
      push_window(1'b0, 0, fr.e0, fr.x0_i, fr.x0_q);
      ofs_ref0_q.push_back(fr);
    end
    if (with_ref1) begin
      push_window(1'b0, 1, fr.e1, fr.x1_i, fr.x1_q);
      ofs_ref1_q.push_back(fr);
    end
    if (with_ref0 && with_ref1) ofs_g_due[fr.group]++;
    for (int p = 0; p < n_payload; p++) begin
      gen_values(0, br, bi, 0.0, vi, vq);
      push_window(1'b1, 1 + p, cem_rng_range(0, 18), vi, vq);
    end
  endfunction

  // A pulse in the next clock.
  task automatic ofs_pulse(input int cfo_value, input bit valid = 1'b1, input bit en = 1'b1);
    pulse_req = 1'b1;
    pulse_cfo = cfo_value;
    pulse_valid = valid;
    pulse_enable = en;
    clocks(1);
  endtask

  // Clocks until the value (kind, index, bin) is taken at the input.
  task automatic ofs_until(input bit kind, input int index, input int bin);
    longint from = clock_count;
    while (!(in_taken_now && taken_clock >= from && in_val_now.kind == kind &&
             in_val_now.index == index && in_val_now.bin == bin) &&
           clock_count - from < OFS_WAIT_MAX)
      clocks(1);
    if (clock_count - from >= OFS_WAIT_MAX)
      fail($sformatf("value kind %0d index %0d bin %0d never taken", kind, index, bin));
  endtask

  // The stream idle and the last quality strobe through.
  task automatic ofs_settle();
    wait_idle();
    clocks(Q_LAT_REF + 4);
  endtask

  // A clear and a full table; the last transfer taken, its entry is written LD_CLKS later.
  task automatic ofs_load(input int kind);
    int waited = 0;
    new_table(kind, 1'b1);
    wait_ld_idle();
    while (!(tbl_complete === 1'b1 && ld_ready === 1'b1) && waited < 2 * CEM_LD_CLKS) begin
      clocks(1);
      waited++;
    end
    if (tbl_complete !== 1'b1) fail("the table not complete after its load");
  endtask

  task automatic ofs_group_end(input string name, input int group);
    ofs_settle();
    $display(
        "ce_top_offset %s: %s: %0d estimates of %0d due, %0d with the correction visible against h = 0, %0d of %0d told from the decoy h, %0d with SN_c clamped at 0",
        name, ofs_g_name[group], ofs_g_est[group], ofs_g_due[group], ofs_g_visible[group],
        ofs_g_told[group], ofs_g_decoy[group], ofs_g_clamp[group]);
    if (ofs_g_est[group] != ofs_g_due[group])
      fail($sformatf(
           "%s: %0d estimates checked, %0d due",
           ofs_g_name[group],
           ofs_g_est[group],
           ofs_g_due[group]
           ));
    if (ofs_g_visible[group] == 0)
      fail($sformatf("%s: no estimate with the correction visible", ofs_g_name[group]));
    if (ofs_est_q.size() != 0) fail("quality strobes due after the group");
    for (int k = 0; k < OFS_GROUPS; k++) begin
      ofs_g_due[k] = 0;
      ofs_g_est[k] = 0;
      ofs_g_visible[k] = 0;
      ofs_g_decoy[k] = 0;
      ofs_g_told[k] = 0;
      ofs_g_clamp[k] = 0;
    end
  endtask

  // One frame per offset of the list, each pulse while the previous frame's payload
  // streams. The decoy: near a whole spacing f (128 - f), at the first m outside the
  // table's last entry, else the previous h for an h of 0 (0 otherwise). SN below the
  // correction for f 64 and 65 and in a quarter of the others with h of 800 or more.
  task automatic ofs_run_list(input string name, input int group, input int list[$]);
    int h_prev = 0;
    foreach (list[k]) begin
      int h = ofs_h(list[k], 1'b1);
      int frac = list[k] & (OFS_FRACS - 1);
      int m = ofs_m(list[k]);
      int decoy = h == 0 ? h_prev : 0;
      bit clamp;
      if (ofs_near(list[k])) decoy = ofs_h_far(list[k]);
      else if (m == OFS_NEAR_LIM || m == -OFS_NEAR_LIM)
        decoy = cem_hw_near((OFS_NEAR_LIM >> OFS_NEAR_SHIFT) - 1);
      clamp = (!ofs_near(list[k]) && (frac == 64 || frac == 65)) ||
          (h >= 800 && cem_rng_range(0, 3) == 0);
      ofs_pulse(list[k]);
      ofs_send(ofs_new(group, $sformatf("cfo %0d (f %0d, m %0d)", list[k], frac, m), h, decoy, clamp
               ), 1'b1, 1'b1, 1);
      ofs_until(1'b0, 1, N - 1);
      clocks(cem_rng_range(13, 300));
      h_prev = h;
    end
    ofs_group_end(name, group);
  endtask

  // offset: frames whose copy 1 is copy 0 plus a small perturbation, so that the h taken
  // from the pulses (chan_est specification, "Bit-true arithmetic", the framer's share of
  // D; "Schedule", Frame offset) shows in q_noise_o and q_snr_o; every quality strobe
  // against the one computed from the bench's h and copies.
  task automatic test_offset(input string name);
    int cfo_a;
    int cfo_b;
    int cfo_c;
    int cfo_d;
    int h_a;
    int h_b;
    int h_c;
    int h_d;
    int list[$];
    ofs_frame fr;
    ofs_frame fr2;
    ofs_on = 1'b1;
    ofs_noise = 1'b1;
    ofs_strict = 1'b1;
    cons.ready_pct = 100;
    src.gap_pct = 0;
    src.burst = 1'b1;
    nref = 2;
    ofs_load(0);
    // no pulse since reset; a pulse; a reset between a pulse and the frame; a pulse after
    // the reset
    ofs_send(ofs_new(G_RESET, "no pulse since reset", 0, -1, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_a = ofs_cfo(32);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_RESET, "f 32 after reset", ofs_h(cfo_a, 1'b1), 0, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_b = ofs_cfo(100);
    ofs_pulse(cfo_b);
    clocks(cem_rng_range(1, 200));
    reset_block(cem_rng_range(1, 3));
    ofs_load(1);
    ofs_send(ofs_new(G_RESET, "a reset between the pulse and the frame", 0, ofs_h(cfo_b, 1'b1), 1'b0
             ), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_c = ofs_cfo(cem_rng_range(20, 108));
    ofs_pulse(cfo_c);
    ofs_send(
        ofs_new(
        G_RESET, "a pulse after the reset, SN below the correction", ofs_h(cfo_c, 1'b1), 0, 1'b1),
        1'b1, 1'b1, 1);
    ofs_group_end(name, G_RESET);
    ofs_load(0);

    // step fractions 0, 1, 63, 64, 65, 127 and random, positive and negative, away from a
    // whole spacing; each pulse while the previous frame's payload streams
    src.gap_pct = 5;
    src.burst = 1'b0;
    list = '{
        ofs_cfo(64),
        ofs_cfo(0),
        ofs_cfo(1),
        ofs_cfo(63),
        ofs_cfo(65),
        ofs_cfo(127),
        ofs_cfo(cem_rng_range(2, 62)),
        -ofs_cfo(64),
        -ofs_cfo(0),
        -ofs_cfo(1),
        -ofs_cfo(127),
        ofs_cfo(cem_rng_range(66, 126)),
        -ofs_cfo(cem_rng_range(0, 127))
    };
    ofs_run_list(name, G_FRAC, list);
    // near a whole spacing (|m| < 352: HW[|m| >> 2]) and the first m outside, both signs,
    // -1, the largest and the smallest cfo
    list = '{
        ofs_cfo_near(48),
        ofs_cfo_near(0),
        ofs_cfo_near(1),
        ofs_cfo_near(3),
        ofs_cfo_near(4),
        ofs_cfo_near(32),
        ofs_cfo_near(-35),
        ofs_cfo_near(-48),
        ofs_cfo_near(cem_rng_range(36, 347)),
        ofs_cfo_near(-cem_rng_range(36, 347)),
        ofs_cfo_near(351),
        ofs_cfo_near(352),
        ofs_cfo_near(-351),
        ofs_cfo_near(-352),
        -1,
        CFO_MAX,
        CFO_MIN,
        ofs_cfo_near(250)
    };
    ofs_run_list(name, G_NEAR, list);
    src.gap_pct = 0;
    src.burst = 1'b1;

    // cfo_valid_i low at the pulse: h 0
    cfo_a = ofs_cfo(40);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_NOCFO, "f 40, valid", ofs_h(cfo_a, 1'b1), 0, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_b = ofs_cfo(90);
    ofs_pulse(cfo_b, 1'b0);
    ofs_send(ofs_new(G_NOCFO, "f 90, not valid", 0, ofs_h(cfo_b, 1'b1), 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_c = ofs_cfo(10);
    ofs_pulse(cfo_c);
    ofs_send(ofs_new(G_NOCFO, "f 10, valid", ofs_h(cfo_c, 1'b1), 0, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_d = ofs_cfo(58);
    ofs_pulse(cfo_d, 1'b0);
    ofs_send(ofs_new(G_NOCFO, "f 58, not valid", 0, ofs_h(cfo_d, 1'b1), 1'b0), 1'b1, 1'b1, 1);
    ofs_group_end(name, G_NOCFO);

    // a pulse with enable_i low is ignored: the previous pulse's h stays
    cfo_a = ofs_cfo(16);
    h_a   = ofs_h(cfo_a, 1'b1);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_ENABLE, "f 16, enabled", h_a, 0, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_b = ofs_cfo(64);
    ofs_pulse(cfo_b, 1'b1, 1'b0);
    ofs_send(ofs_new(G_ENABLE, "f 64 with enable low", h_a, ofs_h(cfo_b, 1'b1), 1'b0), 1'b1, 1'b1,
             1);
    ofs_settle();
    ofs_pulse(ofs_cfo(24), 1'b0, 1'b0);
    ofs_send(ofs_new(G_ENABLE, "not valid with enable low", h_a, 0, 1'b0), 1'b1, 1'b1, 1);
    ofs_group_end(name, G_ENABLE);

    // a pulse between reference 0's opening and reference 1, during reference 1, in the
    // estimate's opening clock: the frame keeps reference 0's h, the next frame takes the
    // new one; a reference 0 replaced after a pulse takes the newer h
    cfo_a = ofs_cfo(10);
    cfo_b = ofs_cfo(60);
    h_a   = ofs_h(cfo_a, 1'b1);
    h_b   = ofs_h(cfo_b, 1'b1);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_IN_FRAME, "a pulse inside reference 0", h_a, h_b, 1'b0), 1'b1, 1'b1, 1);
    ofs_until(1'b0, 0, cem_rng_range(1, N - 1));
    ofs_pulse(cfo_b);
    ofs_settle();
    ofs_send(ofs_new(G_IN_FRAME, "the frame after it", h_b, h_a, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_c = ofs_cfo(110);
    h_c   = ofs_h(cfo_c, 1'b1);
    ofs_send(ofs_new(G_IN_FRAME, "a pulse inside reference 1", h_b, h_c, 1'b0), 1'b1, 1'b1, 1);
    ofs_until(1'b0, 1, cem_rng_range(1, N - 1));
    ofs_pulse(cfo_c);
    ofs_settle();
    ofs_send(ofs_new(G_IN_FRAME, "the frame after it", h_c, h_b, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_d = ofs_cfo(30);
    h_d   = ofs_h(cfo_d, 1'b1);
    ofs_send(ofs_new(G_IN_FRAME, "a pulse in the estimate's opening clock", h_c, h_d, 1'b0), 1'b1,
             1'b1, 1);
    ofs_until(1'b0, 1, 0);
    ofs_pulse(cfo_d);
    ofs_settle();
    cfo_a = ofs_cfo(5);
    cfo_b = ofs_cfo(50);
    h_a   = ofs_h(cfo_a, 1'b1);
    h_b   = ofs_h(cfo_b, 1'b1);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_IN_FRAME, "a reference 0 replaced", -1, -1, 1'b0), 1'b1, 1'b0, 0);
    ofs_until(1'b0, 0, cem_rng_range(1, N - 1));
    ofs_pulse(cfo_b);
    ofs_send(ofs_new(G_IN_FRAME, "the reference 0 that replaced it", h_b, h_a, 1'b0), 1'b1, 1'b1,
             1);
    ofs_group_end(name, G_IN_FRAME);

    // a pulse in the clock reference 0 opens: the old pending h is the frame's; a pulse in
    // the clock before it (its bin 0 taken) and in the clock after it
    cfo_a = ofs_cfo(20);
    cfo_b = ofs_cfo(70);
    h_a   = ofs_h(cfo_a, 1'b1);
    h_b   = ofs_h(cfo_b, 1'b1);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_OPEN, "a pulse in the opening clock", h_a, h_b, 1'b0), 1'b1, 1'b1, 1);
    ofs_until(1'b0, 0, 0);
    ofs_pulse(cfo_b);
    if (ofs_open_clock != ofs_pulse_clock)
      fail($sformatf(
           "the pulse %0d clocks off reference 0's opening, 0 due", ofs_pulse_clock - ofs_open_clock
           ));
    ofs_settle();
    ofs_send(ofs_new(G_OPEN, "the frame after it", h_b, h_a, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_c = ofs_cfo(12);
    h_c   = ofs_h(cfo_c, 1'b1);
    ofs_send(ofs_new(G_OPEN, "a pulse in the clock before the opening", h_c, h_b, 1'b0), 1'b1, 1'b1,
             1);
    ofs_pulse(cfo_c);
    if (ofs_ref0_taken != ofs_pulse_clock)
      fail("the pulse not in the clock reference 0's bin 0 was taken");
    ofs_settle();
    cfo_d = ofs_cfo(8);
    h_d   = ofs_h(cfo_d, 1'b1);
    ofs_send(ofs_new(G_OPEN, "a pulse in the clock after the opening", h_c, h_d, 1'b0), 1'b1, 1'b1,
             1);
    ofs_until(1'b0, 0, 0);
    clocks(1);
    ofs_pulse(cfo_d);
    if (ofs_pulse_clock != ofs_open_clock + 1) fail("the pulse not in the clock after the opening");
    ofs_settle();
    ofs_send(ofs_new(G_OPEN, "the frame after it", h_d, h_c, 1'b0), 1'b1, 1'b1, 1);
    ofs_group_end(name, G_OPEN);

    // a pulse in the quality sequence: the estimate keeps its h, also when the next frame's
    // reference 0 opens during the sequence with the new h
    cfo_a = ofs_cfo(24);
    cfo_b = ofs_cfo(72);
    h_a   = ofs_h(cfo_a, 1'b1);
    h_b   = ofs_h(cfo_b, 1'b1);
    ofs_pulse(cfo_a);
    fr  = ofs_new(G_QSEQ, "the next reference 0 opens during the quality sequence", h_a, h_b, 1'b0);
    fr2 = ofs_new(G_QSEQ, "that next frame", h_b, h_a, 1'b0);
    ofs_send(fr, 1'b1, 1'b1, 0);
    ofs_send(fr2, 1'b1, 1'b1, 1);
    ofs_until(1'b0, 1, N - 1);
    ofs_pulse(cfo_b);
    if (ofs_ref0_taken != ofs_pulse_clock)
      fail("the next reference 0's bin 0 not taken in the clock after reference 1's last");
    ofs_settle();
    cfo_c = ofs_cfo(3);
    h_c   = ofs_h(cfo_c, 1'b1);
    ofs_send(ofs_new(G_QSEQ, "a pulse in the quality sequence", h_b, h_c, 1'b0), 1'b1, 1'b1, 1);
    ofs_until(1'b0, 1, N - 1);
    clocks(cem_rng_range(6, 10));
    ofs_pulse(cfo_c);
    ofs_settle();
    ofs_send(ofs_new(G_QSEQ, "the frame after it", h_c, h_b, 1'b0), 1'b1, 1'b1, 1);
    ofs_group_end(name, G_QSEQ);

    // two pulses before a reference 0: the latest counts (one ignored, one not valid, two
    // in consecutive clocks)
    cfo_a = ofs_cfo(12);
    cfo_b = ofs_cfo(56);
    ofs_pulse(cfo_a);
    clocks(cem_rng_range(1, 100));
    ofs_pulse(cfo_b);
    ofs_send(ofs_new(G_TWO, "two pulses", ofs_h(cfo_b, 1'b1), ofs_h(cfo_a, 1'b1), 1'b0), 1'b1, 1'b1,
             1);
    ofs_settle();
    cfo_a = ofs_cfo(14);
    cfo_b = ofs_cfo(64);
    ofs_pulse(cfo_a);
    clocks(cem_rng_range(1, 100));
    ofs_pulse(cfo_b, 1'b1, 1'b0);
    ofs_send(ofs_new(
             G_TWO,
             "two pulses, the second with enable low",
             ofs_h(
                 cfo_a, 1'b1
             ),
             ofs_h(
                 cfo_b, 1'b1
             ),
             1'b0
             ), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_a = ofs_cfo(48);
    ofs_pulse(cfo_a);
    clocks(cem_rng_range(1, 100));
    ofs_pulse(ofs_cfo(cem_rng_range(1, 127)), 1'b0);
    ofs_send(ofs_new(G_TWO, "two pulses, the second not valid", 0, ofs_h(cfo_a, 1'b1), 1'b0), 1'b1,
             1'b1, 1);
    ofs_settle();
    cfo_a = ofs_cfo(6);
    cfo_b = ofs_cfo(80);
    ofs_pulse(cfo_a);
    ofs_pulse(cfo_b);
    ofs_send(ofs_new(
             G_TWO, "two pulses in consecutive clocks", ofs_h(cfo_b, 1'b1), ofs_h(cfo_a, 1'b1), 1'b0
             ), 1'b1, 1'b1, 1);
    ofs_group_end(name, G_TWO);

    // consumer stalls across the estimate's last bins and across the quality sequence, a
    // stall that holds the next reference 0 in S0 (it opens, and takes the pending h, when
    // the stall ends), a consumer ready in 70 % of the clocks
    ofs_strict = 1'b0;
    cfo_a = ofs_cfo(10);
    cfo_b = ofs_cfo(60);
    h_a = ofs_h(cfo_a, 1'b1);
    h_b = ofs_h(cfo_b, 1'b1);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_STALL, "a stall over the estimate's last bins, a pulse in it", h_a, h_b, 1'b0
             ), 1'b1, 1'b1, 1);
    ofs_until(1'b0, 1, N - 3);
    cons.stall_left = cem_rng_range(100, 600);
    clocks(cem_rng_range(5, 50));
    ofs_pulse(cfo_b);
    if (cons.stall_left == 0) fail("the stall ended before the pulse");
    ofs_settle();
    ofs_send(ofs_new(G_STALL, "a stall over the quality sequence", h_b, h_a, 1'b0), 1'b1, 1'b1, 0);
    ofs_until(1'b0, 1, N - 1);
    clocks(cem_rng_range(1, 6));
    cons.stall_left = cem_rng_range(100, 300);
    cfo_c = ofs_cfo(30);
    h_c = ofs_h(cfo_c, 1'b1);
    ofs_send(
        ofs_new(
        G_STALL, "a stall holding reference 0 before its opening, a pulse in it", h_c, h_b, 1'b0),
        1'b1, 1'b1, 1);
    ofs_until(1'b0, 0, 0);
    clocks(cem_rng_range(1, 40));
    ofs_pulse(cfo_c);
    if (cons.stall_left == 0) fail("the stall ended before the pulse");
    if (ofs_open_clock > ofs_ref0_taken) fail("reference 0 opened during the stall");
    ofs_settle();
    if (ofs_open_clock <= ofs_pulse_clock) fail("reference 0 opened before the pulse");
    cfo_d = ofs_cfo(5);
    ofs_pulse(cfo_d);
    cons.ready_pct = 70;
    ofs_send(ofs_new(
             G_STALL, "a consumer ready in 70 % of the clocks", ofs_h(cfo_d, 1'b1), h_c, 1'b0),
             1'b1, 1'b1, 1);
    ofs_group_end(name, G_STALL);
    cons.ready_pct = 100;
    ofs_strict = 1'b1;

    // reference 1 lost (the replay, no quality) and then a full frame: the pending h
    // stays for it, or a newer pulse's; reference 0 lost (one copy, no quality)
    cfo_a = ofs_cfo(44);
    h_a = ofs_h(cfo_a, 1'b1);
    ofs_pulse(cfo_a);
    ofs_send(ofs_new(G_LOST, "reference 1 lost", -1, -1, 1'b0), 1'b1, 1'b0, 1);
    ofs_settle();
    ofs_send(ofs_new(G_LOST, "a full frame after it, no new pulse", h_a, 0, 1'b0), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_b = ofs_cfo(9);
    cfo_c = ofs_cfo(58);
    ofs_pulse(cfo_b);
    ofs_send(ofs_new(G_LOST, "reference 1 lost", -1, -1, 1'b0), 1'b1, 1'b0, 2);
    ofs_settle();
    ofs_pulse(cfo_c);
    ofs_send(ofs_new(
             G_LOST,
             "a full frame after it and a new pulse",
             ofs_h(
                 cfo_c, 1'b1
             ),
             ofs_h(
                 cfo_b, 1'b1
             ),
             1'b0
             ), 1'b1, 1'b1, 1);
    ofs_settle();
    cfo_d = ofs_cfo(77);
    ofs_pulse(cfo_d);
    ofs_send(ofs_new(G_LOST, "reference 0 lost", -1, -1, 1'b0), 1'b0, 1'b1, 1);
    ofs_settle();
    ofs_send(ofs_new(G_LOST, "a full frame after it", ofs_h(cfo_d, 1'b1), 0, 1'b0), 1'b1, 1'b1, 1);
    ofs_group_end(name, G_LOST);
    ofs_on = 1'b0;
    ofs_noise = 1'b0;
    ofs_strict = 1'b0;
  endtask

  // ---------------------------------------------------------------- main
  initial run();

  task automatic run();
    string names[$];
    rst_n = 1'b0;
    in_valid = 1'b0;
    ld_valid = 1'b0;
    out_ready = 1'b1;
    clr = 1'b0;
    ref_windows = 2'd2;
    sym_start = 1'b0;
    cfo = '0;
    cfo_valid = 1'b0;
    enable = 1'b1;
    in_i = '0;
    in_q = '0;
    in_bin = '0;
    in_last = 1'b0;
    in_kind = 1'b0;
    in_index = '0;
    in_exp = '0;
    ld_clear = 1'b0;
    ld_bin = '0;
    ld_i = '0;
    ld_q = '0;
    for (int k = 0; k < N; k++) begin
      tbl_a[k] = 0;
      tbl_b[k] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "frames";
    read_cases({"ce_top_", test_name}, names);
    cem_blk_reset();
    repeat (3) @(negedge clk);
    foreach (names[n]) begin
      $display("ce_top_%s: seed name %s", test_name, names[n]);
      cem_rng_seed(cem_seed(names[n]));
      nref = 2;
      src  = new();
      cons = new();
      ldr  = new();
      reset_block(3);
      case (test_name)
        "frames": test_frames(names[n]);
        "errors": test_errors(names[n]);
        "stall":  test_stall(names[n]);
        "reset":  test_reset(names[n]);
        "load":   test_load(names[n]);
        "rate":   test_rate(names[n]);
        "random": test_random(names[n]);
        "clear":  test_clear(names[n]);
        "offset": test_offset(names[n]);
        default:  fail($sformatf("unknown test %s", test_name));
      endcase
    end
    $display(
        "ce_top_%s: %0d clocks, %0d values in, %0d out; windows out: %0d payload, %0d estimate; %0d replays; counts noest %0d single %0d incomplete %0d ldframe %0d missing %0d",
        test_name, clock_count, values_in, values_out, windows_out[CEM_KIND_PAY],
        windows_out[CEM_KIND_EST], n_replays, counts[CEM_CNT_NOEST], counts[CEM_CNT_SINGLE],
        counts[CEM_CNT_INCOMPLETE], counts[CEM_CNT_LDFRAME], counts[CEM_CNT_MISSING]);
    if (windows_out[CEM_KIND_EST] == 0) fail("no estimate window came out");
    // the cover points of the test plan: all counted, those of this test required
    begin
      int need[$];
      case (test_name)
        "frames":
        need = '{
            CEM_CV_EST2,
            CEM_CV_ADV_LOW,
            CEM_CV_IN_FULL,
            CEM_CV_SX_NONPOS,
            CEM_CV_SN_ZERO,
            CEM_CV_SHIFT_BIG,
            CEM_CV_H_BIG
        };
        "errors":
        need = '{
            CEM_CV_REPLAY,
            CEM_CV_EST1,
            CEM_CV_REF0_AGAIN,
            CEM_CV_CLR_EVENT,
            CEM_CV_SAT,
            CEM_CV_NEW_FRAME,
            CEM_CV_PAY_GAP,
            CEM_CV_INDEX_WRAP,
            CEM_CV_INCOMPLETE,
            CEM_CV_UNSWEPT,
            CEM_CV_CLEAR_FRAME,
            CEM_CV_LD_WR_PASS
        };
        "stall": need = '{CEM_CV_ADV_LOW, CEM_CV_IN_FULL, CEM_CV_REPLAY};
        "reset": need = '{CEM_CV_NONE, CEM_CV_UNSWEPT};
        "load":
        need = '{
            CEM_CV_ZERO_ENTRY,
            CEM_CV_RELOAD,
            CEM_CV_FMIN_DOWN,
            CEM_CV_LD_RD_WAIT,
            CEM_CV_SQ_WAIT,
            CEM_CV_LD_WR_PASS
        };
        "rate": need = '{CEM_CV_EST2, CEM_CV_REPLAY};
        "clear":
        need = '{
            CEM_CV_EST2,
            CEM_CV_EST1,
            CEM_CV_REPLAY,
            CEM_CV_UNSWEPT,
            CEM_CV_CLEAR_FRAME,
            CEM_CV_LD_WR_PASS,
            CEM_CV_ADV_LOW
        };
        "offset":
        need = '{
            CEM_CV_PULSE,
            CEM_CV_PULSE_IGNORED,
            CEM_CV_PULSE_NOCFO,
            CEM_CV_PULSE_IN_FRAME,
            CEM_CV_CORR,
            CEM_CV_EST2,
            CEM_CV_EST1,
            CEM_CV_REPLAY,
            CEM_CV_REF0_AGAIN,
            CEM_CV_ADV_LOW,
            CEM_CV_SNC_CLAMP
        };
        default: need = {};
      endcase
      for (int k = 0; k < CEM_NCV; k++)
      $display("ce_top_%s: cover %0d %s: %0d", test_name, k, cem_cover_name(k), cem_blk_cover(k));
      foreach (need[k])
      if (cem_blk_cover(need[k]) == 0)
        fail($sformatf("cover point %s not hit", cem_cover_name(need[k])));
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

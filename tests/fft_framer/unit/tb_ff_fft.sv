// Unit bench of the transform engine ff_fft against the fft_framer reference model
// (specification, "The transform engine", "Bit-true arithmetic"): every bin, exponent and
// meta exact; impulses, tones, random, extreme, tiny inputs, forward and inverse; SQNR;
// load gaps, consumers ready, random, slow, stalled; reset in operation; throughput; and
// abandons in every buffer phase, every clock against the model of the engine's control.

module tb_ff_fft;
  import ff_pkg::*;
  import ffm_dpi_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam longint unsigned MAX_CLOCKS = 64'd60_000_000;
  localparam int unsigned PROGRESS_LIMIT = 80_000;  // clocks without a load or an output
  localparam int unsigned MAX_REPORTED = 30;
  localparam int unsigned IN_FLIGHT_MAX = 6;  // windows queued or held, below FFM_SLOTS
  localparam int unsigned LOAD_MAX = 23171;  // rotator bound of a loaded component
  localparam int unsigned CFO_RANGE = 524288;
  localparam int unsigned SQNR_WINDOWS = 100;
  localparam real SQNR_FS_TARGET = 58.0;  // "Accuracy targets", each window
  localparam real SQNR_BO_TARGET = 50.0;
  localparam real BACKOFF_FS = 12.0;
  localparam real BACKOFF_BO = 42.0;
  localparam int unsigned PERIOD_BUDGET = 6144;  // "Throughput", clocks a window
  localparam int unsigned IDLE_SETTLE = 4;

  typedef enum int {
    CONS_READY,
    CONS_RANDOM,
    CONS_SLOW,
    CONS_STALL
  } cons_mode_e;

  typedef enum int {
    GAP_NONE,
    GAP_RANDOM,
    GAP_PACED,
    GAP_LONG
  } gap_mode_e;

  // Statistics groups of the windows.
  typedef enum int {
    GRP_PLAIN,
    GRP_OFDM_FS,
    GRP_OFDM_BO,
    GRP_FWD_CAPTURE,
    GRP_INV_OF_FWD,
    GRP_PERIOD,
    GRP_COUNT
  } group_e;

  typedef struct {
    int     slot;
    int     inverse;
    int     kind;
    int     index;
    group_e group;
    int     load;     // load number since the abandon phase's reset
  } job_t;

  logic           clk;
  logic           rst_n;
  ff_ld_t         ld;
  logic           ld_ready;
  ff_fout_t       fout;
  logic           fout_ready;
  logic           idle;
  logic           abandon;
  logic     [1:0] abandon_bufs;

  ff_fft #(
      .CFG       (FF_CFG_DEFAULT),
      .LD_T      (ff_ld_t),
      .FOUT_T    (ff_fout_t),
      .BANK_REQ_T(ff_bank_req_t),
      .BANK_RSP_T(ff_bank_rsp_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_i          (ld),
      .ld_ready_o    (ld_ready),
      .fout_o        (fout),
      .fout_ready_i  (fout_ready),
      .idle_o        (idle),
      .abandon_i     (abandon),
      .abandon_bufs_o(abandon_bufs)
  );

  // ---------------------------------------------------------------- state
  job_t load_q[$];  // windows waiting for ld_ready_o
  job_t out_q[$];  // windows whose first value went in, in load order
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned job_count;
  int unsigned windows_done;
  int unsigned bins_done;
  cons_mode_e cons_mode;
  gap_mode_e gap_mode;
  int unsigned stall_left;
  int unsigned burst_left;
  // driver
  logic loading;
  job_t ld_job;
  int unsigned ld_n;
  int unsigned gap_left;
  int unsigned ld_cur_n;  // number in its window of the value on ld_i
  // abandons
  bit ab_armed;  // abandons on
  int ab_target;  // the buffer phase the next abandon waits for, -1 any clock
  longint unsigned ab_holdoff;  // no abandon before this clock
  bit eng_check;  // every clock against the model of the engine's control
  int unsigned loads_started;
  int unsigned n_abandons;
  int unsigned n_abandoned_windows;
  int unsigned ab_phase_hits[6];
  bit abandoned_loads[int];  // load numbers the model abandoned, not yet retired
  // monitor
  int unsigned out_k;
  logic held_valid;
  int unsigned reset_clocks;
  ff_fout_t held;
  real win_sig;
  real win_err;
  real grp_min[GRP_COUNT];
  real grp_sum[GRP_COUNT];
  int unsigned grp_n[GRP_COUNT];
  int unsigned max_exp;
  int cap_i[FFM_N];
  int cap_q[FFM_N];
  logic cap_done;
  longint unsigned last_done_cycle;
  longint unsigned period_max;
  longint unsigned period_sum;
  int unsigned period_n;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", cycle, msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CLOCKS) begin
      $display("ERROR: watchdog, %0d clocks", cycle);
      $fatal(1, "watchdog");
    end
    if ((load_q.size() != 0 || out_q.size() != 0) && cycle - last_progress > PROGRESS_LIMIT) begin
      $display("ERROR: no load and no output for %0d clocks (%0d windows waiting, %0d held)",
               PROGRESS_LIMIT, load_q.size(), out_q.size());
      $fatal(1, "progress watchdog");
    end
  end

  // ---------------------------------------------------------------- driver (negedge)
  function automatic int draw_gap();
    case (gap_mode)
      GAP_RANDOM: return ffm_rng_range(0, 3);
      GAP_PACED: return 15;
      GAP_LONG: return ffm_rng_range(0, 40) == 0 ? ffm_rng_range(50, 300) : 0;
      default: return 0;
    endcase
  endfunction

  task automatic drive_value(input job_t job, input int unsigned n);
    int yi;
    int yq;
    ffm_fft_in(job.slot, int'(n), yi, yq);
    ld.valid = 1'b1;
    ld.first = (n == 0);
    ld.last = (n == FFM_N - 1);
    ld.i = DATA_W'(yi);
    ld.q = DATA_W'(yq);
    ld.meta.kind = ff_kind_e'(job.kind);
    ld.meta.index = IDX_W'(job.index);
    ld.meta.inverse = job.inverse[0];
    ld_cur_n = n;
  endtask

  always @(negedge clk) begin
    ld = '0;
    abandon = 1'b0;
    if (!rst_n) begin
      loading  = 1'b0;
      gap_left = 0;
    end else if (ab_armed && cycle >= ab_holdoff && (ab_target < 0 || ffm_eng_phase(
            0
        ) == ab_target || ffm_eng_phase(
            1
        ) == ab_target)) begin
      // an abandon: the load in progress stops, nothing is driven in this clock
      abandon   = 1'b1;
      loading   = 1'b0;
      gap_left  = 0;
      // the next abandon: a buffer phase to find (or any clock), after a pause
      ab_target = ffm_rng_range(-1, FFM_PH_UNLOAD);
      if (ab_target == FFM_PH_EMPTY) ab_target = FFM_PH_DONE;
      ab_holdoff = cycle + longint'(ffm_rng_range(0, 12000));
    end else if (loading) begin
      if (ld_ready) fail($sformatf("ld_ready_o high during a load (value %0d)", ld_n));
      if (gap_left > 0) begin
        gap_left--;
      end else begin
        drive_value(ld_job, ld_n);
        if (ld_n == FFM_N - 1) begin
          loading = 1'b0;
        end
        ld_n++;
        gap_left = draw_gap();
      end
    end else if (load_q.size() != 0 && ld_ready) begin
      ld_job = load_q.pop_front();
      ld_job.load = int'(loads_started);
      loads_started++;
      out_q.push_back(ld_job);
      drive_value(ld_job, 0);
      loading = 1'b1;
      ld_n = 1;
      gap_left = draw_gap();
      last_progress = cycle;
    end
  end

  // ---------------------------------------------------------------- consumer and monitor
  function automatic logic draw_ready();
    case (cons_mode)
      CONS_RANDOM: return ffm_rng_range(0, 1) == 1;
      CONS_SLOW: return ffm_rng_range(0, 7) == 0;
      CONS_STALL: begin
        if (stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        if (burst_left > 0) begin
          burst_left--;
          return 1'b1;
        end
        stall_left = ffm_rng_range(2000, 30000);
        burst_left = ffm_rng_range(1, 1500);
        return 1'b0;
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic void finish_window(input job_t job);
    real q;
    if (win_err > 0.0) q = 10.0 * $log10(win_sig / win_err);
    else q = 999.0;
    if (job.group != GRP_PLAIN) begin
      if (grp_n[job.group] == 0 || q < grp_min[job.group]) grp_min[job.group] = q;
      grp_sum[job.group] += q;
      grp_n[job.group]++;
    end
    if (job.group == GRP_FWD_CAPTURE) cap_done = 1'b1;
    windows_done++;
    if (last_done_cycle != 0 && job.group == GRP_PERIOD) begin
      if (cycle - last_done_cycle > period_max) period_max = cycle - last_done_cycle;
      period_sum += cycle - last_done_cycle;
      period_n++;
    end
    last_done_cycle = (job.group == GRP_PERIOD) ? cycle : 0;
  endfunction

  function automatic void check_bin();
    job_t job;
    int   ei;
    int   eq;
    int   e;
    real  rr;
    real  ri;
    real  scale;
    if (out_q.size() == 0) begin
      fail("output value with no window loaded");
      return;
    end
    job = out_q[0];
    ffm_fft_get(job.slot, int'(out_k), ei, eq);
    e = ffm_fft_exp(job.slot);
    if (int'(fout.i) != ei || int'(fout.q) != eq || int'(fout.bin) != int'(out_k) ||
        fout.last != (out_k == FFM_N - 1) || int'(fout.exponent) != e ||
        fout.meta.inverse != job.inverse[0] || int'(fout.meta.kind) != job.kind ||
        int'(fout.meta.index) != (job.index & 16'hffff))
      fail($sformatf(
           "window %0d bin %0d: got (%0d, %0d) bin %0d last %0b exp %0d inv %0b kind %0d index %0d, model (%0d, %0d) exp %0d inv %0d kind %0d index %0d",
           job.index,
           out_k,
           int'(fout.i),
           int'(fout.q),
           int'(fout.bin),
           fout.last,
           int'(fout.exponent),
           fout.meta.inverse,
           int'(fout.meta.kind),
           int'(fout.meta.index),
           ei,
           eq,
           e,
           job.inverse,
           job.kind,
           job.index
           ));
    if (int'(fout.exponent) > int'(max_exp)) max_exp = fout.exponent;
    // SQNR of the engine's own output against the double-precision DFT
    ffm_fft_ref(job.slot, int'(out_k), rr, ri);
    scale = real'(64'd1 << fout.exponent);
    if (out_k == 0) begin
      win_sig = 0.0;
      win_err = 0.0;
    end
    win_sig += rr * rr + ri * ri;
    win_err += (real'(fout.i) * scale - rr) ** 2 + (real'(fout.q) * scale - ri) ** 2;
    if (job.group == GRP_FWD_CAPTURE) begin
      cap_i[out_k] = fout.i;
      cap_q[out_k] = fout.q;
    end
    bins_done++;
    last_progress = cycle;
    if (out_k == FFM_N - 1) begin
      finish_window(job);
      void'(out_q.pop_front());
      out_k = 0;
    end else begin
      out_k++;
    end
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      fout_ready = 1'b0;
      held_valid = 1'b0;
      out_k = 0;
      // flops take the reset at the first rising edge at the latest
      if (reset_clocks > 0 && fout.valid) fail("fout_o valid during reset");
      reset_clocks++;
    end else begin
      reset_clocks = 0;
      // a value offered and not taken holds until taken
      if (held_valid && (!fout.valid || fout != held))
        fail($sformatf("fout_o changed while valid and not ready (bin %0d)", held.bin));
      fout_ready = draw_ready();
      // windows abandoned before they began to unload never come out
      for (int j = out_q.size() - 1; j >= 0; j--)
      if (abandoned_loads.exists(out_q[j].load)) begin
        abandoned_loads.delete(out_q[j].load);
        out_q.delete(j);
        n_abandoned_windows++;
      end
      if (fout.valid && fout_ready) check_bin();
      held_valid = fout.valid && !fout_ready;
      held = fout;
    end
  end

  // ---------------------------------------------------------------- engine model
  // In the abandon phase every clock against the model of the engine's control; in every
  // other clock abandon_bufs_o is zero (abandon_i low).
  always @(posedge clk) begin : engine_model
    int load, kind, index, inv, bin, valid, bufs;
    if (rst_n && eng_check) begin
      valid = ffm_eng_fout(load, kind, index, inv, bin);
      if (valid != int'(fout.valid) || (valid != 0 && (bin != int'(fout.bin) ||
                                                       kind != int'(fout.meta.kind) ||
                                                       index != int'(fout.meta.index) ||
                                                       inv != int'(fout.meta.inverse))))
        fail($sformatf(
             "fout_o valid %0b bin %0d kind %0d index %0d, the model %0d: load %0d bin %0d kind %0d index %0d",
             fout.valid,
             fout.bin,
             fout.meta.kind,
             fout.meta.index,
             valid,
             load,
             bin,
             kind,
             index
             ));
      if (ffm_eng_ld_ready() != int'(ld_ready))
        fail($sformatf("ld_ready_o %0b, the model %0d", ld_ready, ffm_eng_ld_ready()));
      bufs = ffm_eng_bufs(int'(abandon));
      if (bufs != int'(abandon_bufs))
        fail($sformatf("abandon_bufs_o %0d, the model %0d", abandon_bufs, bufs));
      if (abandon) begin
        n_abandons++;
        for (int b = 0; b < 2; b++) begin
          ab_phase_hits[ffm_eng_phase(b)]++;
          if (ffm_eng_phase(b) != FFM_PH_EMPTY && ffm_eng_phase(b) != FFM_PH_UNLOAD)
            abandoned_loads[ffm_eng_load_of(b)] = 1'b1;
        end
      end
      void'(ffm_eng_step(
          int'(ld.valid),
          int'(ld_cur_n),
          int'(ld.meta.kind),
          int'(ld.meta.index),
          int'(ld.meta.inverse),
          int'(abandon),
          int'(fout_ready)
      ));
      if (ffm_eng_errors() != 0) begin
        fail("the engine model found its own state inconsistent");
        eng_check = 1'b0;
      end
    end else if (rst_n && abandon_bufs != 2'd0) begin
      fail("abandon_bufs_o not zero with abandon_i low");
    end
  end

  // ---------------------------------------------------------------- stimulus
  task automatic wait_room();
    while (load_q.size() + out_q.size() >= IN_FLIGHT_MAX) @(negedge clk);
  endtask

  // Queue the window in the generator buffer (loaded values) for the engine.
  task automatic push_gen(input int inverse, input group_e group);
    job_t job;
    wait_room();
    job.slot = int'(job_count % FFM_SLOTS);
    job.inverse = inverse;
    job.kind = int'(job_count % 2);
    job.index = int'(job_count % 65536);
    job.group = group;
    for (int n = 0; n < FFM_N; n++) ffm_fft_put(job.slot, n, ffm_gen_i(n), ffm_gen_q(n));
    void'(ffm_fft_run(job.slot, inverse));
    job_count++;
    load_q.push_back(job);
  endtask

  // Queue an OFDM window of 12-bit samples, derotated by a random offset through the model.
  task automatic push_ofdm(input real backoff, input int inverse, input group_e group);
    int cfo;
    longint d0;
    int yi;
    int yq;
    job_t job;
    wait_room();
    void'(ffm_gen_ofdm12(backoff));
    cfo = ffm_rng_range(-int'(CFO_RANGE), int'(CFO_RANGE) - 1);
    d0 = longint'(ffm_rng_range(-1024, 60000));
    job.slot = int'(job_count % FFM_SLOTS);
    job.inverse = inverse;
    job.kind = int'(job_count % 2);
    job.index = int'(job_count % 65536);
    job.group = group;
    for (int n = 0; n < FFM_N; n++) begin
      ffm_rotate(ffm_gen_i(n), ffm_gen_q(n), ffm_phase(cfo, d0 + longint'(n)), yi, yq);
      ffm_fft_put(job.slot, n, yi, yq);
    end
    void'(ffm_fft_run(job.slot, inverse));
    job_count++;
    load_q.push_back(job);
  endtask

  task automatic wait_drained(input string phase);
    while (load_q.size() != 0 || out_q.size() != 0 || loading) @(negedge clk);
    repeat (IDLE_SETTLE) @(negedge clk);
    if (!idle) fail($sformatf("%s: idle_o low with both buffers empty", phase));
    if (!ld_ready) fail($sformatf("%s: ld_ready_o low with both buffers empty", phase));
    if (fout.valid) fail($sformatf("%s: fout_o valid with no window", phase));
    $display("phase %-24s done at clock %0d: %0d windows, %0d bins, %0d errors", phase, cycle,
             windows_done, bins_done, errors);
  endtask

  task automatic apply_reset(input int unsigned clocks);
    #(ffm_rng_range(1, 2 * int'(HALF_PERIOD) - 1));  // asynchronous assertion
    rst_n = 1'b0;
    load_q.delete();
    out_q.delete();
    repeat (clocks) @(negedge clk);
    if (fout.valid) fail("fout_o valid in reset");
    if (!idle) fail("idle_o low in reset");
    rst_n = 1'b1;  // released at a falling edge, synchronously to the rising one
    @(negedge clk);
    @(negedge clk);
    if (!ld_ready) fail("ld_ready_o low after reset");
    if (!idle) fail("idle_o low after reset");
    last_progress = cycle;
  endtask

  // ---------------------------------------------------------------- test sequence
  int vi_of[5];
  int vq_of[5];

  initial begin
    string seed_name;
    int n;
    ld = '0;
    fout_ready = 1'b0;
    rst_n = 1'b0;
    loading = 1'b0;
    held_valid = 1'b0;
    reset_clocks = 0;
    cap_done = 1'b0;
    cycle = 0;
    last_progress = 0;
    errors = 0;
    job_count = 0;
    windows_done = 0;
    bins_done = 0;
    out_k = 0;
    max_exp = 0;
    last_done_cycle = 0;
    period_max = 0;
    period_sum = 0;
    period_n = 0;
    stall_left = 0;
    burst_left = 0;
    cons_mode = CONS_READY;
    gap_mode = GAP_NONE;
    ab_armed = 1'b0;
    ab_target = -1;
    ab_holdoff = 0;
    eng_check = 1'b0;
    abandon = 1'b0;
    ld_cur_n = 0;
    loads_started = 0;
    n_abandons = 0;
    n_abandoned_windows = 0;
    foreach (ab_phase_hits[p]) ab_phase_hits[p] = 0;
    for (int g = 0; g < GRP_COUNT; g++) begin
      grp_min[g] = 0.0;
      grp_sum[g] = 0.0;
      grp_n[g]   = 0;
    end
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "ff-unit-fft";
    ffm_rng_seed(ffm_seed(seed_name));
    $display("seed name %s", seed_name);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    if (!idle || !ld_ready || fout.valid) fail("state after reset");

    // Impulses at every position, amplitudes from full scale to one LSB, both directions;
    // loads back to back, consumer always ready (the sustained window period is measured
    // on the OFDM run below).
    vi_of = '{23171, -23171, 1, 0, -1};
    vq_of = '{0, 23171, 0, -1, -1};
    for (int pos = 0; pos < FFM_N; pos++) begin
      int sel = pos % 5;
      if (pos % 11 == 7)
        ffm_gen_impulse16(pos, ffm_rng_range(-23171, 23171), ffm_rng_range(-23171, 23171));
      else ffm_gen_impulse16(pos, vi_of[sel], vq_of[sel]);
      push_gen((pos % 7 == 3) ? 1 : 0, GRP_PLAIN);
    end
    wait_drained("impulse every position");

    // Tones on every bin, random phase, with random load gaps and a random consumer.
    cons_mode = CONS_RANDOM;
    gap_mode  = GAP_RANDOM;
    for (int bin = 0; bin < FFM_N; bin++) begin
      ffm_gen_tone16(bin, (bin % 3 == 0) ? 23171.0 : 12000.0, ffm_rng_uniform() * 6.2831853);
      push_gen((bin % 5 == 2) ? 1 : 0, GRP_PLAIN);
    end
    wait_drained("tone every bin");

    // Random values at many amplitudes, slow consumer, paced loads.
    cons_mode = CONS_SLOW;
    gap_mode  = GAP_LONG;
    for (int run = 0; run < 60; run++) begin
      ffm_gen_random16(run < 20 ? int'(LOAD_MAX) : ffm_rng_range(1, int'(LOAD_MAX)));
      push_gen(run % 2, GRP_PLAIN);
    end
    gap_mode = GAP_PACED;
    for (int run = 0; run < 6; run++) begin
      ffm_gen_random16(int'(LOAD_MAX));
      push_gen(run % 2, GRP_PLAIN);
    end
    wait_drained("random, slow consumer");

    // Extremes: constants and alternating signs on the rails, the diagonal butterfly that
    // gives shift 2 twice, rail chirps; tiny inputs down to zero.
    cons_mode = CONS_RANDOM;
    gap_mode  = GAP_NONE;
    begin
      int ext[8] = '{23171, -23171, 16384, -16385, 8192, -8193, 1, 0};
      for (int a = 0; a < 8; a++) begin
        for (int b = 0; b < 8; b += 3) begin
          ffm_gen_const16(ext[a], ext[b]);
          push_gen((a + b) % 2, GRP_PLAIN);
          ffm_gen_alt16(ext[a], ext[b]);
          push_gen((a + b + 1) % 2, GRP_PLAIN);
        end
      end
    end
    for (int run = 0; run < 4; run++) begin
      // v[64] and v[320] on opposite diagonals: stage 0 rotates d onto an axis at 16384
      push_diag(run % 2);
    end
    for (int run = 0; run < 8; run++) begin
      ffm_gen_random16(run % 4);
      push_gen(run % 2, GRP_PLAIN);
    end
    ffm_gen_const16(0, 0);
    push_gen(0, GRP_PLAIN);
    push_chirps();
    wait_drained("extremes and tiny inputs");

    // SQNR: random QPSK OFDM, full scale and backed off, random offsets, forward.
    cons_mode = CONS_READY;
    gap_mode  = GAP_RANDOM;
    for (int run = 0; run < int'(SQNR_WINDOWS); run++) push_ofdm(BACKOFF_FS, 0, GRP_OFDM_FS);
    for (int run = 0; run < int'(SQNR_WINDOWS); run++) push_ofdm(BACKOFF_BO, 0, GRP_OFDM_BO);
    wait_drained("SQNR OFDM");

    // Inverse after forward: the engine's own forward output loaded again as an inverse.
    for (int run = 0; run < 8; run++) begin
      int e1;
      int slot_fwd;
      cap_done = 1'b0;
      push_ofdm(run < 4 ? BACKOFF_FS : BACKOFF_BO, 0, GRP_FWD_CAPTURE);
      slot_fwd = int'((job_count - 1) % FFM_SLOTS);
      e1 = ffm_fft_exp(slot_fwd);
      while (!cap_done) @(negedge clk);
      for (n = 0; n < FFM_N; n++) ffm_gen_put_any(n, cap_i[n], cap_q[n]);
      push_inverse_of(slot_fwd, e1);
      wait_drained("inverse after forward");
    end

    // Stalled consumer: long stalls with short bursts, loads with long gaps.
    cons_mode = CONS_STALL;
    gap_mode  = GAP_LONG;
    for (int run = 0; run < 12; run++) push_ofdm(BACKOFF_FS, run % 2, GRP_PLAIN);
    wait_drained("stalled consumer");

    // Reset in operation: during a load with a window in transform, during an unload,
    // and with both buffers held by a stalled consumer; fresh windows after each.
    for (int r = 0; r < 3; r++) begin
      cons_mode  = (r == 2) ? CONS_STALL : CONS_RANDOM;
      gap_mode   = GAP_RANDOM;
      stall_left = 0;
      burst_left = 0;
      for (int w = 0; w < 3; w++) push_ofdm(BACKOFF_FS, w % 2, GRP_PLAIN);
      case (r)
        0: while (!(loading && ld_n > 200 && out_q.size() >= 2)) @(negedge clk);
        1: while (!(out_k > 100)) @(negedge clk);
        default: begin
          while (!(out_q.size() == 2 && !loading && load_q.size() == 1)) @(negedge clk);
          stall_left = 60000;
          burst_left = 0;
          repeat (6000) @(negedge clk);
          if (ld_ready) fail("ld_ready_o high with both buffers held");
          if (idle) fail("idle_o high with both buffers held");
        end
      endcase
      repeat (ffm_rng_range(0, 300)) @(negedge clk);
      $display("reset in operation %0d at clock %0d (%0d windows held, bin %0d)", r, cycle,
               out_q.size(), out_k);
      apply_reset(3);
      cons_mode = CONS_READY;
      for (int w = 0; w < 3; w++) push_ofdm(BACKOFF_FS, w % 2, GRP_PLAIN);
      wait_drained("after reset in operation");
    end

    // Sustained period: back-to-back loads, consumer always ready.
    cons_mode = CONS_READY;
    gap_mode = GAP_NONE;
    last_done_cycle = 0;
    for (int run = 0; run < 16; run++) push_ofdm(BACKOFF_FS, run % 2, GRP_PERIOD);
    wait_drained("sustained period");

    // Abandons at random clocks, every consumer and gap mode: the engine clock by clock
    // against the model of its control from a reset; the windows that come out exact.
    apply_reset(3);
    loads_started = 0;
    ffm_eng_reset();
    abandoned_loads.delete();
    eng_check  = 1'b1;
    ab_armed   = 1'b1;
    ab_holdoff = cycle + 3000;
    for (int run = 0; run < 120; run++) begin
      cons_mode  = cons_mode_e'(run / 30);
      gap_mode   = gap_mode_e'(run % 4);
      stall_left = 0;
      burst_left = 0;
      push_ofdm(BACKOFF_FS, run % 2, GRP_PLAIN);
    end
    while (load_q.size() != 0) @(negedge clk);
    ab_armed  = 1'b0;
    cons_mode = CONS_READY;
    push_ofdm(BACKOFF_FS, 0, GRP_PLAIN);  // its arrival retires every abandoned window
    wait_drained("abandons");
    eng_check = 1'b0;
    $display(
        "abandons %0d: buffers found loading %0d, full %0d, transforming %0d, done %0d, unloading %0d; %0d windows abandoned",
        n_abandons, ab_phase_hits[FFM_PH_LOAD], ab_phase_hits[FFM_PH_FULL],
        ab_phase_hits[FFM_PH_XFORM], ab_phase_hits[FFM_PH_DONE], ab_phase_hits[FFM_PH_UNLOAD],
        n_abandoned_windows);
    for (int p = FFM_PH_LOAD; p <= FFM_PH_UNLOAD; p++)
    if (ab_phase_hits[p] == 0) fail($sformatf("no abandon found a buffer in phase %0d", p));

    report();
  end

  // The diagonal corner: impulse pair at 64 and 320.
  task automatic push_diag(input int inverse);
    job_t job;
    wait_room();
    job.slot = int'(job_count % FFM_SLOTS);
    job.inverse = inverse;
    job.kind = 0;
    job.index = int'(job_count % 65536);
    job.group = GRP_PLAIN;
    for (int n = 0; n < FFM_N; n++) ffm_fft_put(job.slot, n, 0, 0);
    ffm_fft_put(job.slot, 64, 23171, 23171);
    ffm_fft_put(job.slot, 320, -23171, -23171);
    ffm_fft_put(job.slot, 65, 23171, -23171);
    ffm_fft_put(job.slot, 321, -23171, 23171);
    void'(ffm_fft_run(job.slot, inverse));
    if (ffm_fft_shift(job.slot, 1) != 2) fail("diagonal corner: the model's sh_1 is not 2");
    job_count++;
    load_q.push_back(job);
  endtask

  // Rail chirps: every component on a rail, signs of a chirp.
  task automatic push_chirps();
    for (int run = 1; run < 40; run += 3) begin
      job_t job;
      wait_room();
      job.slot = int'(job_count % FFM_SLOTS);
      job.inverse = run % 2;
      job.kind = 1;
      job.index = int'(job_count % 65536);
      job.group = GRP_PLAIN;
      for (int n = 0; n < FFM_N; n++) begin
        real ang = 3.14159265358979 * real'(n) * real'(n) * real'(run) / 262144.0;
        ffm_fft_put(job.slot, n, $cos(ang) >= 0.0 ? 23171 : -23171, $sin(ang
                    ) >= 0.0 ? 23171 : -23171);
      end
      void'(ffm_fft_run(job.slot, job.inverse));
      job_count++;
      load_q.push_back(job);
    end
  endtask

  int gen_any_i[FFM_N];
  int gen_any_q[FFM_N];

  function automatic void ffm_gen_put_any(input int n, input int vi, input int vq);
    gen_any_i[n] = vi;
    gen_any_q[n] = vq;
  endfunction

  // Inverse of a captured forward output; prints 2^(E1+E2) y'/512 against the forward input.
  task automatic push_inverse_of(input int slot_fwd, input int e1);
    job_t job;
    real  sig;
    real  err;
    real  scale;
    int   yi;
    int   yq;
    int   oi;
    int   oq;
    wait_room();
    job.slot = int'(job_count % FFM_SLOTS);
    job.inverse = 1;
    job.kind = 1;
    job.index = int'(job_count % 65536);
    job.group = GRP_INV_OF_FWD;
    for (int n = 0; n < FFM_N; n++) ffm_fft_put(job.slot, n, gen_any_i[n], gen_any_q[n]);
    void'(ffm_fft_run(job.slot, 1));
    sig   = 0.0;
    err   = 0.0;
    scale = real'(64'd1 << (e1 + ffm_fft_exp(job.slot))) / real'(FFM_N);
    for (int n = 0; n < FFM_N; n++) begin
      ffm_fft_in(slot_fwd, n, yi, yq);
      ffm_fft_get(job.slot, n, oi, oq);
      sig += real'(yi) ** 2 + real'(yq) ** 2;
      err += (real'(oi) * scale - real'(yi)) ** 2 + (real'(oq) * scale - real'(yq)) ** 2;
    end
    $display(
        "inverse after forward: exponents %0d + %0d, inverse(forward(y)) against 512 y: %.1f dB",
        e1, ffm_fft_exp(job.slot), 10.0 * $log10(sig / err));
    job_count++;
    load_q.push_back(job);
  endtask

  task automatic report();
    $display("windows %0d, bins %0d, largest exponent %0d", windows_done, bins_done, max_exp);
    if (grp_n[GRP_OFDM_FS] != SQNR_WINDOWS || grp_n[GRP_OFDM_BO] != SQNR_WINDOWS)
      fail("SQNR windows missing");
    $display(
        "SQNR full scale (rms %.0f dB below): %0d windows, min %.2f dB, mean %.2f dB, target %.0f dB each",
        BACKOFF_FS, grp_n[GRP_OFDM_FS], grp_min[GRP_OFDM_FS],
        grp_sum[GRP_OFDM_FS] / real'(grp_n[GRP_OFDM_FS]), SQNR_FS_TARGET);
    $display(
        "SQNR backed off (rms %.0f dB below): %0d windows, min %.2f dB, mean %.2f dB, target %.0f dB each",
        BACKOFF_BO, grp_n[GRP_OFDM_BO], grp_min[GRP_OFDM_BO],
        grp_sum[GRP_OFDM_BO] / real'(grp_n[GRP_OFDM_BO]), SQNR_BO_TARGET);
    if (grp_min[GRP_OFDM_FS] < SQNR_FS_TARGET) fail("SQNR at full scale below the target");
    if (grp_min[GRP_OFDM_BO] < SQNR_BO_TARGET) fail("SQNR backed off below the target");
    if (period_n == 0) fail("no window period measured");
    else
      $display(
          "window period, back-to-back loads, consumer ready: max %0d, mean %.1f clocks (budget %0d)",
          period_max,
          real'(period_sum) / real'(period_n),
          PERIOD_BUDGET
      );
    if (period_max > PERIOD_BUDGET) fail("window period above the budget");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule

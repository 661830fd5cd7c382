// Helpers of the chan_est benches (chan_est specification, "Verification"): case lists,
// the stream source with gaps and the hold rule, the consumer's ready patterns, the
// reference load driver, the value and table generators on the model's PRNG, and the
// frame offset's h, SN_c and quality sums from their definitions.

package ce_tb_pkg;
  import cem_dpi_pkg::*;

  localparam int N = 512;
  localparam int STORE_MAX = 23172;

  // Names of a case list, +cases=<dir> naming the folder; an unreadable or empty list is
  // a failure, never an empty run.
  function automatic void read_cases(input string list, output string names[$]);
    string dir;
    string path;
    string line;
    int fd;
    names = {};
    if (!$value$plusargs("cases=%s", dir)) dir = "tests/cases";
    path = {dir, "/", list, ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) $fatal(1, "TEST FAILED: case list %s not readable", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      string name;
      name = "";
      for (int pos = 0; pos < line.len(); pos++) begin
        if (line[pos] == "#") break;
        if (line[pos] != " " && line[pos] != "\t" && line[pos] != "\n" && line[pos] != "\r")
          name = {name, line.substr(pos, pos)};
      end
      if (name.len() > 0) names.push_back(name);
    end
    $fclose(fd);
    if (names.size() == 0) $fatal(1, "TEST FAILED: case list %s is empty", path);
  endfunction

  // One value of the framer's stream.
  typedef struct {
    int i;
    int q;
    int bin;
    bit last;
    bit kind;
    int index;
    int exponent;
  } stream_val_t;

  // One transfer of the load port.
  typedef struct {
    bit clear;
    int bin;
    int a;
    int b;
  } load_xfer_t;

  // Stream source: values from a queue, offered with random idle clocks between them
  // (gap_pct per clock, or none inside a window when burst is set); a value offered is
  // held until taken.
  class stream_src;
    stream_val_t queue[$];
    stream_val_t cur;
    bit offering = 1'b0;
    int gap_pct = 0;
    bit burst = 1'b0;  // no gaps inside a window
    longint taken = 0;

    function bit idle();
      return queue.size() == 0 && !offering;
    endfunction

    function void flush();
      queue = {};
      offering = 1'b0;
    endfunction

    // The value driven in this clock, with the sink's ready of this clock.
    function void drive(input bit ready, output bit valid, output stream_val_t v);
      if (!offering && queue.size() > 0) begin
        bit gap = gap_pct > 0 && cem_rng_range(0, 99) < gap_pct;
        if (burst && queue[0].bin != 0) gap = 1'b0;
        if (!gap) begin
          cur = queue.pop_front();
          offering = 1'b1;
        end
      end
      valid = offering;
      v = cur;
      if (offering && ready) begin
        offering = 1'b0;
        taken++;
      end
    endfunction
  endclass

  // The consumer's out_ready: always, random with a probability, or random with long
  // stalls.
  class consumer;
    int ready_pct  = 100;
    int stall_pct  = 0;  // chance per clock that a stall starts
    int stall_max  = 0;  // longest stall, clocks
    int stall_left = 0;

    function bit ready();
      if (stall_left > 0) begin
        stall_left--;
        return 1'b0;
      end
      if (stall_pct > 0 && cem_rng_range(0, 9999) < stall_pct) begin
        stall_left = cem_rng_range(1, stall_max);
        return 1'b0;
      end
      return ready_pct >= 100 || cem_rng_range(0, 99) < ready_pct;
    endfunction
  endclass

  // The reference load driver: transfers from a queue, offered with random delays, held
  // until taken.
  class load_drv;
    load_xfer_t queue[$];
    load_xfer_t cur;
    bit offering = 1'b0;
    int gap_pct = 0;
    longint taken = 0;

    function bit idle();
      return queue.size() == 0 && !offering;
    endfunction

    function void flush();
      queue = {};
      offering = 1'b0;
    endfunction

    function void drive(input bit ready, output bit valid, output load_xfer_t x);
      if (!offering && queue.size() > 0) begin
        if (gap_pct == 0 || cem_rng_range(0, 99) >= gap_pct) begin
          cur = queue.pop_front();
          offering = 1'b1;
        end
      end
      valid = offering;
      x = cur;
      if (offering && ready) begin
        offering = 1'b0;
        taken++;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------- scoreboard
  // chan_est's outputs in one clock, as the benches sample them (4-state).
  typedef struct {
    logic        in_ready;
    logic        out_valid;
    logic [15:0] out_i;
    logic [15:0] out_q;
    logic [8:0]  out_bin;
    logic        out_last;
    logic [1:0]  out_kind;
    logic [15:0] out_index;
    logic [5:0]  out_exp;
    logic        out_mask;
    logic        ld_ready;
    logic        ld_busy;
    logic        tbl_complete;
    logic [9:0]  tbl_count;
    logic        q_valid;
    logic [12:0] q_signal;
    logic [12:0] q_noise;
    logic [12:0] q_snr;
    logic [9:0]  q_bins;
    logic [4:0]  flags;
    logic [7:0]  counts[CEM_NCNT];
    logic        busy;
  } ce_outs_t;

  // Every output against the model's outputs of the same clock; the mismatches as text.
  function automatic void check_outputs(input ce_outs_t d, ref string errs[$]);
    int m_valid, m_i, m_q, m_bin, m_last, m_kind, m_index, m_exp, m_mask;
    int m_in_ready, m_ld_ready, m_complete, m_count, m_busy;
    int m_qv, m_sig, m_noise, m_snr, m_bins;
    int m_flags;
    cem_blk_out(m_valid, m_i, m_q, m_bin, m_last, m_kind, m_index, m_exp, m_mask);
    cem_blk_ctl(m_in_ready, m_ld_ready, m_complete, m_count, m_busy);
    cem_blk_q(m_qv, m_sig, m_noise, m_snr, m_bins);
    m_flags = cem_blk_flags();
    if (d.out_valid !== 1'(m_valid))
      errs.push_back($sformatf("out_valid_o %b, model %0d", d.out_valid, m_valid));
    else if (m_valid != 0) begin
      if (d.out_i !== 16'(m_i) || d.out_q !== 16'(m_q) || d.out_bin !== 9'(m_bin) ||
          d.out_last !== 1'(m_last) || d.out_kind !== 2'(m_kind) || d.out_index !== 16'(m_index) ||
          d.out_exp !== 6'(m_exp) || d.out_mask !== 1'(m_mask))
        errs.push_back($sformatf(
                       "out (%0d, %0d) bin %0d last %b kind %0d index %0h exp %0d mask %b; model (%0d, %0d) bin %0d last %0d kind %0d index %0h exp %0d mask %0d",
                       $signed(
                           d.out_i
                       ),
                       $signed(
                           d.out_q
                       ),
                       d.out_bin,
                       d.out_last,
                       d.out_kind,
                       d.out_index,
                       $signed(
                           d.out_exp
                       ),
                       d.out_mask,
                       m_i,
                       m_q,
                       m_bin,
                       m_last,
                       m_kind,
                       m_index,
                       m_exp,
                       m_mask
                       ));
    end
    if (d.in_ready !== 1'(m_in_ready))
      errs.push_back($sformatf("in_ready_o %b, model %0d", d.in_ready, m_in_ready));
    if (d.ld_ready !== 1'(m_ld_ready) || d.ld_busy !== 1'(!m_ld_ready))
      errs.push_back(
          $sformatf("ld_ready_o %b ld_busy_o %b, model ready %0d", d.ld_ready, d.ld_busy, m_ld_ready
          ));
    if (d.tbl_complete !== 1'(m_complete) || d.tbl_count !== 10'(m_count))
      errs.push_back($sformatf(
                     "tbl_complete_o %b tbl_count_o %0d, model %0d %0d",
                     d.tbl_complete,
                     d.tbl_count,
                     m_complete,
                     m_count
                     ));
    if (d.busy !== 1'(m_busy)) errs.push_back($sformatf("busy_o %b, model %0d", d.busy, m_busy));
    if (d.q_valid !== 1'(m_qv) || d.q_signal !== 13'(m_sig) || d.q_noise !== 13'(m_noise) ||
        d.q_snr !== 13'(m_snr) || d.q_bins !== 10'(m_bins))
      errs.push_back($sformatf(
                     "q valid %b signal %0d noise %0d snr %0d bins %0d; model %0d %0d %0d %0d %0d",
                     d.q_valid,
                     $signed(
                         d.q_signal
                     ),
                     $signed(
                         d.q_noise
                     ),
                     $signed(
                         d.q_snr
                     ),
                     d.q_bins,
                     m_qv,
                     m_sig,
                     m_noise,
                     m_snr,
                     m_bins
                     ));
    for (int k = 0; k < CEM_NCNT; k++) begin
      if (d.flags[k] !== m_flags[k] || d.counts[k] !== 8'(cem_blk_count(k)))
        errs.push_back($sformatf(
                       "event %0d: flag %b count %0d, model %0d %0d",
                       k,
                       d.flags[k],
                       d.counts[k],
                       m_flags[k],
                       cem_blk_count(
                           k
                       )
                       ));
    end
  endfunction

  // ---------------------------------------------------------------- generators
  // A reference table: kind 0 QPSK of one magnitude on +-1 .. +-200 (the model's element
  // C subcarriers), zeros elsewhere; 1 random components over the whole 16-bit range with
  // a few zeros; 2 magnitudes spread over every octave; 3 extremes (powers of two, the
  // largest and smallest magnitudes, every sign combination).
  function automatic void gen_table(input int kind, output int ta[N], output int tb[N]);
    int mag = 1 << cem_rng_range(6, 14);
    for (int k = 0; k < N; k++) begin
      int sub = k < N / 2 ? k : k - N;
      ta[k] = 0;
      tb[k] = 0;
      case (kind)
        0: begin
          if (sub != 0 && sub >= -200 && sub <= 200) begin
            ta[k] = cem_rng_range(0, 1) ? mag : -mag;
            tb[k] = cem_rng_range(0, 1) ? mag : -mag;
          end
        end
        1: begin
          if (cem_rng_range(0, 19) != 0) begin
            ta[k] = cem_rng_range(-32768, 32767);
            tb[k] = cem_rng_range(-32768, 32767);
          end
        end
        2: begin
          int e = cem_rng_range(0, 15);
          ta[k] = cem_rng_range(-(1 << e), (1 << e) - 1);
          tb[k] = cem_rng_range(-(1 << e), (1 << e) - 1);
        end
        default: begin
          int e = cem_rng_range(0, 15);
          int p2 = e == 15 ? 32767 : 1 << e;
          case (cem_rng_range(
              0, 7
          ))
            0: begin
              ta[k] = p2;
              tb[k] = 0;
            end
            1: begin
              ta[k] = 0;
              tb[k] = -p2;
            end
            2: begin
              ta[k] = -32768;
              tb[k] = -32768;
            end
            3: begin
              ta[k] = cem_rng_range(0, 1) ? 1 : -1;
              tb[k] = cem_rng_range(0, 1) ? 1 : -1;
            end
            4: begin
              ta[k] = cem_rng_range(0, 1) ? 32767 : -32768;
              tb[k] = cem_rng_range(0, 1) ? 32767 : -32768;
            end
            5: begin
              ta[k] = cem_rng_range(0, 1) ? p2 : -p2;
              tb[k] = cem_rng_range(0, 1) ? p2 : -p2;
            end
            6: begin
              ta[k] = 0;
              tb[k] = 0;
            end
            default: begin
              ta[k] = cem_rng_range(0, 1) ? 1 : -1;
              tb[k] = 0;
            end
          endcase
        end
      endcase
    end
  endfunction

  function automatic int clip_store(input int v);
    if (v > STORE_MAX) return STORE_MAX;
    if (v < -STORE_MAX) return -STORE_MAX;
    return v;
  endfunction

  // Window values: kind 0 uniform within +-lim (lim drawn per window); 1 full-scale
  // corners +-23172; 2 zero; 3 a channel times the table's reference plus noise, scaled
  // to a random level (meaningful estimates and quality sums); base (kind 3) is the
  // noise-free part, shared by the two copies of a frame.
  function automatic void gen_values(input int kind, input real base_re[N], input real base_im[N],
                                     input real noise, output int vi[N], output int vq[N]);
    int lim = cem_rng_range(0, 3) == 0 ? STORE_MAX : (1 << cem_rng_range(0, 14));
    for (int k = 0; k < N; k++) begin
      case (kind)
        0: begin
          vi[k] = cem_rng_range(-lim, lim);
          vq[k] = cem_rng_range(-lim, lim);
        end
        1: begin
          vi[k] = cem_rng_range(0, 1) ? STORE_MAX : -STORE_MAX;
          vq[k] = cem_rng_range(0, 1) ? STORE_MAX : -STORE_MAX;
        end
        2: begin
          vi[k] = 0;
          vq[k] = 0;
        end
        default: begin
          vi[k] = clip_store(int'($floor(base_re[k] + noise * cem_rng_gauss() + 0.5)));
          vq[k] = clip_store(int'($floor(base_im[k] + noise * cem_rng_gauss() + 0.5)));
        end
      endcase
    end
  endfunction

  // The noise-free bins of a frame: a random channel of a few taps times the reference,
  // scaled so that the largest component is near peak.
  function automatic void gen_base(input int ta[N], input int tb[N], input real peak,
                                   output real base_re[N], output real base_im[N]);
    real h_re[8];
    real h_im[8];
    real big = 1e-9;
    for (int d = 0; d < 8; d++) begin
      real amp = d == 0 ? 1.0 : (cem_rng_range(0, 2) == 0 ? 0.4 * cem_rng_uniform() : 0.0);
      real ph = 6.283185307179586 * cem_rng_uniform();
      h_re[d] = amp * $cos(ph);
      h_im[d] = amp * $sin(ph);
    end
    for (int k = 0; k < N; k++) begin
      real hr = 0.0;
      real hi = 0.0;
      for (int d = 0; d < 8; d++) begin
        real w = -6.283185307179586 * real'((k * d) % N) / real'(N);
        hr += h_re[d] * $cos(w) - h_im[d] * $sin(w);
        hi += h_re[d] * $sin(w) + h_im[d] * $cos(w);
      end
      base_re[k] = hr * real'(ta[k]) - hi * real'(tb[k]);
      base_im[k] = hr * real'(tb[k]) + hi * real'(ta[k]);
      if (base_re[k] > big) big = base_re[k];
      if (-base_re[k] > big) big = -base_re[k];
      if (base_im[k] > big) big = base_im[k];
      if (-base_im[k] > big) big = -base_im[k];
    end
    for (int k = 0; k < N; k++) begin
      base_re[k] = base_re[k] * peak / big;
      base_im[k] = base_im[k] * peak / big;
    end
  endfunction

  // ---------------------------------------------------------------- clear around an estimate
  // Operations (chan_est specification, "Schedule") and what the rule of "Load during a
  // frame" fixes of an estimate's unmasked bins.
  localparam int OP_EST2 = 3;
  localparam int OP_EST1 = 4;
  localparam int OP_EST1R = 5;
  localparam int EXPECT_ANY = 0;
  localparam int EXPECT_UNTOUCHED = 1;  // every non-zero bin of the loaded table
  localparam int EXPECT_ALL_MASKED = 2;  // none
  localparam int ENT_UNLOADED_F = 15;  // f of the unloaded code
  localparam int FMIN_CLEARED = 15;  // fmin after a clear

  // A clear taken around an estimate's opening (chan_est specification, "Windows, frames
  // and errors", "Load during a frame: the rule"): the clear offered in a given clock
  // after the opening, a consumer stall over the estimate's last bins, and the estimate
  // window expected from a snapshot of the table standing after the opening clock (the
  // model's entries and sweep flag and pointer, checked against the loads and clears
  // sent) by the arithmetic of "Bit-true arithmetic" on the reference windows sent,
  // apart from the clock-level sequencing. The estimate windows of the block and of the
  // model and the quality strobe are checked against it; mismatches go to errs.
  class clear_check;
    load_drv ldr;
    consumer cons;
    string errs[$];
    int stall_clks = 200;
    // the case: the window whose bin 0 opens the estimate, its operation, the clear
    bit arm = 1'b0;
    bit arm_kind;
    int arm_index;
    int op;
    int expect_bins;
    int clear_offset = -1;  // clocks after the opening clock; -1 none
    longint open_at = -1;
    longint open_clock = -1;
    longint clear_at = -1;
    longint clear_clock = -1;
    bit cleared = 1'b0;  // a clear taken since the table was loaded in full
    longint last_clear_clock = -1;
    bit stall_arm = 1'b0;
    bit stall_check_due = 1'b0;
    bit stall_check = 1'b0;
    bit stall_held = 1'b0;
    longint stall_from = -1;
    // the table as loaded and the reference windows sent
    int tbl_a[N];
    int tbl_b[N];
    int nonzero = 0;
    int tbl_fmin = FMIN_CLEARED;
    int x0_i[N];
    int x0_q[N];
    int x1_i[N];
    int x1_q[N];
    int e0;
    int e1;
    // the status read in the opening clock, the snapshot after it, the expected window
    int open_complete;
    int open_fmin;
    int sweeping;
    int sweep_ptr;
    bit exp_valid = 1'b0;
    int exp_index;
    int exp_exp;
    int exp_active;
    int exp_i[N];
    int exp_q[N];
    bit exp_mask[N];
    bit q_due = 1'b0;
    int h = 0;  // the h of the frame's correction (no pulse driven: 0)
    int q_sig;
    int q_noise;
    int q_snr;
    int q_bins;
    int q_got;
    // the estimate windows taken: 0 from the block, 1 from the model
    int cap_n[2];
    int cap_index[2];
    int cap_exp[2];
    int cap_i[2][N];
    int cap_q[2][N];
    bit cap_mask[2][N];
    int windows[2];
    int active[2];

    function new(load_drv l, consumer c);
      ldr  = l;
      cons = c;
    endfunction

    function void err(input string msg);
      errs.push_back(msg);
    endfunction

    // The table loaded in full (after a clear), as the bench sent it.
    function void load_done(input int ta[N], input int tb[N]);
      nonzero  = 0;
      tbl_fmin = FMIN_CLEARED;
      for (int k = 0; k < N; k++) begin
        tbl_a[k] = ta[k];
        tbl_b[k] = tb[k];
        if (ta[k] != 0 || tb[k] != 0) begin
          int qi;
          int qq;
          int f;
          void'(cem_recip(ta[k], tb[k], qi, qq, f));
          if (f < tbl_fmin) tbl_fmin = f;
          nonzero++;
        end
      end
      cleared = 1'b0;
    endfunction

    // The two copies of a frame: a channel times the table, with noise.
    function void refs(input int exp0, input int exp1);
      real base_re[N];
      real base_im[N];
      real peak = real'(cem_rng_range(64, STORE_MAX - 2000));
      real noise = peak * (0.001 + 0.1 * cem_rng_uniform());
      gen_base(tbl_a, tbl_b, peak, base_re, base_im);
      gen_values(3, base_re, base_im, noise, x0_i, x0_q);
      gen_values(3, base_re, base_im, noise, x1_i, x1_q);
      e0 = exp0;
      e1 = exp1;
    endfunction

    function void reset_state();
      arm = 1'b0;
      open_at = -1;
      clear_at = -1;
      stall_arm = 1'b0;
      stall_check_due = 1'b0;
      stall_check = 1'b0;
      exp_valid = 1'b0;
      q_due = 1'b0;
      cap_n = '{0, 0};
    endfunction

    // Watch for the opening by bin 0 of window (kind, index), operation o; a clear
    // offset clocks after the opening clock (0: in it; -1: none).
    function void watch(input bit kind, input int index, input int o, input int offset,
                        input int expect_what);
      reset_state();
      arm = 1'b1;
      arm_kind = kind;
      arm_index = index;
      op = o;
      clear_offset = offset;
      expect_bins = expect_what;
      open_clock = -1;
      clear_clock = -1;
      stall_held = 1'b0;
      windows = '{0, 0};
      active = '{-1, -1};
      q_got = -1;
    endfunction

    // Before the drivers of a clock: the clear due in it offered (the load port is idle).
    function void before_drive(input longint clock);
      load_xfer_t x;
      if (clear_at != clock) return;
      if (!ldr.idle()) err("the load driver busy in the clock a clear was due");
      x.clear = 1'b1;
      x.bin = cem_rng_range(0, N - 1);
      x.a = cem_rng_range(-32768, 32767);
      x.b = cem_rng_range(-32768, 32767);
      ldr.queue.push_front(x);
    endfunction

    // After the drivers, before the model's step: the clear, the opening and the stall
    // watched for, the windows and the quality strobe of the clock taken, the table
    // status read in the opening clock.
    function void before_step(
        input longint clock, input bit in_taken, input stream_val_t in_val, input bit ld_taken,
        input load_xfer_t ld_val, input bit ready, input bit out_valid, input int out_i,
        input int out_q, input bit out_last, input int out_kind, input int out_index,
        input int out_exp, input bit out_mask, input bit q_valid, input int q_signal_o,
        input int q_noise_o, input int q_snr_o, input int q_bins_o);
      int m_valid, m_i, m_q, m_bin, m_last, m_kind, m_index, m_exp, m_mask;
      int m_in_ready, m_ld_ready, m_complete, m_count, m_busy;
      if (ld_taken && ld_val.clear) begin
        cleared = 1'b1;
        last_clear_clock = clock;
      end
      if (clear_at == clock) begin
        if (!(ld_taken && ld_val.clear)) err("the clear was not taken in its clock");
        clear_clock = clock;
        clear_at = -1;
        if (stall_check_due) begin
          stall_check_due = 1'b0;
          stall_check = 1'b1;
        end
      end
      if (in_taken) begin
        if (arm && in_val.bin == 0 && in_val.kind == arm_kind && in_val.index == arm_index) begin
          arm = 1'b0;
          open_at = clock + 1;
          open_clock = open_at;
          if (clear_offset >= 0) clear_at = open_at + clear_offset;
        end
        // out_ready low from the clock reference 1's bin 510 is taken: bin 511 enters the
        // input skid entry while bin 510 waits in S0; the clear in the next clock
        if (stall_arm && in_val.kind == 1'b0 && in_val.index != 0) begin
          if (in_val.bin == N - 3) begin
            cons.stall_left = stall_clks;
            stall_from = clock + 1;
          end
          if (in_val.bin == N - 1) begin
            if (clock != stall_from + 1)
              err("reference 1's last bin not taken in the stall's second clock");
            stall_arm = 1'b0;
            clear_at = clock + 1;
            stall_check_due = 1'b1;
          end
        end
      end
      if (out_valid && ready && out_kind == CEM_KIND_EST)
        take(0, out_i, out_q, out_last, out_index, out_exp, out_mask);
      cem_blk_out(m_valid, m_i, m_q, m_bin, m_last, m_kind, m_index, m_exp, m_mask);
      if (m_valid != 0 && ready && m_kind == CEM_KIND_EST)
        take(1, m_i, m_q, m_last != 0, m_index, m_exp, m_mask != 0);
      if (q_valid) begin
        if (!q_due) err("a quality strobe with no two-copy estimate due");
        else begin
          if (q_signal_o != q_sig || q_noise_o != q_noise || q_snr_o != q_snr || q_bins_o != q_bins)
            err($sformatf(
                "quality signal %0d noise %0d snr %0d bins %0d; from the table after the opening %0d %0d %0d %0d",
                q_signal_o,
                q_noise_o,
                q_snr_o,
                q_bins_o,
                q_sig,
                q_noise,
                q_snr,
                q_bins
                ));
          q_got = q_bins_o;
          q_due = 1'b0;
        end
      end
      if (open_at == clock) begin
        cem_blk_ctl(m_in_ready, m_ld_ready, m_complete, m_count, m_busy);
        open_complete = m_complete;
        open_fmin = cem_blk_fmin();
        if (cem_blk_est_pass() != 0) err("an estimate pass running before the opening");
        // the status against the loads and clears sent: a clear before this clock leaves
        // an empty table, else the full table is standing
        begin
          bit prior = cleared && last_clear_clock < clock;
          if (open_complete != (prior ? 0 : 1) || open_fmin != (prior ? FMIN_CLEARED : tbl_fmin))
            err($sformatf(
                "the table status in the opening clock: complete %0d fmin %0d; from the loads and clears sent %0d %0d",
                open_complete,
                open_fmin,
                prior ? 0 : 1,
                prior ? FMIN_CLEARED : tbl_fmin
                ));
        end
      end
    endfunction

    // After the model's step: the snapshot of the opening clock, the stall's hold.
    function void after_step(input longint clock);
      if (open_at == clock) begin
        if (cem_blk_est_pass() == 0) err("no estimate opened in the clock after its bin 0");
        expect_window();
        open_at = -1;
      end
      if (stall_check) begin
        stall_check = 1'b0;
        if (cem_blk_est_pass() == 0) err("the estimate's last bin was issued before the clear");
        else if (cons.stall_left == 0) err("the consumer stall ended before the clear");
        else stall_held = 1'b1;
      end
    endfunction

    // The expected window from the table standing after the opening clock: bins at or
    // above the pointer of a running sweep read as unloaded; the status of the opening
    // clock; the entries checked against the loads and clears sent.
    function void expect_window();
      int ec;
      int sh0 = 0;
      int sh1 = 0;
      longint sx = 0;
      longint sn = 0;
      int n = 0;
      int bad_entries = 0;
      int first_bad = -1;
      cem_blk_sweep(sweeping, sweep_ptr);
      if (sweeping != 0 && !cleared) err("the table swept after the opening with no clear taken");
      case (op)
        OP_EST2: begin
          ec  = e0 > e1 ? e0 : e1;
          sh0 = ec - e0;
          sh1 = ec - e1;
        end
        OP_EST1: ec = e1;
        default: ec = e0;
      endcase
      exp_index  = (op == OP_EST2 ? 2 : 1) | (open_complete != 0 ? 0 : 4);
      exp_exp    = ec + 1 - open_fmin;
      exp_active = 0;
      for (int k = 0; k < N; k++) begin
        int word = cem_blk_entry(k);
        bit unswept = sweeping != 0 && k >= sweep_ptr;
        int want;
        int qi;
        int qq;
        int f;
        int x0a_i;
        int x0a_q;
        int x1a_i;
        int x1a_q;
        int h_i;
        int h_q;
        if (cleared && !unswept) want = cem_ent_pack(0, 0, ENT_UNLOADED_F);
        else if (tbl_a[k] == 0 && tbl_b[k] == 0) want = cem_ent_pack(0, 0, 0);
        else want = cem_recip(tbl_a[k], tbl_b[k], qi, qq, f);
        if (word != want) begin
          bad_entries++;
          if (first_bad < 0) first_bad = k;
        end
        case (op)
          OP_EST2: begin
            x0a_i = cem_nrm(x0_i[k], sh0);
            x0a_q = cem_nrm(x0_q[k], sh0);
            x1a_i = cem_nrm(x1_i[k], sh1);
            x1a_q = cem_nrm(x1_q[k], sh1);
          end
          OP_EST1: begin
            x0a_i = x1_i[k];
            x0a_q = x1_q[k];
            x1a_i = x1_i[k];
            x1a_q = x1_q[k];
          end
          default: begin
            x0a_i = x0_i[k];
            x0a_q = x0_q[k];
            x1a_i = x0_i[k];
            x1a_q = x0_q[k];
          end
        endcase
        exp_mask[k] = cem_ent_code(word) != CEM_ENT_ACTIVE || unswept;
        h_i = 0;
        h_q = 0;
        if (!exp_mask[k]) begin
          cem_ent_unpack(word, qi, qq, f);
          cem_hest(x0a_i + x1a_i, x0a_q + x1a_q, qi, qq, f - open_fmin, h_i, h_q);
          exp_active++;
          if (op == OP_EST2) begin
            sx += longint'(x1a_i) * x0a_i + longint'(x1a_q) * x0a_q;
            sn += longint'(x1a_i - x0a_i) * (x1a_i - x0a_i) +
                longint'(x1a_q - x0a_q) * (x1a_q - x0a_q);
            n++;
          end
        end
        exp_i[k] = h_i;
        exp_q[k] = h_q;
      end
      if (bad_entries > 0)
        err($sformatf(
            "the table after the opening: %0d entries differ from the loads and clears sent (first bin %0d)",
            bad_entries,
            first_bad
            ));
      exp_valid = 1'b1;
      if (op == OP_EST2) begin
        cem_qual_levels(sx, sn, n, ec, h, q_sig, q_noise, q_snr);
        q_bins = n;
        q_due  = 1'b1;
      end
    endfunction

    // One estimate value taken (0 from the block, 1 from the model); at the window's end
    // the window against the expected one.
    function void take(input int who, input int value_i, input int value_q, input bit last,
                       input int index, input int exponent, input bit mask);
      string name = who == 0 ? "block" : "model";
      int n = cap_n[who];
      if (n == 0) begin
        cap_index[who] = index;
        cap_exp[who]   = exponent;
      end
      if (n < N) begin
        cap_i[who][n] = value_i;
        cap_q[who][n] = value_q;
        cap_mask[who][n] = mask;
      end
      cap_n[who] = n + 1;
      if (!last && n + 1 < N) return;
      cap_n[who] = 0;
      windows[who]++;
      active[who] = 0;
      if (!exp_valid) begin
        err($sformatf("%s: an estimate window with none expected", name));
        return;
      end
      if (n + 1 != N) err($sformatf("%s: an estimate window of %0d values", name, n + 1));
      if (cap_index[who] != exp_index || cap_exp[who] != exp_exp)
        err($sformatf(
            "%s: estimate window index %0h exponent %0d; from the table after the opening %0h %0d",
            name,
            cap_index[who],
            cap_exp[who],
            exp_index,
            exp_exp
            ));
      begin
        int bad = 0;
        int first = -1;
        for (int k = 0; k < N; k++) begin
          if (!cap_mask[who][k]) active[who]++;
          if (cap_i[who][k] != exp_i[k] || cap_q[who][k] != exp_q[k] ||
              cap_mask[who][k] != exp_mask[k]) begin
            bad++;
            if (first < 0) first = k;
          end
        end
        if (bad > 0)
          err($sformatf(
              "%s: %0d estimate bins differ from the table after the opening (first bin %0d: (%0d, %0d) mask %0d; expected (%0d, %0d) mask %0d)",
              name,
              bad,
              first,
              cap_i[who][first],
              cap_q[who][first],
              cap_mask[who][first],
              exp_i[first],
              exp_q[first],
              exp_mask[first]
              ));
      end
    endfunction

    // The end of a case: one estimate window from the block and one from the model, the
    // quality strobe of a two-copy estimate seen, the rule's figure; one line of figures.
    function void finish(input string name, input string label);
      string clear_txt;
      string q_txt;
      if (arm || open_clock < 0) err($sformatf("%s: the estimate never opened", label));
      if (clear_at >= 0) err($sformatf("%s: the clear was never taken", label));
      if (windows[0] != 1 || windows[1] != 1)
        err($sformatf(
            "%s: %0d estimate windows from the block, %0d from the model, 1 due",
            label,
            windows[0],
            windows[1]
            ));
      if (q_due) err($sformatf("%s: no quality strobe", label));
      if (expect_bins == EXPECT_UNTOUCHED && exp_active != nonzero)
        err($sformatf(
            "%s: %0d unmasked bins from the table after the opening, %0d loaded",
            label,
            exp_active,
            nonzero
            ));
      if (expect_bins == EXPECT_ALL_MASKED && exp_active != 0)
        err($sformatf(
            "%s: %0d unmasked bins from the table after the opening, none due", label, exp_active));
      if (clear_clock >= open_clock)
        clear_txt = $sformatf("clear %0d clocks after the opening", clear_clock - open_clock);
      else if (clear_clock >= 0)
        clear_txt = $sformatf("clear %0d clocks before the opening", open_clock - clear_clock);
      else clear_txt = "no clear from the opening on";
      if (op == OP_EST2) q_txt = $sformatf("q_bins_o %0d (expected %0d)", q_got, q_bins);
      else q_txt = "q_bins_o not updated (one copy, no quality)";
      $display(
          "ce_top_clear %s: %s: %s; sweep after the opening %0d, pointer %0d; unmasked bins %0d (block), %0d (model), %0d expected; %s",
          name, label, clear_txt, sweeping, sweep_ptr, active[0], active[1], exp_active, q_txt);
    endfunction
  endclass

  // ---------------------------------------------------------------- frame offset
  // The SNR estimate's correction by the frame's offset (chan_est specification,
  // "Bit-true arithmetic", the framer's share of D), from its definitions: h of an
  // offset, SN_c, and the quality sums of two copies.
  localparam int OFS_FRACS = 128;  // f = cfo mod 128, the step fraction between the copies
  localparam int OFS_PRE_SHIFT = 14;  // t = SX >> 14
  localparam int OFS_POST_SHIFT = 13;  // SN_c = SN - ((t h) >> 13)
  localparam real OFS_SX_PER_H = 1.0 / 134217728.0;  // the share of SX per unit of h, 2^-27
  localparam int CFO_MIN = -(1 << 19);  // cfo_i, 20 bits signed
  localparam int CFO_MAX = (1 << 19) - 1;
  localparam int OFS_SPACING = 1 << 16;  // one subcarrier spacing in cfo units
  localparam int OFS_NEAR_LIM = 352;  // |m| below it: h from the table HW
  localparam int OFS_NEAR_SHIFT = 2;  // one entry of HW per four m

  // m = cfo mod 2^16 in -32768 .. 32767: the offset's fraction of a spacing.
  function automatic int ofs_m(input int cfo);
    int m = cfo & (OFS_SPACING - 1);
    return m >= OFS_SPACING / 2 ? m - OFS_SPACING : m;
  endfunction

  function automatic bit ofs_near(input int cfo);
    int m = ofs_m(cfo);
    return (m < 0 ? -m : m) < OFS_NEAR_LIM;
  endfunction

  // f (128 - f), the share where the phase sweeps the steps evenly.
  function automatic int ofs_h_far(input int cfo);
    int frac = cfo & (OFS_FRACS - 1);
    return frac * (OFS_FRACS - frac);
  endfunction

  // h of a pulse's offset: HW[|m| >> 2] near a whole spacing, else f (128 - f); 0 when
  // the offset is not valid.
  function automatic int ofs_h(input int cfo, input bit cfo_valid);
    int m = ofs_m(cfo);
    if (!cfo_valid) return 0;
    if (m < 0) m = -m;
    if (m < OFS_NEAR_LIM) return cem_hw_near(m >> OFS_NEAR_SHIFT);  // the model's HW
    return ofs_h_far(cfo);
  endfunction

  // SN_c = max(0, SN - (((SX >> 14) h) >> 13)) for SX > 0, else SN.
  function automatic longint ofs_sn_corr(input longint sx, input longint sn, input int h);
    longint corr;
    if (sx <= 0) return sn;
    corr = ((sx >>> OFS_PRE_SHIFT) * longint'(h)) >>> OFS_POST_SHIFT;
    return sn > corr ? sn - corr : 64'sd0;
  endfunction

  // The alignment nrm(u, s) = (u + 2^(s-1)) >>> s, nrm(u, 0) = u.
  function automatic int ofs_nrm(input int u, input int s);
    if (s <= 0) return u;
    return (u + (1 << (s - 1))) >>> s;
  endfunction

  // One frame of the offset test: copy 1 is copy 0, aligned, plus a perturbation whose SN
  // is a chosen fraction of SX, small enough for the correction to move the converter's
  // result; the table's unused bins carry unrelated values (they are masked). The case
  // says which h it means (want_h) and which h a likely misreading would give (decoy_h).
  class ofs_frame;
    string label;
    int group;
    int want_h = -1;  // -1: the case means none (a window that never estimates)
    int decoy_h = -1;  // -1: none
    real ratio;  // SN / SX aimed at
    int e0;
    int e1;
    int x0_i[N];
    int x0_q[N];
    int x1_i[N];
    int x1_q[N];

    // The copies for a table, an SN / SX target, copy 0's exponent and copy 1's exponent
    // above it by shift (copy 1 then has copy 0's alignment built in).
    function void make(input int ta[N], input int tb[N], input real target, input int exp0,
                       input int shift);
      real base_re[N];
      real base_im[N];
      real peak = real'(cem_rng_range(6000, STORE_MAX - 2000));
      real power = 0.0;
      real sigma = 0.0;
      int active = 0;
      int a0_i[N];
      int a0_q[N];
      ratio = target;
      e0 = exp0;
      e1 = exp0 + shift;
      gen_base(ta, tb, peak, base_re, base_im);
      for (int k = 0; k < N; k++) begin
        x0_i[k] = clip_store(int'($floor(base_re[k] + 0.02 * peak * cem_rng_gauss() + 0.5)));
        x0_q[k] = clip_store(int'($floor(base_im[k] + 0.02 * peak * cem_rng_gauss() + 0.5)));
        a0_i[k] = ofs_nrm(x0_i[k], shift);
        a0_q[k] = ofs_nrm(x0_q[k], shift);
        if (ta[k] != 0 || tb[k] != 0) begin
          power += real'(a0_i[k]) * real'(a0_i[k]) + real'(a0_q[k]) * real'(a0_q[k]);
          active++;
        end
      end
      if (active > 0) sigma = $sqrt(target * power / (2.0 * real'(active)));
      for (int k = 0; k < N; k++) begin
        if (ta[k] != 0 || tb[k] != 0) begin
          x1_i[k] = clip_store(a0_i[k] + int'($floor(sigma * cem_rng_gauss() + 0.5)));
          x1_q[k] = clip_store(a0_q[k] + int'($floor(sigma * cem_rng_gauss() + 0.5)));
        end else begin
          x1_i[k] = cem_rng_range(-STORE_MAX, STORE_MAX);
          x1_q[k] = cem_rng_range(-STORE_MAX, STORE_MAX);
        end
      end
    endfunction
  endclass

  // A two-copy estimate opened: the frames of its copies and the h the bench read for it.
  class ofs_est;
    ofs_frame f0;
    ofs_frame f1;
    int h;
    longint open_clock;
  endclass

  // The quality sums of a two-copy estimate of copy 0 of f0 and copy 1 of f1 (the same
  // frame unless its reference 0 was replaced) over the table's non-zero bins, with the
  // common exponent and the alignment.
  function automatic void ofs_sums(input ofs_frame f0, input ofs_frame f1, input int ta[N],
                                   input int tb[N], output longint sx, output longint sn,
                                   output int n, output int ec);
    sx = 0;
    sn = 0;
    n  = 0;
    ec = f0.e0 > f1.e1 ? f0.e0 : f1.e1;
    for (int k = 0; k < N; k++) begin
      if (ta[k] != 0 || tb[k] != 0) begin
        int a0_i = ofs_nrm(f0.x0_i[k], ec - f0.e0);
        int a0_q = ofs_nrm(f0.x0_q[k], ec - f0.e0);
        int a1_i = ofs_nrm(f1.x1_i[k], ec - f1.e1);
        int a1_q = ofs_nrm(f1.x1_q[k], ec - f1.e1);
        sx += longint'(a1_i) * a0_i + longint'(a1_q) * a0_q;
        sn += longint'(a1_i - a0_i) * (a1_i - a0_i) + longint'(a1_q - a0_q) * (a1_q - a0_q);
        n++;
      end
    end
  endfunction

endpackage

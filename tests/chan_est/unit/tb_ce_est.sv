// Unit bench of ce_est and ce_qual with ce_ram, wired as in the top level (chan_est specification,
// "Schedule", "Bit-true arithmetic"); the bench plays the sequencer, the loader and ce_ofs's frame h.
// Every S6 value in every clock; the quality Q_LAT clocks after the last sum, with the frame h taken
// as the first bin enters the sums (frame h changed around that clock and in the quality sequence);
// the loader's squares and their grants. Random adv, long stalls, nearly equal copies, reset.

module tb_ce_est
  import cem_dpi_pkg::*;
;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;
  localparam int N = 512;
  localparam int STAGES = 6;
  localparam int SNR_NO_NOISE = 4095;  // q_snr_o where SN_c is 0
  // the correction's shifts, t = SX >> 14 and (t h) >> 13 (chan_est specification, "Units
  // and ports", Package constants)
  localparam int CORR_PRE_SHIFT = 14;
  localparam int CORR_POST_SHIFT = 13;
  // the near-whole-spacing table's size and its largest entry (chan_est specification,
  // "Bit-true arithmetic", the framer's share of D)
  localparam int HW_NEAR_N = 88;
  localparam int HW_NEAR_TOP = 6274;
  localparam int H_SWEEP_TOP = 4096;  // the largest f (128 - f)

  // ---------------------------------------------------------------- harness
  logic                                      clk;
  logic                                      rst_n;
  logic                                      adv;
  ce_pkg::ce_item_t                          item;
  ce_pkg::ce_ram_req_t                       req;
  ce_pkg::ce_ram_rsp_t                       rsp;
  logic                                      s3_est2;
  logic                                      s3_active;
  logic                                      s3_first;
  logic                                      s3_last;
  logic                [   ce_pkg::EC_W-1:0] s3_ec;
  logic signed         [   ce_pkg::CO_W-1:0] s3_d_re;
  logic signed         [   ce_pkg::CO_W-1:0] s3_d_im;
  ce_pkg::ce_cplx_t                          s3_x0a;
  ce_pkg::ce_cplx_t                          s3_x1a;
  ce_pkg::ce_out_t                           est_out;
  logic                                      est_busy;
  ce_pkg::ce_sq_req_t                        sq_req;
  logic                                      sq_gnt;
  ce_pkg::ce_sq_rsp_t                        sq_rsp;
  logic                                      q_valid;
  logic signed         [  ce_pkg::LVL_W-1:0] q_signal;
  logic signed         [  ce_pkg::LVL_W-1:0] q_noise;
  logic signed         [  ce_pkg::LVL_W-1:0] q_snr;
  logic                [ ce_pkg::NBIN_W-1:0] q_bins;
  logic                [ce_pkg::OFS_H_W-1:0] frame_h;

  ce_ram u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(req),
      .adv_i(adv),
      .rsp_o(rsp)
  );

  ce_est u_est (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv_i      (adv),
      .item_i     (item),
      .rsp_i      (rsp),
      .s3_est2_o  (s3_est2),
      .s3_active_o(s3_active),
      .s3_first_o (s3_first),
      .s3_last_o  (s3_last),
      .s3_ec_o    (s3_ec),
      .s3_d_re_o  (s3_d_re),
      .s3_d_im_o  (s3_d_im),
      .s3_x0a_o   (s3_x0a),
      .s3_x1a_o   (s3_x1a),
      .out_o      (est_out),
      .busy_o     (est_busy)
  );

  ce_qual u_qual (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv_i      (adv),
      .s3_est2_i  (s3_est2),
      .s3_active_i(s3_active),
      .s3_first_i (s3_first),
      .s3_last_i  (s3_last),
      .s3_ec_i    (s3_ec),
      .s3_d_re_i  (s3_d_re),
      .s3_d_im_i  (s3_d_im),
      .s3_x0a_i   (s3_x0a),
      .s3_x1a_i   (s3_x1a),
      .sq_req_i   (sq_req),
      .sq_gnt_o   (sq_gnt),
      .sq_rsp_o   (sq_rsp),
      .frame_h_i  (frame_h),
      .q_valid_o  (q_valid),
      .q_signal_o (q_signal),
      .q_noise_o  (q_noise),
      .q_snr_o    (q_snr),
      .q_bins_o   (q_bins)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------- bench state
  typedef struct {
    bit valid;
    bit est2;
    bit first;  // a two-copy estimate's bin 0: the sums restart and take the frame h
    bit last;
    ce_pkg::ce_out_t out;  // the output value due (valid 0: none)
  } stage_t;

  int n_errors = 0;
  longint clock_count = 0;
  longint n_values = 0;
  int n_quality = 0;
  int n_squares = 0;
  // the RAM as the bench wrote it
  int unsigned tbl_mem[N];
  int unsigned copy_mem[N];
  int min_f = 15;
  // S1 .. S6 as expected (index 1 .. 6)
  stage_t pipe[STAGES+1];
  // stream program: items to issue
  ce_pkg::ce_item_t items[$];
  // quality sums
  longint sum_sx = 0;
  longint sum_sn = 0;
  int sum_n = 0;
  int q_due_in = -1;  // clocks until q_valid is due
  int q_sig, q_noise_due, q_snr_due, q_bins_due;
  int q_hold_sig = 0, q_hold_noise = 0, q_hold_snr = 0, q_hold_bins = 0;
  // the loader's squares
  bit sq_pending = 1'b0;
  int sq_a, sq_b;
  int sq_state = 0;  // 0 none, 1 granted (operands in S4), 3 products in S5 now
  bit stall_adv = 1'b0;
  int adv_low_pct = 15;
  // ce_ofs's frame h as the bench drives it: in clocks c, c-1, c-2
  int h_now = 0;
  int h_prev = 0;
  int h_prev2 = 0;
  // the estimate h due (taken in the clock the first bin enters the sums), and the frame
  // h of the clocks just before and after that one, which a wrong capture would take
  int est_h = 0;
  int est_h_before = 0;
  int est_h_after = 0;
  bit want_h_after = 1'b0;
  int h_busy_clocks = 0;  // clocks left in which the frame h changes every clock
  int n_h_changes = 0;
  // quality results the correction changed, and those that a capture one clock early
  // or late would change
  int n_corr_visible = 0;
  int n_corr_above_sweep = 0;  // of those, with h above every f (128 - f)
  int n_capture_early = 0;
  int n_capture_late = 0;
  int n_clamped = 0;
  // the latest reference window 0 as pushed, for copies nearly equal to it
  int store_i[N];
  int store_q[N];
  int store_lim = 0;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  function automatic int sext16(input int unsigned v);
    int x = int'(v & 32'hFFFF);
    return x >= 32768 ? x - 65536 : x;
  endfunction

  // The expected output of an item whose RAM access executes now (stage S1), and its
  // quality terms.
  function automatic stage_t evaluate(input ce_pkg::ce_item_t it);
    stage_t st;
    int qi = 0, qq = 0, f = 0, s = 0;
    int x0_i, x0_q, x1_i, x1_q, x0a_i, x0a_q, x1a_i, x1a_q, co_i, co_q, d_i, d_q, h_i, h_q;
    bit mask;
    st.valid = it.valid;
    st.est2  = it.valid && it.op == ce_pkg::CE_OP_EST2;
    st.first = st.est2 && it.bin == 0;
    st.last  = it.last;
    st.out   = '0;
    if (!it.valid || it.op == ce_pkg::CE_OP_STORE || it.op == ce_pkg::CE_OP_NONE) return st;
    st.out.valid = 1'b1;
    st.out.bin   = it.bin;
    st.out.last  = it.last;
    st.out.meta  = it.meta;
    if (it.op == ce_pkg::CE_OP_PASS) begin
      st.out.x = it.x;
      st.out.mask = 1'b0;
      return st;
    end
    mask = cem_ent_code(int'(tbl_mem[it.bin])) != CEM_ENT_ACTIVE || it.unswept;
    if (!mask) begin
      cem_ent_unpack(int'(tbl_mem[it.bin]), qi, qq, f);
      s = f - int'(it.fmin);
    end
    x0_i = sext16(copy_mem[it.bin]);
    x0_q = sext16(copy_mem[it.bin] >> 16);
    x1_i = int'(it.x.i);
    x1_q = int'(it.x.q);
    case (it.op)
      ce_pkg::CE_OP_EST2: begin
        x0a_i = cem_nrm(x0_i, int'(it.sh0));
        x0a_q = cem_nrm(x0_q, int'(it.sh0));
        x1a_i = cem_nrm(x1_i, int'(it.sh1));
        x1a_q = cem_nrm(x1_q, int'(it.sh1));
      end
      ce_pkg::CE_OP_EST1: begin
        x0a_i = x1_i;
        x0a_q = x1_q;
        x1a_i = x1_i;
        x1a_q = x1_q;
      end
      default: begin
        x0a_i = x0_i;
        x0a_q = x0_q;
        x1a_i = x0_i;
        x1a_q = x0_q;
      end
    endcase
    co_i = x0a_i + x1a_i;
    co_q = x0a_q + x1a_q;
    d_i  = x1a_i - x0a_i;
    d_q  = x1a_q - x0a_q;
    cem_hest(co_i, co_q, qi, qq, s, h_i, h_q);
    st.out.x.i  = 16'(h_i);
    st.out.x.q  = 16'(h_q);
    st.out.mask = mask;
    if (st.est2) begin
      if (it.bin == 0) begin
        sum_sx = 0;
        sum_sn = 0;
        sum_n  = 0;
      end
      if (!mask) begin
        sum_sx += longint'(x1a_i) * x0a_i + longint'(x1a_q) * x0a_q;
        sum_sn += longint'(d_i) * d_i + longint'(d_q) * d_q;
        sum_n++;
      end
    end
    return st;
  endfunction

  // ---------------------------------------------------------------- program
  function automatic void write_table();
    for (int k = 0; k < N; k++) begin
      int qi, qq, f;
      int unsigned w;
      case (cem_rng_range(
          0, 9
      ))
        0: w = int'(cem_ent_pack(0, 0, 0));
        1: w = int'(cem_ent_pack(0, 0, 15));
        default: begin
          int e = cem_rng_range(0, 15);
          int a = cem_rng_range(-(1 << e), (1 << e) - 1);
          int b = cem_rng_range(-(1 << e), (1 << e) - 1);
          if (a == 0 && b == 0) a = 1;
          w = cem_recip(a, b, qi, qq, f);
        end
      endcase
      tbl_mem[k] = w;
    end
    min_f = 15;
    for (int k = 0; k < N; k++)
    if (cem_ent_code(int'(tbl_mem[k])) == CEM_ENT_ACTIVE) begin
      int qi, qq, f;
      cem_ent_unpack(int'(tbl_mem[k]), qi, qq, f);
      if (f < min_f) min_f = f;
    end
  endfunction

  function automatic int draw_x(input int lim);
    return cem_rng_range(-lim, lim);
  endfunction

  // Copy 1 of a value x0 of copy 0 at exponent e0 - up (up: -1, 0, +1), plus noise,
  // inside the framer's bound.
  function automatic int near_copy(input int x0, input int up, input int noise_lim);
    int x = up > 0 ? 2 * x0 : (up < 0 ? (x0 + 1) >>> 1 : x0);
    x += draw_x(noise_lim >> (up < 0 ? 1 : 0));
    if (x > CEM_STORE_MAX) x = CEM_STORE_MAX;
    if (x < -CEM_STORE_MAX) x = -CEM_STORE_MAX;
    return x;
  endfunction

  // A new frame h, never the one standing, as ce_ofs forms it from an offset: 0, 4096
  // (f = 64), f (128 - f) for a random f, or an entry of the near-whole-spacing table
  // (the model's), its largest among them, so that M8 takes h above 4096.
  function automatic int draw_h(input int current);
    int h;
    do begin
      case (cem_rng_range(
          0, 5
      ))
        0: h = 0;
        1: h = 4096;
        2: h = cem_hw_near(cem_rng_range(0, HW_NEAR_N - 1));
        3: h = HW_NEAR_TOP;
        default: begin
          int f = cem_rng_range(0, 127);
          h = f * (128 - f);
        end
      endcase
    end while (h == current);
    return h;
  endfunction

  // The quality outputs due for the sums and an estimate h: the model's levels, with its
  // SN_c against the formula of "Bit-true arithmetic" written out here.
  function automatic void levels(input longint sx, input longint sn, input int nb, input int ec,
                                 input int h, output int sg, output int no, output int sr);
    longint snc = sn;
    longint model_snc = cem_sn_corr(sx, sn, h);
    if (sx > 0) begin
      snc = sn - (((sx >>> CORR_PRE_SHIFT) * longint'(h)) >>> CORR_POST_SHIFT);
      if (snc < 0) snc = 0;
    end
    if (model_snc != snc)
      fail(
          $sformatf(
          "model SN_c %0d, the formula gives %0d (SX %0d, SN %0d, h %0d)", model_snc, snc, sx, sn, h
          ));
    cem_qual_levels(sx, sn, nb, ec, h, sg, no, sr);
  endfunction

  // A window of items of one operation. near: a reference window 0 of large values, or a
  // two-copy estimate whose copy 1 is the latest reference window 0 pushed, at an
  // exponent one apart or the same, plus a little noise (SX far above SN: the
  // correction shows in the results, and SN_c may clamp at 0).
  function automatic void push_window(input ce_pkg::ce_op_e op, input bit near = 1'b0);
    ce_pkg::ce_meta_t meta;
    int e0 = cem_rng_range(0, 18);
    int e1 = cem_rng_range(0, 3) == 0 ? cem_rng_range(0, 18) : e0 + cem_rng_range(-1, 1);
    int ec, lim, noise_lim;
    int fmin = cem_rng_range(0, min_f);
    bit sweeping = cem_rng_range(0, 7) == 0;
    int sweep_ptr = cem_rng_range(0, N - 1);
    if (near && op == ce_pkg::CE_OP_EST2) e1 = e0 + cem_rng_range(-1, 1);
    if (e1 < 0) e1 = 0;
    if (e1 > 18) e1 = 18;
    ec  = op == ce_pkg::CE_OP_EST2 ? (e0 > e1 ? e0 : e1) : e1;
    lim = cem_rng_range(0, 2) == 0 ? 23172 : (1 << cem_rng_range(0, 14));
    if (near && op == ce_pkg::CE_OP_STORE)
      lim = cem_rng_range(0, 1) == 0 ? CEM_STORE_MAX : (1 << cem_rng_range(8, 14));
    if (op == ce_pkg::CE_OP_STORE) store_lim = lim;
    // copy 1's noise against copy 0: none (SN = 0) or 2^-4 .. 2^-8 of copy 0's range
    noise_lim = cem_rng_range(0, 5) == 0 ? 0 : store_lim >> cem_rng_range(4, 8);
    meta.kind = op == ce_pkg::CE_OP_PASS ? ce_pkg::CE_KIND_PAY : ce_pkg::CE_KIND_EST;
    meta.index = 16'(cem_rng_u32());
    meta.exponent = op == ce_pkg::CE_OP_PASS ? 6'(e1) : 6'(ec + 1 - fmin);
    for (int k = 0; k < N; k++) begin
      ce_pkg::ce_item_t it;
      it = '0;
      it.valid = 1'b1;
      it.op = op;
      if (near && op == ce_pkg::CE_OP_EST2) begin
        it.x.i = 16'(near_copy(store_i[k], e0 - e1, noise_lim));
        it.x.q = 16'(near_copy(store_q[k], e0 - e1, noise_lim));
      end else begin
        it.x.i = 16'(draw_x(lim));
        it.x.q = 16'(draw_x(lim));
      end
      if (op == ce_pkg::CE_OP_STORE) begin
        store_i[k] = int'($signed(it.x.i));
        store_q[k] = int'($signed(it.x.q));
      end
      it.bin = 9'(k);
      it.last = k == N - 1;
      it.meta = meta;
      it.sh0 = op == ce_pkg::CE_OP_EST2 ? 5'(ec - e0) : '0;
      it.sh1 = op == ce_pkg::CE_OP_EST2 ? 5'(ec - e1) : '0;
      it.ec = 5'(ec);
      it.fmin = 4'(fmin);
      it.unswept = op != ce_pkg::CE_OP_PASS && op != ce_pkg::CE_OP_STORE && sweeping &&
          k >= sweep_ptr;
      items.push_back(it);
    end
  endfunction

  // ---------------------------------------------------------------- one clock
  // At the negative edge of clock c: first the expectation follows the edge that ended
  // clock c-1 (with that clock's adv and S1), then the outputs of clock c are compared,
  // then the inputs of clock c are driven (S1 changes only after a clock with adv high).
  bit adv_prev = 1'b0;
  bit gnt_prev = 1'b0;

  task automatic tick();
    bit adv_now;
    bit s3_has_est2;
    bit gnt_due;
    @(negedge clk);
    // ---- the edge that ended clock c-1
    if (sq_state == 1 && adv_prev) sq_state = 3;
    if (gnt_prev) sq_state = 1;
    if (adv_prev) begin
      // the first two-copy bin in S5 in an adv-high clock: the estimate h is the frame h
      // standing in that clock (chan_est specification, "Schedule", Frame offset)
      if (pipe[5].valid && pipe[5].first) begin
        est_h = h_prev;
        est_h_before = h_prev2;
        want_h_after = 1'b1;
      end
      // the last two-copy bin in S5 in an adv-high clock: the quality Q_LAT clocks later
      if (pipe[5].valid && pipe[5].est2 && pipe[5].last) begin
        int sg, no, sn;
        levels(sum_sx_fin, sum_sn_fin, sum_n_fin, ec_fin, est_h, sg, no, sn);
        q_sig = sg;
        q_noise_due = no;
        q_snr_due = sn;
        q_bins_due = sum_n_fin;
        q_due_in = CEM_Q_LAT - 1;
        note_correction(sg, no, sn);
        h_busy_clocks = CEM_Q_LAT + 2;
      end
      for (int k = STAGES; k >= 3; k--) pipe[k] = pipe[k-1];
      // S1's access executed in clock c-1
      pipe[2] = evaluate(item);
      if (item.valid && item.op == ce_pkg::CE_OP_EST2 && item.last) begin
        sum_sx_fin = sum_sx;
        sum_sn_fin = sum_sn;
        sum_n_fin = sum_n;
        ec_fin = int'(item.ec);
      end
      if (req.valid && req.write) begin
        if (req.half == ce_pkg::CE_HALF_TABLE) tbl_mem[req.addr] = req.wdata;
        else copy_mem[req.addr] = req.wdata;
      end
      n_values += item.valid;
    end
    // ---- the outputs of clock c
    if (est_out.valid !== pipe[STAGES].out.valid)
      fail($sformatf("out_o valid %b, due %b", est_out.valid, pipe[STAGES].out.valid));
    else if (pipe[STAGES].out.valid && est_out !== pipe[STAGES].out)
      fail($sformatf(
           "out_o bin %0d: (%0d, %0d) mask %b exp %0d, due bin %0d (%0d, %0d) mask %b exp %0d",
           int'(est_out.bin),
           int'(est_out.x.i),
           int'(est_out.x.q),
           est_out.mask,
           int'(est_out.meta.exponent),
           int'(pipe[STAGES].out.bin),
           int'(pipe[STAGES].out.x.i),
           int'(pipe[STAGES].out.x.q),
           pipe[STAGES].out.mask,
           int'(pipe[STAGES].out.meta.exponent)
           ));
    if (q_due_in == 0) begin
      if (q_valid !== 1'b1) fail("q_valid_o not Q_LAT clocks after the last sum");
      q_hold_sig   = q_sig;
      q_hold_noise = q_noise_due;
      q_hold_snr   = q_snr_due;
      q_hold_bins  = q_bins_due;
      n_quality++;
    end else if (q_valid !== 1'b0) fail("q_valid_o high when no quality is due");
    if (q_due_in <= 0 &&
        (int'(q_signal) != q_hold_sig || int'(q_noise) != q_hold_noise ||
         int'(q_snr) != q_hold_snr || int'(q_bins) != q_hold_bins))
      fail($sformatf(
           "quality %0d %0d %0d %0d, due %0d %0d %0d %0d",
           q_signal,
           q_noise,
           q_snr,
           q_bins,
           q_hold_sig,
           q_hold_noise,
           q_hold_snr,
           q_hold_bins
           ));
    if (q_due_in >= 0) q_due_in--;
    if (sq_state == 3) begin
      if (sq_rsp.valid !== 1'b1 || sq_rsp.a2 !== 32'(sq_a * sq_a) || sq_rsp.b2 !== 32'(sq_b * sq_b))
        fail($sformatf(
             "squares of (%0d, %0d): valid %b %0d %0d",
             sq_a,
             sq_b,
             sq_rsp.valid,
             sq_rsp.a2,
             sq_rsp.b2
             ));
      n_squares++;
      sq_state = 0;
    end
    // ---- the inputs of clock c
    if (adv_prev) begin
      // the S1 register loaded at the edge: the next item and its request
      item = '0;
      req  = '0;
      if (items.size() > 0 && cem_rng_range(0, 19) != 0) begin
        item = items.pop_front();
        if (item.op == ce_pkg::CE_OP_STORE) begin
          req.valid = 1'b1;
          req.write = 1'b1;
          req.half  = ce_pkg::CE_HALF_COPY;
          req.owner = ce_pkg::CE_OWNER_STREAM;
          req.addr  = item.bin;
          req.wdata = {item.x.q, item.x.i};
        end else if (item.op != ce_pkg::CE_OP_PASS) begin
          req.valid = 1'b1;
          req.owner = ce_pkg::CE_OWNER_STREAM;
          req.addr  = item.bin;
        end
      end
      if (!req.valid && cem_rng_range(0, 3) == 0) begin
        // a loader access in a free slot: a read, or a write of a table entry (zero,
        // unloaded, or active with f no smaller than the table's fmin)
        req.valid = 1'b1;
        req.owner = ce_pkg::CE_OWNER_LOADER;
        req.addr  = 9'(cem_rng_range(0, N - 1));
        if (cem_rng_range(0, 1) == 0) begin
          int qi, qq, f;
          int e = cem_rng_range(2 * min_f, 30) / 2;
          int a = cem_rng_range(1 << e, (2 << e) - 1);
          if (a > 32767) a = 32767;
          req.write = 1'b1;
          req.half  = ce_pkg::CE_HALF_TABLE;
          case (cem_rng_range(
              0, 3
          ))
            0: req.wdata = cem_ent_pack(0, 0, 0);
            1: req.wdata = cem_ent_pack(0, 0, 15);
            default: begin
              req.wdata = cem_recip(cem_rng_range(0, 1) ? a : -a, cem_rng_range(-a, a), qi, qq, f);
              if (f < min_f) req.wdata = cem_ent_pack(0, 0, 15);
            end
          endcase
        end
      end
    end
    if (stall_adv) adv_now = 1'b0;
    else adv_now = cem_rng_range(0, 99) >= adv_low_pct;
    adv = adv_now;
    s3_has_est2 = pipe[3].valid && pipe[3].est2;
    if (!sq_pending && sq_state == 0 && cem_rng_range(0, 19) == 0) begin
      sq_pending = 1'b1;
      sq_a = cem_rng_range(-32768, 32767);
      sq_b = cem_rng_range(-32768, 32767);
    end
    sq_req.valid = sq_pending;
    sq_req.a = 16'(sq_a);
    sq_req.b = 16'(sq_b);
    gnt_due = sq_pending && adv_now && !s3_has_est2;
    // ce_ofs's frame h: a new value in every clock while a two-copy estimate's first bin
    // is in S3 .. S6 and through the quality sequence, so that a capture in any other
    // clock or a late read of the frame h takes another h; now and then elsewhere
    if (first_near_s5() || h_busy_clocks > 0 || cem_rng_range(0, 63) == 0) begin
      h_now = draw_h(h_now);
      n_h_changes++;
    end
    frame_h = ce_pkg::OFS_H_W'(h_now);
    if (want_h_after) begin
      est_h_after  = h_now;
      want_h_after = 1'b0;
    end
    if (h_busy_clocks > 0) h_busy_clocks--;
    #1;
    if (sq_pending && sq_gnt !== gnt_due)
      fail($sformatf(
           "sq_gnt_o %b, due %b (adv %b, S3 estimate %b)", sq_gnt, gnt_due, adv_now, s3_has_est2));
    if (gnt_due) sq_pending = 1'b0;
    adv_prev = adv_now;
    gnt_prev = gnt_due;
    h_prev2  = h_prev;
    h_prev   = h_now;
    clock_count++;
  endtask

  function automatic bit first_near_s5();
    for (int k = 3; k <= STAGES; k++) if (pipe[k].valid && pipe[k].first) return 1'b1;
    return 1'b0;
  endfunction

  // A quality result due: does the correction change it, and would the frame h of the
  // clock before or after the capture change it?
  function automatic void note_correction(input int sg, input int no, input int sn);
    int sg0, no0, sn0, sg_e, no_e, sn_e, sg_l, no_l, sn_l;
    levels(sum_sx_fin, sum_sn_fin, sum_n_fin, ec_fin, 0, sg0, no0, sn0);
    levels(sum_sx_fin, sum_sn_fin, sum_n_fin, ec_fin, est_h_before, sg_e, no_e, sn_e);
    levels(sum_sx_fin, sum_sn_fin, sum_n_fin, ec_fin, est_h_after, sg_l, no_l, sn_l);
    if (no != no0 || sn != sn0) begin
      n_corr_visible++;
      if (est_h > H_SWEEP_TOP) n_corr_above_sweep++;
      if (sn == SNR_NO_NOISE && sum_sn_fin > 0) n_clamped++;
      $display(
          "ce_unit_est: quality with h %0d: SX %0d, SN %0d, n %0d: noise %0d, SNR %0d (h 0: %0d, %0d)",
          est_h, sum_sx_fin, sum_sn_fin, sum_n_fin, no, sn, no0, sn0);
    end
    if (no != no_e || sn != sn_e) n_capture_early++;
    if (no != no_l || sn != sn_l) n_capture_late++;
  endfunction

  longint sum_sx_fin = 0;
  longint sum_sn_fin = 0;
  int sum_n_fin = 0;
  int ec_fin = 0;

  // The RAM contents through the port: every table entry and copy value written.
  task automatic load_ram();
    for (int k = 0; k < N; k++) copy_mem[k] = cem_rng_u32();
    write_table();
    for (int k = 0; k < 2 * N; k++) begin
      @(negedge clk);
      adv = 1'b1;
      item = '0;
      req = '0;
      req.valid = 1'b1;
      req.write = 1'b1;
      req.owner = ce_pkg::CE_OWNER_LOADER;
      req.half = k < N ? ce_pkg::CE_HALF_TABLE : ce_pkg::CE_HALF_COPY;
      req.addr = 9'(k % N);
      req.wdata = k < N ? tbl_mem[k] : copy_mem[k-N];
      clock_count++;
    end
    @(negedge clk);
    req = '0;
    adv_prev = 1'b0;  // nothing in S1: the loop's writes are not stream items
    clock_count++;
  endtask

  task automatic drain();
    int waited = 0;
    while ((items.size() > 0 || q_due_in >= 0 || sq_state != 0 || pipe_busy()) && waited < 100000) begin
      tick();
      waited++;
    end
    repeat (STAGES + 2) tick();
  endtask

  function automatic bit pipe_busy();
    for (int k = 2; k <= STAGES; k++) if (pipe[k].valid) return 1'b1;
    return item.valid;
  endfunction

  initial run();

  task automatic run();
    rst_n = 1'b0;
    adv = 1'b1;
    item = '0;
    req = '0;
    sq_req = '0;
    frame_h = '0;
    for (int k = 0; k <= STAGES; k++) pipe[k] = '{default: 0, out: '0};
    begin
      string names[$];
      ce_tb_pkg::read_cases("ce_unit_est", names);
      cem_rng_seed(cem_seed(names[0]));
    end
    begin
      int top = 0;
      for (int k = 0; k < HW_NEAR_N; k++) if (cem_hw_near(k) > top) top = cem_hw_near(k);
      if (top != HW_NEAR_TOP)
        fail($sformatf(
             "the model's table peaks at %0d, the specification's at %0d", top, HW_NEAR_TOP));
      // The package's copy of the table, which ce_ofs reads, entry by entry against the
      // model's: ce_top_offset reaches only some entries through the whole block.
      if (ce_pkg::OFS_NEAR_N != HW_NEAR_N || ce_pkg::OFS_NEAR_LIM != HW_NEAR_N * 4)
        fail($sformatf(
             "the package's table has %0d entries below %0d",
             ce_pkg::OFS_NEAR_N,
             ce_pkg::OFS_NEAR_LIM
             ));
      for (int k = 0; k < HW_NEAR_N; k++)
      if (int'(ce_pkg::HW_NEAR[k]) != cem_hw_near(k))
        fail($sformatf(
             "the package's HW[%0d] is %0d, the model's %0d", k, ce_pkg::HW_NEAR[k], cem_hw_near(k)
             ));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int round = 0; round < 12; round++) begin
      load_ram();
      adv_low_pct = round % 4 == 0 ? 0 : 5 * (round % 4);
      // a frame's order: copy 0 stored, the two-copy estimate, payloads; then single-copy
      // estimates and replays
      push_window(ce_pkg::CE_OP_STORE);
      push_window(ce_pkg::CE_OP_EST2);
      push_window(ce_pkg::CE_OP_PASS);
      push_window(ce_pkg::CE_OP_EST1);
      push_window(ce_pkg::CE_OP_EST1R);
      push_window(ce_pkg::CE_OP_STORE);
      push_window(ce_pkg::CE_OP_EST2);
      push_window(ce_pkg::CE_OP_PASS);
      // copies nearly equal, where the correction shows
      push_window(ce_pkg::CE_OP_STORE, 1'b1);
      push_window(ce_pkg::CE_OP_EST2, 1'b1);
      drain();
      // a long stall of adv in the middle of a two-copy estimate
      if (round % 3 == 2) begin
        push_window(ce_pkg::CE_OP_STORE);
        push_window(ce_pkg::CE_OP_EST2);
        repeat (700) tick();
        stall_adv = 1'b1;
        repeat (cem_rng_range(1, 300)) tick();
        stall_adv = 1'b0;
        drain();
        // a stall while an estimate's first bin reaches S5 (the frame h changes in every
        // stalled clock; only the clock with adv high takes it)
        push_window(ce_pkg::CE_OP_STORE, 1'b1);
        push_window(ce_pkg::CE_OP_EST2, 1'b1);
        begin
          int waited = 0;
          while (!(pipe[4].valid && pipe[4].first) && waited < 10000) begin
            tick();
            waited++;
          end
          if (waited >= 10000) fail("the estimate's first bin never reached S4");
        end
        stall_adv = 1'b1;
        repeat (cem_rng_range(1, 20)) tick();
        stall_adv = 1'b0;
        drain();
      end
    end
    // reset in operation, then a frame from an empty pipeline
    push_window(ce_pkg::CE_OP_PASS);
    repeat (100) tick();
    @(negedge clk);
    rst_n = 1'b0;
    items = {};
    item = '0;
    req = '0;
    sq_req = '0;
    sq_pending = 1'b0;
    sq_state = 0;
    q_due_in = -1;
    for (int k = 0; k <= STAGES; k++) pipe[k] = '{default: 0, out: '0};
    adv_prev = 1'b0;
    gnt_prev = 1'b0;
    q_hold_sig = 0;
    q_hold_noise = 0;
    q_hold_snr = 0;
    q_hold_bins = 0;
    est_h = 0;
    want_h_after = 1'b0;
    h_busy_clocks = 0;
    @(negedge clk);
    rst_n = 1'b1;
    load_ram();
    push_window(ce_pkg::CE_OP_STORE);
    push_window(ce_pkg::CE_OP_EST2);
    push_window(ce_pkg::CE_OP_STORE, 1'b1);
    push_window(ce_pkg::CE_OP_EST2, 1'b1);
    drain();
    $display("ce_unit_est: %0d items, %0d quality results, %0d squares checked", n_values,
             n_quality, n_squares);
    $display(
        "ce_unit_est: frame h changed %0d times; the correction changed %0d quality results (%0d with h above %0d, %0d with SN_c clamped at 0); the frame h of the clock before the capture would change %0d, of the clock after %0d",
        n_h_changes, n_corr_visible, n_corr_above_sweep, H_SWEEP_TOP, n_clamped, n_capture_early,
        n_capture_late);
    if (n_quality < 20 || n_squares < 100) fail("too few quality results or squares");
    if (n_corr_visible == 0) fail("no quality result that the correction changes");
    if (n_corr_above_sweep == 0)
      fail("no quality result that the correction changes with h above 4096");
    if (n_capture_early == 0 || n_capture_late == 0)
      fail("no quality result that a capture one clock early or late would change");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

// Unit bench of the estimator datapath (chan_est specification, "Schedule" and
// "Bit-true arithmetic"): ce_est and ce_qual with the RAM wrapper ce_ram, wired as in
// the top level. The bench plays the sequencer (stage S1's item and RAM request, held
// while adv is low) and the loader (its squares, reads and writes). Every S6 output
// value, in every clock, against the model's arithmetic (alignment, C_O, rounding,
// mask, pass-through); the quality outputs Q_LAT clocks after the last sum; the
// loader's squares, granted only when S3 holds no two-copy estimate. Random adv, reset
// in operation.

module tb_ce_est
  import cem_dpi_pkg::*;
;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;
  localparam int N = 512;
  localparam int STAGES = 6;

  // ---------------------------------------------------------------- harness
  logic                                     clk;
  logic                                     rst_n;
  logic                                     adv;
  ce_pkg::ce_item_t                         item;
  ce_pkg::ce_ram_req_t                      req;
  ce_pkg::ce_ram_rsp_t                      rsp;
  logic                                     s3_est2;
  logic                                     s3_active;
  logic                                     s3_first;
  logic                                     s3_last;
  logic                [  ce_pkg::EC_W-1:0] s3_ec;
  logic signed         [  ce_pkg::CO_W-1:0] s3_d_re;
  logic signed         [  ce_pkg::CO_W-1:0] s3_d_im;
  ce_pkg::ce_cplx_t                         s3_x0a;
  ce_pkg::ce_cplx_t                         s3_x1a;
  ce_pkg::ce_out_t                          est_out;
  logic                                     est_busy;
  ce_pkg::ce_sq_req_t                       sq_req;
  logic                                     sq_gnt;
  ce_pkg::ce_sq_rsp_t                       sq_rsp;
  logic                                     q_valid;
  logic signed         [ ce_pkg::LVL_W-1:0] q_signal;
  logic signed         [ ce_pkg::LVL_W-1:0] q_noise;
  logic signed         [ ce_pkg::LVL_W-1:0] q_snr;
  logic                [ce_pkg::NBIN_W-1:0] q_bins;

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

  // A window of items of one operation.
  function automatic void push_window(input ce_pkg::ce_op_e op);
    ce_pkg::ce_meta_t meta;
    int e0 = cem_rng_range(0, 18);
    int e1 = cem_rng_range(0, 3) == 0 ? cem_rng_range(0, 18) : e0 + cem_rng_range(-1, 1);
    int ec, lim;
    int fmin = cem_rng_range(0, min_f);
    bit sweeping = cem_rng_range(0, 7) == 0;
    int sweep_ptr = cem_rng_range(0, N - 1);
    if (e1 < 0) e1 = 0;
    if (e1 > 18) e1 = 18;
    ec = op == ce_pkg::CE_OP_EST2 ? (e0 > e1 ? e0 : e1) : e1;
    lim = cem_rng_range(0, 2) == 0 ? 23172 : (1 << cem_rng_range(0, 14));
    meta.kind = op == ce_pkg::CE_OP_PASS ? ce_pkg::CE_KIND_PAY : ce_pkg::CE_KIND_EST;
    meta.index = 16'(cem_rng_u32());
    meta.exponent = op == ce_pkg::CE_OP_PASS ? 6'(e1) : 6'(ec + 1 - fmin);
    for (int k = 0; k < N; k++) begin
      ce_pkg::ce_item_t it;
      it = '0;
      it.valid = 1'b1;
      it.op = op;
      it.x.i = 16'(draw_x(lim));
      it.x.q = 16'(draw_x(lim));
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
      // the last two-copy bin in S5 in an adv-high clock: the quality Q_LAT clocks later
      if (pipe[5].valid && pipe[5].est2 && pipe[5].last) begin
        int sg, no, sn;
        cem_qual_levels(sum_sx_fin, sum_sn_fin, sum_n_fin, ec_fin, sg, no, sn);
        q_sig = sg;
        q_noise_due = no;
        q_snr_due = sn;
        q_bins_due = sum_n_fin;
        q_due_in = CEM_Q_LAT - 1;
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
    #1;
    if (sq_pending && sq_gnt !== gnt_due)
      fail($sformatf(
           "sq_gnt_o %b, due %b (adv %b, S3 estimate %b)", sq_gnt, gnt_due, adv_now, s3_has_est2));
    if (gnt_due) sq_pending = 1'b0;
    adv_prev = adv_now;
    gnt_prev = gnt_due;
    clock_count++;
  endtask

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
    for (int k = 0; k <= STAGES; k++) pipe[k] = '{default: 0, out: '0};
    begin
      string names[$];
      ce_tb_pkg::read_cases("ce_unit_est", names);
      cem_rng_seed(cem_seed(names[0]));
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
    @(negedge clk);
    rst_n = 1'b1;
    load_ram();
    push_window(ce_pkg::CE_OP_STORE);
    push_window(ce_pkg::CE_OP_EST2);
    drain();
    $display("ce_unit_est: %0d items, %0d quality results, %0d squares checked", n_values,
             n_quality, n_squares);
    if (n_quality < 20 || n_squares < 100) fail("too few quality results or squares");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

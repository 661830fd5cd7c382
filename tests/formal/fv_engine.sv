// Proof harness of the correlation engine (vs_slot_sched, vs_mul, vs_corr and a
// small ring) on a reduced configuration: at every result P(n) and R(n) equal the
// direct sums of the specification ("Bit-true arithmetic", "Restart") over a shadow
// of the last samples, however long the block runs; by induction on invariants that
// pin every register of the pipeline to the shadow (specification, "Proofs").

module fv_engine
  import vs_pkg::*;
#(
    parameter int unsigned SHORT_LEN = 2,
    parameter int unsigned FINE_LAG  = 3,
    parameter int unsigned FINE_WIN  = 4,
    parameter int unsigned DEPTH     = 8,
    // Samples are drawn from SMP_BITS-bit signed values: the sums' control (which
    // terms, lags, masks, restarts, signs, loads) is proved for every timing, and
    // the full 12-bit arithmetic is left to the simulation benches.
    parameter int unsigned SMP_BITS  = 2,
    // The invariants proved: 0 every one, 1 .. 4 one group, 5 the properties alone
    // (see the proof tasks at the end).
    parameter int unsigned GOAL      = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       arm_i,
    input logic                       stop_i,       // the detector freezes: run_o falls
    input logic                       smp_valid_i,
    input logic signed [SAMPLE_W-1:0] smp_i_i,
    input logic signed [SAMPLE_W-1:0] smp_q_i,
    input vs_restart_t                restart_i,
    input logic        [   THK_W-1:0] thk_i,
    input vs_rd_req_t                 rd_req_i
);

  function automatic vs_cfg_t make_cfg();
    vs_cfg_t cfg;
    cfg           = VS_CFG_DEFAULT;
    cfg.short_len = SHORT_LEN;
    cfg.fine_lag  = FINE_LAG;
    cfg.fine_win  = FINE_WIN;
    cfg.depth     = DEPTH;
    return cfg;
  endfunction

  localparam vs_cfg_t CFG = make_cfg();
  localparam int unsigned DEPTH_W = $clog2(DEPTH);
  localparam int unsigned C_LAG = SHORT_LEN;
  localparam int unsigned C_WIN = SHORT_LEN;
  localparam int unsigned C_WR = 2 * SHORT_LEN;
  localparam int unsigned F_WR = FINE_WIN;
  localparam int unsigned MAX2A = (C_LAG + C_WIN > FINE_LAG + FINE_WIN) ? C_LAG + C_WIN : FINE_LAG + FINE_WIN;
  localparam int unsigned MAX_LW = (MAX2A > C_WR) ? MAX2A : C_WR;  // >= every WR too
  localparam int unsigned WIN_MAX = (C_WR > FINE_WIN) ? C_WR : FINE_WIN;
  // The shadow keeps the newest frame's lagged window and the one before it.
  localparam int unsigned HIST = MAX_LW + 2;
  localparam int unsigned CNT_W = $clog2(MAX_LW + 1);
  localparam logic [CNT_W-1:0] CNT_SAT = '1;
  localparam int unsigned KEPT_W = $clog2(HIST + 1);
  localparam logic [KEPT_W-1:0] KEPT_SAT = '1;
  localparam int unsigned GOAL_PROPERTIES = 5;  // GOAL: the properties alone
  localparam int unsigned CYC_W = 6;  // frame cycles, saturating
  localparam logic [CYC_W-1:0] CYC_SAT = '1;
  localparam int unsigned GAP_W = 9;
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(CFG.clks_per_sample);

  typedef logic signed [ACC_W-1:0] acc_t;

  // ---------------------------------------------------------------- the engine
  vs_smp_t       smp;
  vs_ram_req_t   ram_req;
  vs_ram_rsp_t   ram_rsp;
  vs_mul_req_t   mul_req;
  vs_mul_rsp_t   mul_rsp;
  logic          rd_ready;
  vs_rd_rsp_t    rd_rsp;
  vs_frame_end_t frame_end;
  vs_corr_res_t  res;
  acc_t          r_acc;
  logic          run_q;

  vs_slot_sched #(
      .CFG      (CFG),
      .SMP_T    (vs_smp_t),
      .RAM_REQ_T(vs_ram_req_t),
      .RAM_RSP_T(vs_ram_rsp_t),
      .MUL_REQ_T(vs_mul_req_t),
      .RD_REQ_T (vs_rd_req_t),
      .RD_RSP_T (vs_rd_rsp_t),
      .RESTART_T(vs_restart_t),
      .FEND_T   (vs_frame_end_t)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm_i),
      .run_i      (run_q),
      .smp_i      (smp),
      .restart_i  (restart_i),
      .thk_i      (thk_i),
      .r_acc_i    (r_acc),
      .ram_req_o  (ram_req),
      .ram_rsp_i  (ram_rsp),
      .mul_req_o  (mul_req),
      .rd_req_i   (rd_req_i),
      .rd_ready_o (rd_ready),
      .rd_rsp_o   (rd_rsp),
      .frame_end_o(frame_end)
  );

  vs_mul #(
      .MUL_REQ_T(vs_mul_req_t),
      .MUL_RSP_T(vs_mul_rsp_t)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(arm_i),
      .req_i  (mul_req),
      .rsp_o  (mul_rsp)
  );

  vs_corr #(
      .CFG      (CFG),
      .MUL_RSP_T(vs_mul_rsp_t),
      .FEND_T   (vs_frame_end_t),
      .RES_T    (vs_corr_res_t)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .mul_rsp_i  (mul_rsp),
      .frame_end_i(frame_end),
      .r_acc_o    (r_acc),
      .res_o      (res)
  );

  // The ring: DEPTH samples, one access per clock, read data the clock after.
  logic [ DEPTH-1:0][WORD_W-1:0] ring_q;  // flops, not a memory: the invariants read it
  logic                          ring_rsp_valid_q;
  logic [WORD_W-1:0]             ring_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_rsp_valid_q <= 1'b0;
    else ring_rsp_valid_q <= ram_req.valid && !ram_req.write;
  end

  always_ff @(posedge clk) begin
    if (ram_req.valid && ram_req.write) ring_q[ram_req.addr[DEPTH_W-1:0]] <= ram_req.wdata;
    if (ram_req.valid && !ram_req.write) ring_rdata_q <= ring_q[ram_req.addr[DEPTH_W-1:0]];
  end

  always_comb begin
    ram_rsp       = '0;
    ram_rsp.valid = ring_rsp_valid_q;
    ram_rsp.rdata = ring_rdata_q;
  end

  // ---------------------------------------------------------------- environment
  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // The front end: strobes at least clks_per_sample apart except across an arm
  // pulse, index 0 after arm and one more per accepted sample (proved on vs_front).
  // The detector: a one-clock arm pulse, run_o from the clock after it until the
  // freeze, thK stable after arm, restart commands as its contract says.
  logic             arm_q;
  logic [GAP_W-1:0] gap_q;
  logic             fresh_q;
  logic [IDX_W-1:0] next_idx_q;
  logic             accept_any;
  logic             accept_run;
  logic [THK_W-1:0] thk_q;

  assign accept_any = smp_valid_i && !arm_i;
  assign accept_run = accept_any && run_q;

  always_comb begin
    smp       = '0;
    smp.valid = smp_valid_i;
    smp.idx   = next_idx_q;
    smp.i     = smp_i_i;
    smp.q     = smp_q_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q      <= 1'b0;
      gap_q      <= GAP_FULL;
      fresh_q    <= 1'b1;
      next_idx_q <= '0;
      run_q      <= 1'b0;
      thk_q      <= '0;
    end else begin
      arm_q <= arm_i;
      thk_q <= thk_i;
      if (smp_valid_i) gap_q <= GAP_W'(1);
      else if (gap_q != GAP_FULL) gap_q <= gap_q + 1'b1;
      if (arm_i) fresh_q <= 1'b1;
      else if (smp_valid_i) fresh_q <= 1'b0;
      if (arm_i) next_idx_q <= '0;
      else if (accept_any) next_idx_q <= next_idx_q + 1'b1;
      if (arm_i) run_q <= 1'b1;
      else if (stop_i) run_q <= 1'b0;
    end
  end

  function automatic logic in_range(input logic signed [SAMPLE_W-1:0] value);
    return (value >= -(32'sd1 <<< (SMP_BITS - 1))) && (value < (32'sd1 <<< (SMP_BITS - 1)));
  endfunction

  m_arm_one_clock :
  assume property (@(posedge clk) !(arm_q && arm_i));
  m_strobe_spacing :
  assume property (@(posedge clk) !(smp_valid_i && !fresh_q && (gap_q < GAP_FULL)));
  m_sample_range :
  assume property (@(posedge clk) in_range(smp_i_i) && in_range(smp_q_i));
  m_thk_stable :
  assume property (@(posedge clk) !(!init_q && !arm_q && (thk_i != thk_q)));

  // ---------------------------------------------------------------- reference
  // Configuration, pending restart and fill counters of the section "Restart".
  logic             pend_q;
  logic             pend_fine_q;
  logic [IDX_W-1:0] pend_idx_q;
  logic             cfg_fine_q;
  logic [CNT_W-1:0] since_arm_q;
  logic [CNT_W-1:0] since_t0_q;
  logic             restart;
  logic             frame_fine;
  logic [CNT_W-1:0] frame_since_t0;

  assign restart = (since_arm_q == '0) || (pend_q && (pend_idx_q == next_idx_q));
  assign frame_fine = restart ? ((since_arm_q != '0) && pend_fine_q) : cfg_fine_q;
  assign frame_since_t0 = restart ? '0 : since_t0_q;

  m_restart_after_sample :
  assume property (@(posedge clk) !(restart_i.valid && (since_arm_q == '0)));
  m_restart_one_pending :
  assume property (@(posedge clk) !(restart_i.valid && !arm_i && pend_q));
  m_restart_ahead :
  assume property (@(posedge clk)
      !(restart_i.valid && ((restart_i.at_idx - next_idx_q) >= IDX_W'(1 << (IDX_W - 1)))));
  m_restart_not_now :
  assume property (@(posedge clk) !(restart_i.valid && smp_valid_i && (restart_i.at_idx == next_idx_q)));

  function automatic logic [CNT_W-1:0] cnt_inc(input logic [CNT_W-1:0] count);
    return (count == CNT_SAT) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= 1'b0;
      pend_fine_q <= 1'b0;
      pend_idx_q  <= '0;
      cfg_fine_q  <= 1'b0;
      since_arm_q <= '0;
      since_t0_q  <= '0;
    end else if (arm_i) begin
      pend_q      <= 1'b0;
      cfg_fine_q  <= 1'b0;
      since_arm_q <= '0;
      since_t0_q  <= '0;
    end else begin
      if (restart_i.valid) begin
        pend_q      <= 1'b1;
        pend_fine_q <= restart_i.fine;
        pend_idx_q  <= restart_i.at_idx;
      end else if (accept_any && restart && (since_arm_q != '0)) begin
        pend_q <= 1'b0;
      end
      if (accept_any) begin
        cfg_fine_q  <= frame_fine;
        since_arm_q <= cnt_inc(since_arm_q);
        since_t0_q  <= cnt_inc(frame_since_t0);
      end
    end
  end

  // ---------------------------------------------------------------- shadow
  // The shadow shift register: the last HIST samples of the running frames, newest
  // first, zero before the arm point (x[j] = 0 for j < 0). HIST covers the lagged
  // window L + W of the newest frame and of the frame before it.
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } smp_t;

  smp_t [  HIST-1:0] hist_q;
  logic [KEPT_W-1:0] kept_q;  // running samples since arm (saturating)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned j = 0; j < HIST; j++) hist_q[j] <= '0;
      kept_q <= '0;
    end else if (arm_i) begin
      for (int unsigned j = 0; j < HIST; j++) hist_q[j] <= '0;
      kept_q <= '0;
    end else if (accept_run) begin
      if (kept_q != KEPT_SAT) kept_q <= kept_q + 1'b1;
      hist_q[0] <= '{q: smp_q_i, i: smp_i_i};
      for (int unsigned j = 1; j < HIST; j++) hist_q[j] <= hist_q[j-1];
    end
  end

  // The two running frames that can be in the pipeline: the newest one and the one
  // before it, each with its context and frame cycle (1 the clock after its
  // acceptance, saturating; the older is at least clks_per_sample cycles ahead).
  logic             new_valid_q;
  logic             new_fine_q;
  logic             new_restart_q;
  logic [CNT_W-1:0] new_since_t0_q;
  logic [CNT_W-1:0] new_since_arm_q;  // samples accepted since arm before it
  logic [IDX_W-1:0] new_idx_q;
  logic [CYC_W-1:0] new_cycle_q;
  logic             old_valid_q;
  logic             old_fine_q;
  logic [CNT_W-1:0] old_since_t0_q;
  logic [IDX_W-1:0] old_idx_q;
  logic [CYC_W-1:0] old_cycle_q;

  function automatic logic [CYC_W-1:0] cyc_inc(input logic [CYC_W-1:0] cycle);
    return (cycle == CYC_SAT) ? cycle : cycle + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_valid_q <= 1'b0;
      old_valid_q <= 1'b0;
      new_cycle_q <= CYC_SAT;
      old_cycle_q <= CYC_SAT;
    end else if (arm_i) begin
      new_valid_q <= 1'b0;
      old_valid_q <= 1'b0;
      new_cycle_q <= CYC_SAT;
      old_cycle_q <= CYC_SAT;
    end else if (accept_run) begin
      new_valid_q <= 1'b1;
      old_valid_q <= new_valid_q;
      new_cycle_q <= CYC_W'(1);
      old_cycle_q <= cyc_inc(new_cycle_q);
    end else begin
      new_cycle_q <= cyc_inc(new_cycle_q);
      old_cycle_q <= cyc_inc(old_cycle_q);
    end
  end

  always_ff @(posedge clk) begin
    if (accept_run) begin
      new_fine_q      <= frame_fine;
      new_restart_q   <= restart;
      new_since_t0_q  <= frame_since_t0;
      new_since_arm_q <= since_arm_q;
      new_idx_q       <= next_idx_q;
      old_fine_q      <= new_fine_q;
      old_since_t0_q  <= new_since_t0_q;
      old_idx_q       <= new_idx_q;
    end
  end

  // ---------------------------------------------------------------- direct sums
  // P over k = max(t0, n-W+1) .. n of x[k] conj(x[k-L]), R over
  // k = max(t0, n-WR+1) .. n of |x[k]|^2, for the frame whose newest sample is
  // hist_q[base]; since_t0 = n - t0 (saturating). The sums are formed in the
  // accumulators' width and wrap-around arithmetic, from the products of the shadow at
  // each window position, by the window sum of fv_engine_sums_pkg.
  typedef fv_engine_sums_pkg::terms_t terms_t;

  typedef struct packed {
    acc_t p_re;
    acc_t p_im;
    acc_t r;
  } sums_t;

  if (fv_engine_sums_pkg::WIN_MAX != WIN_MAX || fv_engine_sums_pkg::CNT_W != CNT_W
      || C_WR != F_WR) begin : g_sums_check
    $error("fv_engine: windows or counters do not fit fv_engine_sums_pkg");
  end

  // One real product. Samples lie in the proof's range (m_sample_range, and the
  // shadow's range invariant), so their low SMP_BITS bits carry them.
  function automatic acc_t prod(input logic signed [SAMPLE_W-1:0] x,
                                input logic signed [SAMPLE_W-1:0] y);
    logic signed [  SMP_BITS-1:0] x_low;
    logic signed [  SMP_BITS-1:0] y_low;
    logic signed [2*SMP_BITS-1:0] p;
    x_low = x[SMP_BITS-1:0];
    y_low = y[SMP_BITS-1:0];
    p     = (2 * SMP_BITS)'(x_low) * (2 * SMP_BITS)'(y_low);
    return acc_t'(p);
  endfunction

  function automatic int unsigned lag_of(input logic fine);
    return fine ? FINE_LAG : C_LAG;
  endfunction

  function automatic int unsigned win_of(input logic fine);
    return fine ? FINE_WIN : C_WIN;
  endfunction

  function automatic int unsigned wr_of(input logic fine);
    return fine ? F_WR : C_WR;
  endfunction

  // The products at window position k: |x[k]|^2 in two parts, and x[k] conj(x[k+L]) in
  // four, for the coarse lag and the fine one.
  terms_t t_ii;  // x[k].i^2, then x[k].q^2
  terms_t t_qq;
  terms_t c_ii;  // coarse: x[k].i x[k+L].i, x[k].q x[k+L].q, x[k].q x[k+L].i, x[k].i x[k+L].q
  terms_t c_qq;
  terms_t c_qi;
  terms_t c_iq;
  terms_t f_ii;  // fine: the same at the fine lag
  terms_t f_qq;
  terms_t f_qi;
  terms_t f_iq;

  always_comb begin
    for (int unsigned k = 0; k <= WIN_MAX; k++) begin
      t_ii[k] = prod(hist_q[k].i, hist_q[k].i);
      t_qq[k] = prod(hist_q[k].q, hist_q[k].q);
      c_ii[k] = prod(hist_q[k].i, hist_q[k+C_LAG].i);
      c_qq[k] = prod(hist_q[k].q, hist_q[k+C_LAG].q);
      c_qi[k] = prod(hist_q[k].q, hist_q[k+C_LAG].i);
      c_iq[k] = prod(hist_q[k].i, hist_q[k+C_LAG].q);
      f_ii[k] = prod(hist_q[k].i, hist_q[k+FINE_LAG].i);
      f_qq[k] = prod(hist_q[k].q, hist_q[k+FINE_LAG].q);
      f_qi[k] = prod(hist_q[k].q, hist_q[k+FINE_LAG].i);
      f_iq[k] = prod(hist_q[k].i, hist_q[k+FINE_LAG].q);
    end
  end

  function automatic sums_t direct_sums(input int unsigned base, input logic fine,
                                        input logic [CNT_W-1:0] since_t0);
    sums_t sums;
    sums.r = fv_engine_sums_pkg::window_sum(t_ii, t_qq, 1'b0, base, C_WR, since_t0);
    sums.p_re = fine ? fv_engine_sums_pkg::window_sum(f_ii, f_qq, 1'b0, base, FINE_WIN, since_t0) :
        fv_engine_sums_pkg::window_sum(c_ii, c_qq, 1'b0, base, C_WIN, since_t0);
    sums.p_im = fine ? fv_engine_sums_pkg::window_sum(f_qi, f_iq, 1'b1, base, FINE_WIN, since_t0) :
        fv_engine_sums_pkg::window_sum(c_qi, c_iq, 1'b1, base, C_WIN, since_t0);
    return sums;
  endfunction

  sums_t new_sums;
  sums_t old_sums;

  assign new_sums = direct_sums(0, new_fine_q, new_since_t0_q);
  assign old_sums = direct_sums(1, old_fine_q, old_since_t0_q);

  // The slide lemma (proof engine_slide, on free terms, for the window lengths of the
  // reduced configuration): each sum of the frame before, one sample on, is the sum of
  // the next frame of the same configuration.
  logic [CNT_W-1:0] slid_since_t0;

  assign slid_since_t0 = cnt_inc(old_since_t0_q);

  always_comb begin
    if (GOAL != GOAL_PROPERTIES) begin
      m_slide_r :
      assume (fv_engine_sums_pkg::window_sum(
          t_ii, t_qq, 1'b0, 0, C_WR, slid_since_t0
      ) == fv_engine_sums_pkg::slid_sum(
          fv_engine_sums_pkg::window_sum(
              t_ii, t_qq, 1'b0, 1, C_WR, old_since_t0_q
          ),
          t_ii,
          t_qq,
          1'b0,
          C_WR,
          slid_since_t0
      ));
      m_slide_c_re :
      assume (fv_engine_sums_pkg::window_sum(
          c_ii, c_qq, 1'b0, 0, C_WIN, slid_since_t0
      ) == fv_engine_sums_pkg::slid_sum(
          fv_engine_sums_pkg::window_sum(
              c_ii, c_qq, 1'b0, 1, C_WIN, old_since_t0_q
          ),
          c_ii,
          c_qq,
          1'b0,
          C_WIN,
          slid_since_t0
      ));
      m_slide_c_im :
      assume (fv_engine_sums_pkg::window_sum(
          c_qi, c_iq, 1'b1, 0, C_WIN, slid_since_t0
      ) == fv_engine_sums_pkg::slid_sum(
          fv_engine_sums_pkg::window_sum(
              c_qi, c_iq, 1'b1, 1, C_WIN, old_since_t0_q
          ),
          c_qi,
          c_iq,
          1'b1,
          C_WIN,
          slid_since_t0
      ));
      m_slide_f_re :
      assume (fv_engine_sums_pkg::window_sum(
          f_ii, f_qq, 1'b0, 0, FINE_WIN, slid_since_t0
      ) == fv_engine_sums_pkg::slid_sum(
          fv_engine_sums_pkg::window_sum(
              f_ii, f_qq, 1'b0, 1, FINE_WIN, old_since_t0_q
          ),
          f_ii,
          f_qq,
          1'b0,
          FINE_WIN,
          slid_since_t0
      ));
      m_slide_f_im :
      assume (fv_engine_sums_pkg::window_sum(
          f_qi, f_iq, 1'b1, 0, FINE_WIN, slid_since_t0
      ) == fv_engine_sums_pkg::slid_sum(
          fv_engine_sums_pkg::window_sum(
              f_qi, f_iq, 1'b1, 1, FINE_WIN, old_since_t0_q
          ),
          f_qi,
          f_iq,
          1'b1,
          FINE_WIN,
          slid_since_t0
      ));
    end
  end

  // ---------------------------------------------------------------- properties
  // At every result, P and R are the direct sums of its frame (the newest frame,
  // or the one before when the next has already started), in its configuration.
  logic  res_new;
  logic  res_old;
  sums_t res_sums;

  assign res_new  = new_valid_q && (res.idx == new_idx_q) && (new_cycle_q == CYC_W'(SLOT_RESULT));
  assign res_old  = old_valid_q && (res.idx == old_idx_q) && (new_cycle_q < CYC_W'(SLOT_RESULT));
  assign res_sums = res_new ? new_sums : old_sums;

  // ---------------------------------------------------------------- invariants
  // The slot table of the specification ("Sample frame and slot table"), kept here
  // apart from the scheduler's: in multiplier slot m (2 .. 16) the product of its
  // two operands with its accumulate command; the product is in its accumulator
  // from frame cycle m + 2 on. A leaving product counts only if its window is full.
  localparam int unsigned MUL_FIRST = 2;
  localparam int unsigned MUL_PR_LAST = 13;  // slots 14 .. 16 form thK * R_scaled
  localparam int unsigned MUL_LAST = 16;
  localparam int unsigned LAND = 2;  // slot to the cycle its product is in the sum

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] a;
    logic signed [SAMPLE_W-1:0] b;
  } opd_pair_t;

  function automatic vs_acc_cmd_t slot_command(input int unsigned slot, input logic leave_p,
                                               input logic leave_r, input logic load);
    vs_acc_cmd_t cmd;
    cmd = '{valid: 1'b1, sel: ACC_NONE, negate: 1'b0, load: 1'b0};
    case (slot)
      2: cmd = '{valid: 1'b1, sel: ACC_R, negate: 1'b0, load: load};
      3: cmd = '{valid: 1'b1, sel: ACC_R, negate: 1'b0, load: 1'b0};
      4: cmd = '{valid: 1'b1, sel: ACC_PRE, negate: 1'b0, load: load};
      5: cmd = '{valid: 1'b1, sel: ACC_PRE, negate: 1'b0, load: 1'b0};
      6: cmd = '{valid: 1'b1, sel: ACC_PIM, negate: 1'b0, load: load};
      7: cmd = '{valid: 1'b1, sel: ACC_PIM, negate: 1'b1, load: 1'b0};
      8, 9: cmd = '{valid: leave_r, sel: ACC_R, negate: 1'b1, load: 1'b0};
      10, 11: cmd = '{valid: leave_p, sel: ACC_PRE, negate: 1'b1, load: 1'b0};
      12: cmd = '{valid: leave_p, sel: ACC_PIM, negate: 1'b1, load: 1'b0};
      13: cmd = '{valid: leave_p, sel: ACC_PIM, negate: 1'b0, load: 1'b0};
      14: cmd = '{valid: 1'b1, sel: ACC_TH, negate: 1'b0, load: 1'b1};
      15, 16: cmd = '{valid: 1'b1, sel: ACC_TH, negate: 1'b0, load: 1'b0};
      default: cmd = '0;
    endcase
    return cmd;
  endfunction

  // Operands: S = x[n], A = x[n-L], B = x[n-W], C = x[n-W-L], E = x[n-WR] (R's
  // leaving sample); a lagged sample before the arm point is zero.
  function automatic opd_pair_t slot_operands(input int unsigned slot, input smp_t s, input smp_t a,
                                              input smp_t b, input smp_t c, input smp_t e);
    opd_pair_t ops;
    case (slot)
      2: ops = '{a: s.i, b: s.i};
      3: ops = '{a: s.q, b: s.q};
      4: ops = '{a: s.i, b: a.i};
      5: ops = '{a: s.q, b: a.q};
      6: ops = '{a: s.q, b: a.i};
      7: ops = '{a: s.i, b: a.q};
      8: ops = '{a: e.i, b: e.i};
      9: ops = '{a: e.q, b: e.q};
      10: ops = '{a: b.i, b: c.i};
      11: ops = '{a: b.q, b: c.q};
      12: ops = '{a: b.q, b: c.i};
      13: ops = '{a: b.i, b: c.q};
      default: ops = '0;
    endcase
    return ops;
  endfunction

  // The newest frame's samples, masks and leave conditions from the shadow and its
  // context; the sums it builds, slot by slot, from the sums of the frame before.
  smp_t  x_s;
  smp_t  x_a;
  smp_t  x_b;
  smp_t  x_c;
  smp_t  x_e;
  logic  exp_mask_a;
  logic  exp_mask_c;
  logic  exp_leave_p;
  logic  exp_leave_r;
  sums_t part;

  assign x_s = hist_q[0];
  assign x_a = new_fine_q ? hist_q[FINE_LAG] : hist_q[C_LAG];
  assign x_b = new_fine_q ? hist_q[FINE_WIN] : hist_q[C_WIN];
  assign x_c = new_fine_q ? hist_q[FINE_LAG+FINE_WIN] : hist_q[C_LAG+C_WIN];
  assign x_e = new_fine_q ? hist_q[F_WR] : hist_q[C_WR];
  assign exp_mask_a = 32'(new_since_arm_q) < lag_of(new_fine_q);
  assign exp_mask_c = 32'(new_since_arm_q) < lag_of(new_fine_q) + win_of(new_fine_q);
  assign exp_leave_p = 32'(new_since_t0_q) >= win_of(new_fine_q);
  assign exp_leave_r = 32'(new_since_t0_q) >= wr_of(new_fine_q);

  // The product of a multiplier slot among the newest frame's terms: entering at
  // position 0, leaving at W (P) or WR (R).
  terms_t x_ii;
  terms_t x_qq;
  terms_t x_qi;
  terms_t x_iq;

  assign x_ii = new_fine_q ? f_ii : c_ii;
  assign x_qq = new_fine_q ? f_qq : c_qq;
  assign x_qi = new_fine_q ? f_qi : c_qi;
  assign x_iq = new_fine_q ? f_iq : c_iq;

  function automatic acc_t slot_term(input int unsigned slot);
    acc_t term;
    case (slot)
      2: term = t_ii[0];
      3: term = t_qq[0];
      4: term = x_ii[0];
      5: term = x_qq[0];
      6: term = x_qi[0];
      7: term = x_iq[0];
      8: term = t_ii[C_WR];
      9: term = t_qq[C_WR];
      10: term = x_ii[win_of(new_fine_q)];
      11: term = x_qq[win_of(new_fine_q)];
      12: term = x_qi[win_of(new_fine_q)];
      13: term = x_iq[win_of(new_fine_q)];
      default: term = '0;
    endcase
    return term;
  endfunction

  always_comb begin
    vs_acc_cmd_t cmd;
    part.r    = new_restart_q ? '0 : old_sums.r;
    part.p_re = new_restart_q ? '0 : old_sums.p_re;
    part.p_im = new_restart_q ? '0 : old_sums.p_im;
    for (int unsigned m = MUL_FIRST; m <= MUL_PR_LAST; m++) begin
      cmd = slot_command(m, exp_leave_p, exp_leave_r, new_restart_q);
      if (cmd.valid && (32'(new_cycle_q) >= m + LAND)) begin
        case (cmd.sel)
          ACC_R:   part.r = cmd.negate ? part.r - slot_term(m) : part.r + slot_term(m);
          ACC_PRE: part.p_re = cmd.negate ? part.p_re - slot_term(m) : part.p_re + slot_term(m);
          ACC_PIM: part.p_im = cmd.negate ? part.p_im - slot_term(m) : part.p_im + slot_term(m);
          default: part.r = part.r;
        endcase
      end
    end
  end

  // Frame cycle of the first landing of each sum (slots 2, 4, 6), and from which
  // the newest frame's sums are complete (slots 9, 13 and 13 land by 11, 15, 15;
  // P's real part by 13).
  localparam int unsigned R_FIRST = 4;
  localparam int unsigned PRE_FIRST = 6;
  localparam int unsigned PIM_FIRST = 8;
  localparam int unsigned R_DONE = 11;
  localparam int unsigned PRE_DONE = 13;
  localparam int unsigned PIM_DONE = 15;
  // RAM slots of the table: reads A, B, C in cycles 1 .. 3, the write in 4.
  localparam int unsigned CYC_RD_A = 1;
  localparam int unsigned CYC_RD_B = 2;
  localparam int unsigned CYC_RD_C = 3;
  localparam int unsigned CYC_WR = 4;
  localparam int unsigned LAST_STAGE = SLOT_RESULT - 1;
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'(DEPTH - 1);
  // The scheduler's routing of a read's data (its ram_dest_e encoding).
  localparam logic [2:0] DEST_NONE = 3'd0;
  localparam logic [2:0] DEST_A = 3'd1;
  localparam logic [2:0] DEST_B = 3'd2;
  localparam logic [2:0] DEST_C = 3'd3;

  function automatic logic [CNT_W-1:0] cnt_of(input logic [KEPT_W-1:0] count);
    return (count >= KEPT_W'(CNT_SAT)) ? CNT_SAT : CNT_W'(count);
  endfunction

  function automatic logic [ADDR_W-1:0] lag_addr(input logic [IDX_W-1:0] idx,
                                                 input int unsigned lag);
    return (ADDR_W'(idx) - ADDR_W'(lag)) & ADDR_MASK;
  endfunction

  // The invariants, as immediate assertions over the state of one clock: the
  // harness's own counters and shadow, the scheduler's pipeline, the ring, the
  // multiplier and the accumulators, each against the newest frame's context.
  logic nv;  // shorthands of the frame tracker
  logic ov;
  logic [CYC_W-1:0] cyc;
  logic [CYC_W-1:0] old_cyc;

  assign nv = new_valid_q;
  assign ov = old_valid_q;
  assign cyc = new_cycle_q;
  assign old_cyc = old_cycle_q;

  // Invariants and properties by name; their groups for the proof tasks.
  localparam int unsigned INV_HIST_RANGE = 0;
  localparam int unsigned INV_HIST_ZERO = 1;
  localparam int unsigned INV_KEPT = 2;
  localparam int unsigned INV_NEWEST = 3;
  localparam int unsigned INV_RUNNING = 4;
  localparam int unsigned INV_T0_AFTER_ARM = 5;
  localparam int unsigned INV_CONTEXTS = 6;
  localparam int unsigned INV_OLD_AFTER_NEW = 7;
  localparam int unsigned INV_SPACING = 8;
  localparam int unsigned INV_PENDING_AFTER_SAMPLE = 9;
  localparam int unsigned INV_SCHED = 10;
  localparam int unsigned INV_STAGE = 11;
  localparam int unsigned INV_FRAME_END = 12;
  localparam int unsigned INV_FRAME_END_CTX = 13;
  localparam int unsigned INV_CTX = 14;
  localparam int unsigned INV_RAM_WRITE = 15;
  localparam int unsigned INV_RAM_SLOTS = 16;
  localparam int unsigned INV_RAM_A = 17;
  localparam int unsigned INV_RAM_B = 18;
  localparam int unsigned INV_RAM_C = 19;
  localparam int unsigned INV_RAM_WR = 20;
  localparam int unsigned INV_RAM_OTHER = 21;
  localparam int unsigned INV_RSP_DEST = 22;
  localparam int unsigned INV_RING = 23;
  localparam int unsigned INV_RING_READ_A = 24;
  localparam int unsigned INV_RING_READ_B = 25;
  localparam int unsigned INV_RING_READ_C = 26;
  localparam int unsigned INV_WORD_A = 27;
  localparam int unsigned INV_WORD_B = 28;
  localparam int unsigned INV_WORD_C = 29;
  localparam int unsigned INV_MUL_VALID = 30;
  localparam int unsigned INV_MUL_TAG = 31;
  localparam int unsigned INV_MUL_OPD = 32;
  localparam int unsigned INV_RSP_VALID = 33;
  localparam int unsigned INV_RSP_TAG = 34;
  localparam int unsigned INV_PROD = 35;
  localparam int unsigned INV_R_BEFORE = 36;
  localparam int unsigned INV_PRE_BEFORE = 37;
  localparam int unsigned INV_PIM_BEFORE = 38;
  localparam int unsigned INV_R_PART = 39;
  localparam int unsigned INV_PRE_PART = 40;
  localparam int unsigned INV_PIM_PART = 41;
  localparam int unsigned INV_R_DONE = 42;
  localparam int unsigned INV_PRE_DONE = 43;
  localparam int unsigned INV_PIM_DONE = 44;
  localparam int unsigned INV_RESULT_FRAME = 45;
  localparam int unsigned INV_RESULT_CONFIG = 46;
  localparam int unsigned INV_R_DIRECT = 47;
  localparam int unsigned INV_PRE_DIRECT = 48;
  localparam int unsigned INV_PIM_DIRECT = 49;
  localparam int unsigned N_INV = 50;
  localparam int unsigned GRP_CONTROL = 1;
  localparam int unsigned GRP_R = 2;
  localparam int unsigned GRP_PRE = 3;
  localparam int unsigned GRP_PIM = 4;

  function automatic int unsigned group_of(input int unsigned k);
    case (k)
      INV_R_BEFORE, INV_R_PART, INV_R_DONE, INV_R_DIRECT: return GRP_R;
      INV_PRE_BEFORE, INV_PRE_PART, INV_PRE_DONE, INV_PRE_DIRECT: return GRP_PRE;
      INV_PIM_BEFORE, INV_PIM_PART, INV_PIM_DONE, INV_PIM_DIRECT: return GRP_PIM;
      default: return GRP_CONTROL;
    endcase
  endfunction

  logic [N_INV-1:0] inv;  // this clock's invariants and properties
  logic [N_INV-1:0] inv_q;  // the last clock's, true after a reset clock

  always_comb begin
    vs_acc_cmd_t cmd;
    opd_pair_t   ops;
    begin
      // The shadow: samples in range, zero before the arm point.
      inv[INV_HIST_RANGE] = 1'b1;
      inv[INV_HIST_ZERO]  = 1'b1;
      for (int unsigned j = 0; j < HIST; j++) begin
        inv[INV_HIST_RANGE] &= in_range(hist_q[j].i) && in_range(hist_q[j].q);
        inv[INV_HIST_ZERO] &= (32'(kept_q) > j) || (hist_q[j] == '0);
      end
      // Counters: every accepted sample runs until the freeze; t0 after the arm point.
      inv[INV_KEPT] = ((nv == (kept_q != '0)) && (cnt_of(kept_q) <= since_arm_q) &&
                       (!run_q || (cnt_of(kept_q) == since_arm_q)));
      inv[INV_NEWEST] = (!nv || ((new_since_arm_q == cnt_of(kept_q - 1'b1)) &&
                                 (32'(new_since_t0_q) < 32'(kept_q)) && (cyc != '0)));
      inv[INV_RUNNING] = (!run_q || !nv || ((next_idx_q == new_idx_q + 1'b1)
                                  && (cfg_fine_q == new_fine_q)
                                  && (since_t0_q == cnt_inc(new_since_t0_q)) &&
          (since_arm_q == cnt_inc(new_since_arm_q)) && !fresh_q &&
          (gap_q == ((cyc >= CYC_W'(GAP_FULL)) ? GAP_FULL : GAP_W'(cyc)))));
      inv[INV_T0_AFTER_ARM] = (since_t0_q <= since_arm_q);
      inv[INV_CONTEXTS] = (!nv || ((new_restart_q == (new_since_t0_q == '0))
                                       && (ov == (kept_q > 1))
                                       && (!ov || (old_idx_q == new_idx_q - 1'b1))
                                       && (!ov || (32'(old_since_t0_q) + 1 < 32'(kept_q)))
                                       && (!ov || new_restart_q || ((new_fine_q == old_fine_q)
                                           && (new_since_t0_q == cnt_inc(old_since_t0_q))))));
      inv[INV_OLD_AFTER_NEW] = (!ov || nv);
      inv[INV_SPACING] = (!ov || (old_cyc == CYC_SAT)
                              || (32'(old_cyc) >= 32'(cyc) + 32'(GAP_FULL)));
      inv[INV_PENDING_AFTER_SAMPLE] = (!(pend_q && (since_arm_q == '0)));

      // The scheduler: configuration, pending restart and fill counters.
      inv[INV_SCHED] = ((u_sched.cfg_fine_q == cfg_fine_q) && (u_sched.pending_valid_q == pend_q)
                            && (u_sched.since_arm_q == since_arm_q) && (u_sched.since_t0_q == since_t0_q)
                            && (!pend_q || ((u_sched.pending_idx_q == pend_idx_q)
                                            && (u_sched.pending_fine_q == pend_fine_q))));
      // Its frame pipeline: a stage per frame cycle 1 .. 17, the frame end in 18.
      inv[INV_STAGE] = 1'b1;
      for (int unsigned k = 1; k <= LAST_STAGE; k++) begin
        inv[INV_STAGE] &= (u_sched.stage_q[k] == ((nv && (cyc == CYC_W'(k)))
                                                     || (ov && (old_cyc == CYC_W'(k)))));
      end
      inv[INV_FRAME_END] = (u_sched.fend_valid_q == ((nv && (cyc == CYC_W'(SLOT_RESULT)))
                                                         || (ov && (old_cyc == CYC_W'(SLOT_RESULT)))));
      inv[INV_FRAME_END_CTX] = (!nv || ((cyc >= CYC_W'(LAST_STAGE))
          ? ((u_sched.fend_idx_q == new_idx_q) && (u_sched.fend_fine_q == new_fine_q))
          : (!ov || ((u_sched.fend_idx_q == old_idx_q) && (u_sched.fend_fine_q == old_fine_q)))));
      // Its frame context and sample registers: the newest frame's.
      inv[INV_CTX] = (!nv || ((u_sched.ctx_idx_q == new_idx_q) && (u_sched.ctx_fine_q == new_fine_q)
                                  && (u_sched.ctx_load_q == new_restart_q)
                                  && (u_sched.ctx_mask_a_q == exp_mask_a)
                                  && (u_sched.ctx_mask_c_q == exp_mask_c)
                                  && (u_sched.ctx_leave_q == exp_leave_p)
                                  && (u_sched.ctx_leave_r_q == exp_leave_r)
                                  && (u_sched.s_i_q == x_s.i) && (u_sched.s_q_q == x_s.q)));
      // Its RAM requests in the table's RAM slots; no table destination outside them.
      inv[INV_RAM_WRITE] = (u_sched.ram_write_q == (nv && (cyc == CYC_W'(CYC_WR))));
      inv[INV_RAM_SLOTS] = (!nv || (cyc > CYC_W'(CYC_WR)) || u_sched.ram_valid_q);
      inv[INV_RAM_A] = (!nv || (cyc != CYC_W'(CYC_RD_A))
                            || ((u_sched.ram_dest_q == DEST_A)
                                && (u_sched.ram_addr_q == lag_addr(new_idx_q, lag_of(new_fine_q)))))
          ;
      inv[INV_RAM_B] = (!nv || (cyc != CYC_W'(CYC_RD_B))
                            || ((u_sched.ram_dest_q == DEST_B)
                                && (u_sched.ram_addr_q == lag_addr(new_idx_q, win_of(new_fine_q)))))
          ;
      inv[INV_RAM_C] = (!nv || (cyc != CYC_W'(CYC_RD_C))
                            || ((u_sched.ram_dest_q == DEST_C)
                                && (u_sched.ram_addr_q
                                    == lag_addr(new_idx_q, lag_of(new_fine_q) + win_of(new_fine_q)))
          ));
      inv[INV_RAM_WR] = (!nv || (cyc != CYC_W'(CYC_WR))
                             || ((u_sched.ram_dest_q == DEST_NONE)
                                 && (u_sched.ram_addr_q == lag_addr(new_idx_q, 0)) &&
          (u_sched.ram_wdata_q == x_s)));
      inv[INV_RAM_OTHER] = ((nv && (cyc >= CYC_W'(CYC_RD_A)) && (cyc <= CYC_W'(CYC_RD_C)))
                                || ((u_sched.ram_dest_q != DEST_A)
                                    && (u_sched.ram_dest_q != DEST_B)
                                    && (u_sched.ram_dest_q != DEST_C)));
      inv[INV_RSP_DEST] = ((u_sched.rsp_dest_q == DEST_A) == (nv && (cyc == CYC_W'(CYC_RD_A + 1)))
                               && (u_sched.rsp_dest_q == DEST_B) == (nv && (cyc == CYC_W'(CYC_RD_B + 1)))
                               && (u_sched.rsp_dest_q == DEST_C) == (nv && (cyc == CYC_W'(CYC_RD_C + 1))));
      // The ring: the shadow's samples at their addresses (x[n] from cycle 5 on),
      // its read register the word read in the clock before.
      inv[INV_RING] = 1'b1;
      for (int unsigned j = 0; j < DEPTH; j++) begin
        inv[INV_RING] &= (!nv || (32'(kept_q) <= j) || ((j == 0) && (cyc <= CYC_W'(CYC_WR)))
                             || (ring_q[DEPTH_W'(new_idx_q)-DEPTH_W'(j)] == hist_q[j]));
      end
      inv[INV_RING_READ_A] = (!nv || (cyc != CYC_W'(CYC_RD_A + 1)) || exp_mask_a
                                  || (ring_rdata_q == x_a));
      inv[INV_RING_READ_B] = (!nv || (cyc != CYC_W'(CYC_RD_B + 1)) || !exp_leave_p
                                  || (ring_rdata_q == x_b));
      inv[INV_RING_READ_C] = (!nv || (cyc != CYC_W'(CYC_RD_C + 1)) || exp_mask_c
                                  || (ring_rdata_q == x_c));
      // The operand words from the clock after their answer on.
      inv[INV_WORD_A] = (!nv || (cyc < CYC_W'(CYC_RD_A + 2)) || exp_mask_a || (u_sched.a_word_q == x_a));
      inv[INV_WORD_B] = (!nv || (cyc < CYC_W'(CYC_RD_B + 2)) || !exp_leave_p
                             || (u_sched.b_word_q == x_b));
      inv[INV_WORD_C] = (!nv || (cyc < CYC_W'(CYC_RD_C + 2)) || exp_mask_c || (u_sched.c_word_q == x_c));
      // The multiplier's request in its slot and its response in the next clock:
      // command, operands and product of the table (threshold operands excepted).
      inv[INV_MUL_VALID] = (u_sched.mul_valid_q
                                == (nv && (cyc >= CYC_W'(MUL_FIRST)) && (cyc <= CYC_W'(MUL_LAST))));
      cmd = slot_command(32'(cyc), exp_leave_p, exp_leave_r, new_restart_q);
      ops = slot_operands(32'(cyc), x_s, x_a, x_b, x_c, x_e);
      inv[INV_MUL_TAG] = (u_sched.mul_tag_q == (u_sched.mul_valid_q ? cmd : '0));
      inv[INV_MUL_OPD] = (!nv || (cyc > CYC_W'(MUL_PR_LAST)) || !cmd.valid
                              || ((u_sched.mul_a_q == ops.a) && (u_sched.mul_b_q == ops.b)));
      cmd = slot_command(32'(cyc) - 1, exp_leave_p, exp_leave_r, new_restart_q);
      ops = slot_operands(32'(cyc) - 1, x_s, x_a, x_b, x_c, x_e);
      inv[INV_RSP_VALID] = (u_mul.rsp_valid_q
                                == ((nv && (cyc > CYC_W'(MUL_FIRST)) && (cyc <= CYC_W'(MUL_LAST + 1)))
                                    || (ov && (old_cyc == CYC_W'(MUL_LAST + 1)))));
      inv[INV_RSP_TAG] = (u_mul.rsp_tag_q
          == ((nv && (cyc > CYC_W'(MUL_FIRST)) && (cyc <= CYC_W'(MUL_LAST + 1))) ? cmd
              : (ov && (old_cyc == CYC_W'(MUL_LAST + 1))) ? slot_command(MUL_LAST, 1'b0, 1'b0,
                                                                         1'b0) : '0));
      inv[INV_PROD] = (!nv || (cyc <= CYC_W'(MUL_FIRST)) || (cyc > CYC_W'(MUL_PR_LAST + 1))
                           || !cmd.valid || (u_mul.prod_q == PROD_W'(slot_term(32'(cyc) - 1))));
      // The accumulators: the frame before's sums until the newest frame's first
      // product lands, then slot by slot to the newest frame's direct sums.
      inv[INV_R_BEFORE] = (!nv || !ov || (cyc >= CYC_W'(R_FIRST)) || (u_corr.r_q == (old_sums.r)));
      inv[INV_PRE_BEFORE] = (!nv || !ov || (cyc >= CYC_W'(PRE_FIRST))
                                 || (u_corr.p_re_q == (old_sums.p_re)));
      inv[INV_PIM_BEFORE] = (!nv || !ov || (cyc >= CYC_W'(PIM_FIRST))
                                 || (u_corr.p_im_q == (old_sums.p_im)));
      inv[INV_R_PART] = (!nv || (cyc < CYC_W'(R_FIRST)) || (u_corr.r_q == (part.r)));
      inv[INV_PRE_PART] = (!nv || (cyc < CYC_W'(PRE_FIRST)) || (u_corr.p_re_q == (part.p_re)));
      inv[INV_PIM_PART] = (!nv || (cyc < CYC_W'(PIM_FIRST)) || (u_corr.p_im_q == (part.p_im)));
      inv[INV_R_DONE] = (!nv || (cyc < CYC_W'(R_DONE)) || (u_corr.r_q == (new_sums.r)));
      inv[INV_PRE_DONE] = (!nv || (cyc < CYC_W'(PRE_DONE)) || (u_corr.p_re_q == (new_sums.p_re)));
      inv[INV_PIM_DONE] = (!nv || (cyc < CYC_W'(PIM_DONE)) || (u_corr.p_im_q == (new_sums.p_im)));
      // The properties.
      inv[INV_RESULT_FRAME] = !res.valid || res_new || res_old;
      inv[INV_RESULT_CONFIG] = !res.valid || (res.fine == (res_new ? new_fine_q : old_fine_q));
      inv[INV_R_DIRECT] = !res.valid || (res.r == res_sums.r);
      inv[INV_PRE_DIRECT] = !res.valid || (res.p_re == res_sums.p_re);
      inv[INV_PIM_DIRECT] = !res.valid || (res.p_im == res_sums.p_im);
    end
  end

  // The proof tasks: GOAL 0 proves every invariant and property; GOAL g those of group g,
  // with the others, one clock earlier, as its hypothesis. Each task's induction step
  // is then the step of the whole set for its group, and its base case holds wherever
  // the other tasks' base cases do: together they prove the whole set. GOAL_PROPERTIES
  // checks the properties alone, without invariants or lemma (the check from reset).
  always_ff @(posedge clk) inv_q <= inv | {N_INV{!rst_n}};

  always_comb begin
    if (rst_n) begin
      for (int unsigned k = 0; k < N_INV; k++) begin
        if (GOAL == 0 || group_of(
                k
            ) == GOAL || (GOAL == GOAL_PROPERTIES && k >= INV_RESULT_FRAME)) begin
          assert (inv[k]);
        end else if (GOAL != GOAL_PROPERTIES) begin
          assume (inv_q[k]);
        end
      end
    end
  end

endmodule

// Proof harness of the correlation engine (vs_slot_sched, vs_mul, vs_corr and a
// small ring) on a reduced configuration: at every result P(n) and R(n) equal the
// direct sums of the specification ("Bit-true arithmetic", "Restart"), formed here
// from the last samples the harness keeps itself, however long the block runs.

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
    parameter int unsigned SMP_BITS  = 2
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
  // Samples kept: the previous frame's window and its lagged samples as well.
  localparam int unsigned HIST = MAX_LW + 2;
  localparam int unsigned CNT_W = $clog2(MAX_LW + 1);
  localparam logic [CNT_W-1:0] CNT_SAT = '1;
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
        since_arm_q <= (since_arm_q == CNT_SAT) ? since_arm_q : since_arm_q + 1'b1;
        since_t0_q  <= (frame_since_t0 == CNT_SAT) ? frame_since_t0 : frame_since_t0 + 1'b1;
      end
    end
  end

  // The last HIST samples of the running frames, newest first; samples older
  // than the arm point are zero (x[j] = 0 for j < 0).
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } smp_t;

  smp_t [ HIST-1:0] hist_q;
  logic [CNT_W-1:0] kept_q;  // running samples since arm (saturating)

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned j = 0; j < HIST; j++) hist_q[j] <= '0;
      kept_q <= '0;
    end else if (arm_i) begin
      for (int unsigned j = 0; j < HIST; j++) hist_q[j] <= '0;
      kept_q <= '0;
    end else if (accept_run) begin
      if (kept_q != CNT_SAT) kept_q <= kept_q + 1'b1;
      hist_q[0] <= '{q: smp_q_i, i: smp_i_i};
      for (int unsigned j = 1; j < HIST; j++) hist_q[j] <= hist_q[j-1];
    end
  end

  // Direct sums from the definitions, for the frame whose newest sample is
  // hist_q[base]: P over k = max(t0, n-W+1) .. n of x[k] conj(x[k-L]), R over
  // k = max(t0, n-WR+1) .. n of |x[k]|^2; since_t0 = n - t0 (saturating).
  typedef struct packed {
    acc_t p_re;
    acc_t p_im;
    acc_t r;
  } sums_t;

  // One real product. Samples lie in the proof's range (m_sample_range, and
  // a_inv_hist_range for the kept ones), so their low SMP_BITS bits carry them.
  // The sums of the proof's range fit SUM_W bits; they are sign-extended to the
  // accumulator width for the comparison.
  localparam int unsigned SUM_W = 2 * SMP_BITS + $clog2(2 * WIN_MAX) + 2;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t prod(input logic signed [SAMPLE_W-1:0] x,
                                input logic signed [SAMPLE_W-1:0] y);
    logic signed [  SMP_BITS-1:0] x_low;
    logic signed [  SMP_BITS-1:0] y_low;
    logic signed [2*SMP_BITS-1:0] p;
    x_low = x[SMP_BITS-1:0];
    y_low = y[SMP_BITS-1:0];
    p     = (2 * SMP_BITS)'(x_low) * (2 * SMP_BITS)'(y_low);
    return sum_t'(p);
  endfunction

  function automatic sums_t direct_sums(input int unsigned base, input logic fine,
                                        input logic [CNT_W-1:0] since_t0);
    sums_t sums;
    sum_t p_re;
    sum_t p_im;
    sum_t r;
    int unsigned lag;
    int unsigned win;
    int unsigned wr;
    smp_t a;
    smp_t b;
    lag  = fine ? FINE_LAG : C_LAG;
    win  = fine ? FINE_WIN : C_WIN;
    wr   = fine ? F_WR : C_WR;
    p_re = '0;
    p_im = '0;
    r    = '0;
    for (int unsigned j = 0; j < WIN_MAX; j++) begin
      a = hist_q[base+j];
      b = hist_q[base+j+lag];
      if (j < win && j <= 32'(since_t0)) begin
        p_re = p_re + prod(a.i, b.i) + prod(a.q, b.q);
        p_im = p_im + prod(a.q, b.i) - prod(a.i, b.q);
      end
      if (j < wr && j <= 32'(since_t0)) begin
        r = r + prod(a.i, a.i) + prod(a.q, a.q);
      end
    end
    sums.p_re = acc_t'(p_re);
    sums.p_im = acc_t'(p_im);
    sums.r    = acc_t'(r);
    return sums;
  endfunction

  // Context of the newest running frame and of the one before it.
  logic             new_valid_q;
  logic             new_fine_q;
  logic             new_restart_q;
  logic [CNT_W-1:0] new_since_t0_q;
  logic [IDX_W-1:0] new_idx_q;
  logic             old_valid_q;
  logic             old_fine_q;
  logic [CNT_W-1:0] old_since_t0_q;
  logic [IDX_W-1:0] old_idx_q;
  logic [      5:0] new_cycle_q;  // frame cycle of the newest frame, saturating

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_valid_q <= 1'b0;
      old_valid_q <= 1'b0;
      new_cycle_q <= '1;
    end else if (arm_i) begin
      new_valid_q <= 1'b0;
      old_valid_q <= 1'b0;
      new_cycle_q <= '1;
    end else if (accept_run) begin
      new_valid_q <= 1'b1;
      old_valid_q <= new_valid_q;
      new_cycle_q <= 6'd1;
    end else if (new_cycle_q != '1) begin
      new_cycle_q <= new_cycle_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_run) begin
      new_fine_q     <= frame_fine;
      new_restart_q  <= restart;
      new_since_t0_q <= frame_since_t0;
      new_idx_q      <= next_idx_q;
      old_fine_q     <= new_fine_q;
      old_since_t0_q <= new_since_t0_q;
      old_idx_q      <= new_idx_q;
    end
  end

  sums_t new_sums;
  sums_t old_sums;

  assign new_sums = direct_sums(0, new_fine_q, new_since_t0_q);
  assign old_sums = direct_sums(1, old_fine_q, old_since_t0_q);

  // ---------------------------------------------------------------- properties
  // At every result, P and R are the direct sums of its frame (the newest frame,
  // or the one before when the next has already started), in its configuration.
  logic  res_new;
  logic  res_old;
  sums_t res_sums;

  assign res_new  = new_valid_q && (res.idx == new_idx_q) && (new_cycle_q == 6'(SLOT_RESULT));
  assign res_old  = old_valid_q && (res.idx == old_idx_q) && (new_cycle_q < 6'(SLOT_RESULT));
  assign res_sums = res_new ? new_sums : old_sums;

  a_result_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !res.valid || res_new || res_old);
  a_result_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      !res.valid || (res.fine == (res_new ? new_fine_q : old_fine_q)));
  a_p_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      !res.valid || ((res.p_re == res_sums.p_re) && (res.p_im == res_sums.p_im)));
  a_r_direct :
  assert property (@(posedge clk) disable iff (!rst_n) !res.valid || (res.r == res_sums.r));

  // ---------------------------------------------------------------- strengthening
  // The ring holds the kept samples of this capture at their addresses.
  for (genvar j = 0; j < DEPTH - 1; j++) begin : g_ring
    a_inv_ring :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(32'(kept_q) > j) || (j >= HIST) || !new_valid_q || ((j == 0) && (new_cycle_q < 6'd5))
        || (ring_q[DEPTH_W'(new_idx_q) - DEPTH_W'(j)] == hist_q[j]));
  end

  for (genvar j = 0; j < HIST; j++) begin : g_hist
    a_inv_hist_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_range(
        hist_q[j].i
    ) && in_range(
        hist_q[j].q
    ));
  end

  // The kept samples and the two frame contexts agree with the counters: while
  // the frames run every accepted sample is kept, and consecutive frames share
  // their window unless the newer one restarts it.
  a_inv_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (new_valid_q == (kept_q != '0)) && (kept_q <= since_arm_q)
      && (!run_q || (kept_q == since_arm_q))
      && (!run_q || !new_valid_q || ((next_idx_q == new_idx_q + 1'b1)
          && (cfg_fine_q == new_fine_q)
          && (since_t0_q == ((new_since_t0_q == CNT_SAT) ? CNT_SAT : new_since_t0_q + 1'b1)))));
  // t0 is never before the arm point, and samples before it are zero.
  a_inv_t0_after_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
      (since_t0_q <= since_arm_q)
      && (!new_valid_q || (new_since_t0_q < kept_q) || (kept_q == CNT_SAT))
      && (!old_valid_q || (old_since_t0_q < kept_q - 1'b1) || (kept_q == CNT_SAT)));
  for (genvar j = 0; j < HIST; j++) begin : g_zero
    a_inv_hist_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
        (32'(kept_q) > j) || (kept_q == CNT_SAT) || (hist_q[j] == '0));
  end
  a_inv_contexts :
  assert property (@(posedge clk) disable iff (!rst_n)
      !new_valid_q || ((new_restart_q == (new_since_t0_q == '0))
      && (old_valid_q == (kept_q > 1))
      && (!old_valid_q || (old_idx_q == new_idx_q - 1'b1))
      && (!old_valid_q || new_restart_q || ((new_fine_q == old_fine_q)
          && (new_since_t0_q == ((old_since_t0_q == CNT_SAT) ? CNT_SAT : old_since_t0_q + 1'b1))))));

  // The scheduler's configuration, pending restart and fill counters.
  a_inv_sched :
  assert property (@(posedge clk) disable iff (!rst_n) (u_sched.cfg_fine_q == cfg_fine_q)
      && (u_sched.pending_valid_q == pend_q) && (u_sched.since_arm_q == since_arm_q)
      && (u_sched.since_t0_q == since_t0_q)
      && (!pend_q || ((u_sched.pending_idx_q == pend_idx_q) && (u_sched.pending_fine_q == pend_fine_q))));
  a_inv_pending_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_q && (since_arm_q == '0)));

  // Accumulators between frames: the sums of the newest frame from its cycle 11
  // (R) or 15 (P) on; before its first product lands (R in cycle 3, P in 5), the
  // sums of the frame before, unless it restarts them.
  a_inv_r_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !new_valid_q || (new_cycle_q < 6'd11) || (u_corr.r_q == new_sums.r));
  a_inv_p_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !new_valid_q || (new_cycle_q < 6'd15)
      || ((u_corr.p_re_q == new_sums.p_re) && (u_corr.p_im_q == new_sums.p_im)));
  a_inv_r_before :
  assert property (@(posedge clk) disable iff (!rst_n)
      !new_valid_q || new_restart_q || (new_cycle_q > 6'd3) || (u_corr.r_q == old_sums.r));
  a_inv_p_before :
  assert property (@(posedge clk) disable iff (!rst_n)
      !new_valid_q || new_restart_q || (new_cycle_q > 6'd5)
      || ((u_corr.p_re_q == old_sums.p_re) && (u_corr.p_im_q == old_sums.p_im)));

endmodule

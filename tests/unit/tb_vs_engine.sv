// Unit test of the correlation engine: vs_slot_sched, vs_mul, vs_corr and vs_ring_ram
// wired as at the top level, against direct window sums formed in the bench from the
// specification, sections "Sample frame and slot table" and "Bit-true arithmetic".
// The bench plays the front end, the detector (run, restart, thK) and the readout.

module tb_vs_engine;
  import vs_pkg::*;
  import tb_rand_pkg::*;

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  // Geometry and scaling as the specification states them ("Configuration",
  // "Bit-true arithmetic"), not taken from the package; the run stops if the
  // shipped configuration differs.
  localparam int COARSE_LAG = 64;
  localparam int COARSE_WIN = 64;
  localparam int COARSE_WR = 128;  // coarse energy window, L + W
  localparam int FINE_LAG = 512;
  localparam int FINE_WIN = 1024;
  localparam int FINE_WR = 1024;  // fine energy window, W
  localparam int DEPTH = 4096;
  localparam int PACE = 16;
  localparam int SPEC_FINE_SHIFT = 3;
  localparam int SPEC_K_Q = 1686;
  localparam longint RSC_BOUND = 64'd1 << 30;  // R_scaled at most 2^30, both configurations
  localparam longint COARSE_R_OLD_BOUND = 64'd1 << 29;  // R over 64 samples at most
  localparam longint THR_BOUND = 64'd1 << 41;
  localparam int SLOW_GAP_MAX = 60;
  localparam int HIST = 8192;  // bench sample history, more than fine_win + fine_lag
  localparam longint IDX_WRAP = 64'd1 << IDX_W;
  localparam int SMP_MIN = -(1 << (SAMPLE_W - 1));
  localparam int SMP_MAX = (1 << (SAMPLE_W - 1)) - 1;

  // Frame cycles of the slot table.
  localparam int CYC_READ_A = 1;
  localparam int CYC_WRITE = 4;
  localparam int CYC_MUL_FIRST = 2;
  localparam int CYC_LEAVE_FIRST = 8;
  localparam int CYC_LEAVE_LAST = 13;
  localparam int CYC_MUL_LAST = 16;
  localparam int CYC_R_HELD = 11;  // R(n) in the accumulator from this cycle
  localparam int CYC_RESULT = 18;  // result(n) presented
  localparam int CYC_DECIDE = 36;  // the detector's restart command
  localparam int RESTART_LEAD = 3;  // a decision on n restarts at n + 3
  localparam int R_CHUNK_W = 11;  // R_scaled chunks of the threshold products
  localparam int RD_LATENCY = 2;  // readout data two clocks after the grant
  localparam int RD_GRANT_MAX_WAIT = 16;

  // Run length and what must have been exercised by the end.
  localparam longint MIN_SAMPLES = 100_000;
  localparam longint TARGET_SAMPLES = 140_000;
  localparam longint WATCHDOG_CLOCKS = 12_000_000;
  localparam int MAX_REPORTED = 30;
  localparam longint unsigned DEFAULT_SEED = 64'h0e1d_9e5e_ed00_0002;

  typedef enum int {
    RATE_EXACT,  // one sample every 16 clocks
    RATE_SLOW,   // random gaps 16 .. 60
    RATE_MIXED   // mostly 16, now and then slower
  } rate_e;

  typedef enum int {
    DM_UNIFORM,
    DM_RAILS,    // each component a rail half the time
    DM_CORNER,   // constant -2048 - 2048j: largest R and P
    DM_FLIP,     // full scale, sign flipped every lag: most negative P
    DM_ZERO,
    DM_SMALL,
    DM_COUNT
  } data_mode_e;

  typedef enum int {
    RD_IDLE,
    RD_REQ,
    RD_WAIT
  } rd_state_e;

  // Per-cycle tables of a frame: RAM slots 1 .. 4, multiplier slots 2 .. 16.
  typedef logic [ADDR_W-1:0] ram_addr_table_t[CYC_WRITE+1];
  typedef bit ram_flag_table_t[CYC_WRITE+1];
  typedef int mul_opd_table_t[CYC_MUL_LAST+1];
  typedef bit mul_flag_table_t[CYC_MUL_LAST+1];

  // One running frame and everything the slot table and the sums say about it.
  class frame_c;
    longint                       t_start;
    longint                       gap;  // clocks since the previous running frame
    longint                       n;  // samples since arm
    longint                       t0;  // restart index of the sums it belongs to
    logic            [ IDX_W-1:0] idx;
    bit                           fine;
    bit                           p_leave;  // P's leaving term: n - W >= t0
    bit                           r_leave;  // R's leaving term: n - WR >= t0
    bit                           mask_a;
    bit                           mask_c;
    ram_addr_table_t              ram_addr;
    ram_flag_table_t              ram_must;  // read required: its operand is used
    logic            [WORD_W-1:0] wdata;
    mul_opd_table_t               op_a;
    mul_opd_table_t               op_b;
    mul_flag_table_t              op_care;  // operands checked: their product is used
    longint                       p_re;
    longint                       p_im;
    longint                       r;
    longint                       r_scaled;
    longint                       th_r;
  endclass

  logic                      clk;
  logic                      rst_n;
  logic                      arm;
  logic                      run;
  vs_smp_t                   smp;
  vs_restart_t               restart;
  logic          [THK_W-1:0] thk;
  vs_rd_req_t                rd_req;
  logic                      rd_ready;
  vs_rd_rsp_t                rd_rsp;
  vs_ram_req_t               ram_req;
  vs_ram_rsp_t               ram_rsp;
  vs_mul_req_t               mul_req;
  vs_mul_rsp_t               mul_rsp;
  vs_frame_end_t             frame_end;
  vs_corr_res_t              res;
  logic signed   [ACC_W-1:0] r_acc;

  vs_ring_ram #(
      .CFG      (CFG),
      .RAM_REQ_T(vs_ram_req_t),
      .RAM_RSP_T(vs_ram_rsp_t)
  ) u_ring_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(ram_req),
      .rsp_o(ram_rsp)
  );

  vs_mul #(
      .MUL_REQ_T(vs_mul_req_t),
      .MUL_RSP_T(vs_mul_rsp_t)
  ) u_mul (
      .clk    (clk),
      .rst_n  (rst_n),
      .flush_i(arm),
      .req_i  (mul_req),
      .rsp_o  (mul_rsp)
  );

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
  ) u_slot_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm),
      .run_i      (run),
      .smp_i      (smp),
      .restart_i  (restart),
      .thk_i      (thk),
      .r_acc_i    (r_acc),
      .ram_req_o  (ram_req),
      .ram_rsp_i  (ram_rsp),
      .mul_req_o  (mul_req),
      .rd_req_i   (rd_req),
      .rd_ready_o (rd_ready),
      .rd_rsp_o   (rd_rsp),
      .frame_end_o(frame_end)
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------- bench state
  tb_rand rng;  // built from the seed at the start of the run
  longint cyc = 0;  // number of the last rising edge
  int errors = 0;
  bit in_reset = 1'b1;
  int unsigned reset_edges = 0;

  // sample history since arm and the bench's copy of the ring
  int hist_i[HIST];
  int hist_q[HIST];
  logic [WORD_W-1:0] ring_copy[DEPTH];
  bit ring_known[DEPTH];

  // capture state as the detector and scheduler see it
  frame_c frames[$];
  longint n_next = 0;
  bit cur_fine = 1'b0;
  longint cur_t0 = 0;
  bit rs_pend_valid = 1'b0;
  longint rs_pend_at;
  bit rs_pend_fine;
  bit rs_sched_valid = 1'b0;
  longint rs_sched_clock;
  longint rs_sched_at;
  bit rs_sched_fine;
  longint prev_run_start = -1000;

  // driver state
  longint drv_count = 0;
  longint next_smp_clock = 0;
  longint last_smp_clock = -1000;
  longint arm_clock = -1000;
  logic [THK_W-1:0] next_thk = '0;
  rate_e rate_mode = RATE_EXACT;
  data_mode_e data_mode = DM_UNIFORM;
  int seg_left = 0;
  int flip_period = 64;
  bit samples_on = 1'b0;
  bit arm_req = 1'b0;
  bit arm_with_sample = 1'b0;
  bit drop_req = 1'b0;
  int unsigned restart_ppm = 0;  // per result, parts per million
  int unsigned fine_permille = 500;
  int unsigned restart_extra_max = 0;  // restart at n + 3 + up to this many
  bit force_fine_restart = 1'b0;
  int unsigned rd_permille = 0;  // per clock, start of a readout read

  // readout
  rd_state_e rd_state = RD_IDLE;
  longint rd_since;
  longint rd_grant_clock = -1000;
  logic [ADDR_W-1:0] rd_grant_addr;
  logic [WORD_W-1:0] rd_exp_data;
  bit rd_exp_known;

  // counts: every check and every case must have run
  longint samples_total = 0;
  longint nonrun_samples = 0;
  longint frames_run = 0;
  longint frames_cancelled = 0;
  longint frames_reset = 0;
  longint results_missing = 0;  // missing results, optional ones in the arm clock included
  longint results_checked = 0;
  longint results_coarse = 0;
  longint results_fine = 0;
  longint results_coarse_full = 0;
  longint results_fine_full = 0;
  longint results_fine_mask_a = 0;
  longint results_fine_mask_c = 0;
  longint results_wrapped = 0;
  longint results_back_to_back = 0;
  longint results_slow = 0;
  longint results_big = 0;
  longint results_negative = 0;
  longint results_coarse_p_only = 0;  // coarse, P leaving but R not yet (64 <= n - t0 < 128)
  longint results_coarse_r_big = 0;  // coarse R above 2^29: more than 64 samples of energy
  longint results_coarse_wr_edge = 0;  // coarse n - t0 = 127 or 128
  longint bound_checks = 0;
  longint ram_checks = 0;
  longint mul_checks = 0;
  longint racc_checks = 0;
  longint rail_samples = 0;
  int restarts_fine = 0;
  int restarts_coarse = 0;
  int arms = 0;
  int arm_samples = 0;
  int arms_in_flight = 0;
  int arm_at_cycle[CYC_RESULT+1];  // arms while a running frame is in this cycle
  int arms_pending = 0;  // arms with a restart pending in the scheduler
  int arms_scheduled = 0;  // arms with a restart decided, not yet sent
  int first_after_arm = 0;
  int resets = 0;
  int resets_in_flight = 0;
  int drops = 0;
  longint rd_grants = 0;
  longint rd_checked = 0;
  longint rd_frozen = 0;

  // ---------------------------------------------------------------- helpers
  function automatic void fail(string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", cyc, msg);
    if (errors == MAX_REPORTED) $display("(further errors not shown)");
    if (errors >= 1000) begin
      $display("TEST FAILED: %0d errors, stopping", errors);
      $fatal(1);
    end
  endfunction

  function automatic longint sx_acc(logic [ACC_W-1:0] value);
    return longint'({{(64 - ACC_W) {value[ACC_W-1]}}, value});
  endfunction

  function automatic int sx_smp(logic [SAMPLE_W-1:0] value);
    return int'({{(32 - SAMPLE_W) {value[SAMPLE_W-1]}}, value});
  endfunction

  function automatic int hist_i_at(longint j);  // x[j] = 0 for j < 0
    return (j < 0) ? 0 : hist_i[int'(j%HIST)];
  endfunction

  function automatic int hist_q_at(longint j);
    return (j < 0) ? 0 : hist_q[int'(j%HIST)];
  endfunction

  function automatic int rand_component();
    return int'(rng.below(1 << SAMPLE_W)) + SMP_MIN;
  endfunction

  function automatic int rail_or_random();
    int unsigned choice;
    choice = rng.below(4);
    case (choice)
      0: return SMP_MIN;
      1: return SMP_MAX;
      default: return rand_component();
    endcase
  endfunction

  task automatic gen_sample(output int si, output int sq);
    if (seg_left <= 0) begin
      data_mode   = data_mode_e'(rng.below(DM_COUNT));
      seg_left    = 50 + rng.below(3000);
      flip_period = (rng.below(2) == 1) ? COARSE_LAG : FINE_LAG;
      if (rng.below(3) == 0) data_mode = DM_UNIFORM;
    end
    seg_left--;
    case (data_mode)
      DM_RAILS: begin
        si = rail_or_random();
        sq = rail_or_random();
      end
      DM_CORNER: begin
        si = SMP_MIN;
        sq = SMP_MIN;
      end
      DM_FLIP: begin
        bit negative = ((drv_count / flip_period) % 2) == 1;
        si = negative ? SMP_MIN : SMP_MAX;
        sq = negative ? SMP_MIN : SMP_MAX;
      end
      DM_ZERO: begin
        si = 0;
        sq = 0;
      end
      DM_SMALL: begin
        si = int'(rng.below(7)) - 3;
        sq = int'(rng.below(7)) - 3;
      end
      default: begin
        si = rand_component();
        sq = rand_component();
      end
    endcase
  endtask

  function automatic int gap_clocks();
    case (rate_mode)
      RATE_EXACT: return PACE;
      RATE_SLOW: return PACE + int'(rng.below(SLOW_GAP_MAX - PACE + 1));
      default: return (rng.below(8) == 0) ? PACE + int'(rng.below(SLOW_GAP_MAX - PACE + 1)) : PACE;
    endcase
  endfunction

  function automatic logic [THK_W-1:0] gen_thk();
    int unsigned choice;
    int unsigned thresh = rng.below(256);
    choice = rng.below(8);
    case (choice)
      0: return '0;
      1: return THK_W'((255 * SPEC_K_Q) >> 8);
      default: return THK_W'((thresh * SPEC_K_Q) >> 8);
    endcase
  endfunction

  // A running frame has a table RAM slot (cycles 1 .. 4) in clock t.
  function automatic bit ram_slot_in(longint t);
    foreach (frames[k]) begin
      longint c = t - frames[k].t_start;
      if (c >= CYC_READ_A && c <= CYC_WRITE) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string config_name(bit fine);
    return fine ? "fine" : "coarse";
  endfunction

  function automatic bit pair_matches(int a, int b, int exp_a, int exp_b);
    return (a == exp_a && b == exp_b) || (a == exp_b && b == exp_a);
  endfunction

  // ---------------------------------------------------------------- expected frame
  function automatic frame_c build_frame(longint t, longint n, logic [IDX_W-1:0] idx);
    frame_c f = new;
    int lag;
    int win;
    int wr;
    int s_i;
    int s_q;
    int a_i;
    int a_q;
    int b_i;
    int b_q;
    int c_i;
    int c_q;
    int e_i;
    int e_q;
    longint first;
    longint first_r;
    longint rsc;
    f.t_start = t;
    f.n = n;
    f.idx = idx;
    f.fine = cur_fine;
    f.t0 = cur_t0;
    lag = cur_fine ? FINE_LAG : COARSE_LAG;
    win = cur_fine ? FINE_WIN : COARSE_WIN;
    wr = cur_fine ? FINE_WR : COARSE_WR;
    f.p_leave = (n - win >= cur_t0);
    f.r_leave = (n - wr >= cur_t0);
    f.mask_a = (n - lag < 0);
    f.mask_c = (n - win - lag < 0);
    s_i = hist_i_at(n);
    s_q = hist_q_at(n);
    a_i = hist_i_at(n - lag);
    a_q = hist_q_at(n - lag);
    b_i = hist_i_at(n - win);
    b_q = hist_q_at(n - win);
    c_i = hist_i_at(n - win - lag);
    c_q = hist_q_at(n - win - lag);
    // E = x[n - WR], R's leaving sample: C in the coarse configuration, B in the fine
    e_i = hist_i_at(n - wr);
    e_q = hist_q_at(n - wr);
    // ring accesses of cycles 1 .. 4; a read whose operand is masked or whose
    // leaving term is inactive may be left out, but if issued it reads its address
    f.ram_addr[1] = ADDR_W'(n - lag);
    f.ram_addr[2] = ADDR_W'(n - win);
    f.ram_addr[3] = ADDR_W'(n - win - lag);
    f.ram_addr[CYC_WRITE] = ADDR_W'(n);
    f.ram_must[1] = !f.mask_a;
    f.ram_must[2] = f.p_leave;
    f.ram_must[3] = f.p_leave && !f.mask_c;
    f.wdata = {SAMPLE_W'(s_q), SAMPLE_W'(s_i)};
    // multiplier operands of cycles 2 .. 16 (the table's order; a pair in either order)
    for (int c = 0; c <= CYC_MUL_LAST; c++) begin
      f.op_a[c] = 0;
      f.op_b[c] = 0;
      f.op_care[c] = (c >= CYC_MUL_FIRST);
    end
    f.op_a[2]  = s_i;
    f.op_b[2]  = s_i;
    f.op_a[3]  = s_q;
    f.op_b[3]  = s_q;
    f.op_a[4]  = s_i;
    f.op_b[4]  = a_i;
    f.op_a[5]  = s_q;
    f.op_b[5]  = a_q;
    f.op_a[6]  = s_q;
    f.op_b[6]  = a_i;
    f.op_a[7]  = s_i;
    f.op_b[7]  = a_q;
    f.op_a[8]  = e_i;
    f.op_b[8]  = e_i;
    f.op_a[9]  = e_q;
    f.op_b[9]  = e_q;
    f.op_a[10] = b_i;
    f.op_b[10] = c_i;
    f.op_a[11] = b_q;
    f.op_b[11] = c_q;
    f.op_a[12] = b_q;
    f.op_b[12] = c_i;
    f.op_a[13] = b_i;
    f.op_b[13] = c_q;
    // E products (cycles 8, 9) carry R's leaving term, B * C (10 .. 13) P's
    for (int c = CYC_LEAVE_FIRST; c <= CYC_LEAVE_LAST; c++)
    f.op_care[c] = (c < CYC_LEAVE_FIRST + 2) ? f.r_leave : f.p_leave;
    // direct sums: P over k = max(t0, n-W+1) .. n, R over k = max(t0, n-WR+1) .. n
    f.p_re = 0;
    f.p_im = 0;
    f.r = 0;
    first = (n - win + 1 > cur_t0) ? n - win + 1 : cur_t0;
    first_r = (n - wr + 1 > cur_t0) ? n - wr + 1 : cur_t0;
    for (longint k = first; k <= n; k++) begin
      int k_i = hist_i_at(k);
      int k_q = hist_q_at(k);
      int l_i = hist_i_at(k - lag);
      int l_q = hist_q_at(k - lag);
      f.p_re += longint'(k_i * l_i + k_q * l_q);
      f.p_im += longint'(k_q * l_i - k_i * l_q);
    end
    for (longint k = first_r; k <= n; k++) begin
      int k_i = hist_i_at(k);
      int k_q = hist_q_at(k);
      f.r += longint'(k_i * k_i + k_q * k_q);
    end
    rsc = cur_fine ? (f.r >>> SPEC_FINE_SHIFT) : f.r;
    f.r_scaled = rsc;
    f.th_r = longint'(thk) * rsc;
    f.op_a[14] = int'(thk);
    f.op_b[14] = int'((rsc >> (2 * R_CHUNK_W)) & ((1 << R_CHUNK_W) - 1));
    f.op_a[15] = int'(thk);
    f.op_b[15] = int'((rsc >> R_CHUNK_W) & ((1 << R_CHUNK_W) - 1));
    f.op_a[16] = int'(thk);
    f.op_b[16] = int'(rsc & ((1 << R_CHUNK_W) - 1));
    return f;
  endfunction

  // ---------------------------------------------------------------- driver (falling edge)
  task automatic drive_sample(longint t);
    int si;
    int sq;
    gen_sample(si, sq);
    smp.valid = 1'b1;
    smp.idx = IDX_W'(drv_count);
    smp.i = SAMPLE_W'(si);
    smp.q = SAMPLE_W'(sq);
    drv_count++;
    last_smp_clock = t;
  endtask

  function automatic logic [ADDR_W-1:0] pick_rd_addr();
    if (rng.below(2) == 1) return ADDR_W'(drv_count - 1 - longint'(rng.below(2 * FINE_WIN)));
    return ADDR_W'(rng.below(DEPTH));
  endfunction

  always @(negedge clk) begin
    longint t;
    t = cyc + 1;  // the clock being prepared
    smp.valid = 1'b0;
    smp.idx = IDX_W'(rng.next64());
    smp.i = SAMPLE_W'(rng.next64());
    smp.q = SAMPLE_W'(rng.next64());
    restart.valid = 1'b0;
    restart.fine = rng.below(2) == 1;
    restart.at_idx = IDX_W'(rng.next64());
    arm = 1'b0;
    if (!rst_n || in_reset) begin
      run = 1'b0;
      rd_req.valid = 1'b0;
      rd_req.addr = ADDR_W'(rng.next64());
      drv_count = 0;
      next_smp_clock = t + 1;
    end else begin
      if (cyc == arm_clock) begin
        run = 1'b1;  // SEARCH from the clock after the arm pulse
        thk = next_thk;
      end
      if (drop_req) begin
        run = 1'b0;
        drop_req = 1'b0;
      end
      if (arm_req && rd_state == RD_IDLE && (!arm_with_sample || !samples_on || t >= next_smp_clock)) begin
        arm = 1'b1;
        arm_req = 1'b0;
        arm_clock = t;
        next_thk = gen_thk();
        // a sample presented in the arm clock belongs to the old capture
        if (arm_with_sample && samples_on) drive_sample(t);
        drv_count = 0;
        next_smp_clock = t + 1 + ((rng.below(2) == 1) ? 0 : longint'(rng.below(40)));
      end else if (samples_on && t >= next_smp_clock) begin
        drive_sample(t);
        next_smp_clock = t + gap_clocks();
      end
      if (rs_sched_valid && rs_sched_clock == t && !arm) begin
        restart.valid  = 1'b1;
        restart.fine   = rs_sched_fine;
        restart.at_idx = IDX_W'(rs_sched_at);
      end
      case (rd_state)
        RD_IDLE: begin
          rd_req.valid = 1'b0;
          rd_req.addr  = ADDR_W'(rng.next64());
          if (!arm_req && !arm && rng.below(1000) < rd_permille) begin
            rd_req.valid = 1'b1;
            rd_req.addr = pick_rd_addr();
            rd_state = RD_REQ;
            rd_since = t;
          end
        end
        RD_REQ: ;  // hold until granted
        default: begin
          rd_req.valid = 1'b0;
          rd_req.addr  = ADDR_W'(rng.next64());
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- checker (rising edge)
  task automatic check_result(frame_c f, bit optional);
    longint got_re;
    longint got_im;
    longint got_r;
    if (res.valid !== 1'b1) begin
      if (!optional) fail($sformatf("no result for sample %0d (frame cycle %0d)", f.n, CYC_RESULT));
      results_missing++;
      return;
    end
    if (res.idx !== f.idx || res.fine !== f.fine)
      fail($sformatf(
           "result idx %0d fine %0d, expected idx %0d fine %0d", res.idx, res.fine, f.idx, f.fine));
    got_re = sx_acc(res.p_re);
    got_im = sx_acc(res.p_im);
    got_r  = sx_acc(res.r);
    if (got_re != f.p_re || got_im != f.p_im || got_r != f.r)
      fail({
           $sformatf("sample %0d (%s, t0 %0d): ", f.n, config_name(f.fine), f.t0),
           $sformatf("P = (%0d, %0d) R = %0d, ", got_re, got_im, got_r),
           $sformatf("direct sum P = (%0d, %0d) R = %0d", f.p_re, f.p_im, f.r)
           });
    if (64'(res.r_scaled) != f.r_scaled)
      fail($sformatf("sample %0d: R_scaled %0d, expected %0d", f.n, res.r_scaled, f.r_scaled));
    if (64'(res.th_r) != f.th_r)
      fail($sformatf("sample %0d: thR %0d, expected %0d (thK %0d)", f.n, res.th_r, f.th_r, thk));
    // the specification's bounds, on the direct sums and on what the block presents
    bound_checks++;
    if (f.r_scaled > RSC_BOUND || 64'(res.r_scaled) > RSC_BOUND)
      fail($sformatf(
           "sample %0d: R_scaled %0d (direct %0d) above 2^30", f.n, res.r_scaled, f.r_scaled));
    if (f.th_r >= THR_BOUND)
      fail($sformatf("sample %0d: direct thR %0d not below 2^41", f.n, f.th_r));
    if (frame_end.valid !== 1'b1 || frame_end.idx !== f.idx || frame_end.fine !== f.fine)
      fail($sformatf(
           "frame_end_o valid %0b idx %0d fine %0d in cycle 18 of sample %0d",
           frame_end.valid,
           frame_end.idx,
           frame_end.fine,
           f.n
           ));
    results_checked++;
    if (f.fine) results_fine++;
    else results_coarse++;
    if (f.r_leave && !f.mask_c) begin
      if (f.fine) results_fine_full++;
      else results_coarse_full++;
    end
    if (f.fine && f.mask_a) results_fine_mask_a++;
    if (f.fine && f.p_leave && f.mask_c) results_fine_mask_c++;
    if (!f.fine && f.p_leave && !f.r_leave) results_coarse_p_only++;
    if (!f.fine && f.r > COARSE_R_OLD_BOUND) results_coarse_r_big++;
    if (!f.fine && (f.n - f.t0 == COARSE_WR - 1 || f.n - f.t0 == COARSE_WR))
      results_coarse_wr_edge++;
    if (f.n >= IDX_WRAP) results_wrapped++;
    if (f.r >= (64'd1 << 32) || f.p_re >= (64'd1 << 32)) results_big++;
    if (f.p_re <= -(64'd1 << 28)) results_negative++;
  endtask

  task automatic check_clock();
    longint t = cyc;
    bit arm_now = arm;
    frame_c ram_owner = null;
    frame_c mul_owner = null;
    frame_c res_owner = null;
    bit rd_grant_prev = (rd_grant_clock == t - 1);
    longint got_r;
    int got_a;
    int got_b;
    bit decide;
    foreach (frames[k]) begin
      longint c = t - frames[k].t_start;
      if (c >= CYC_READ_A && c <= CYC_WRITE) ram_owner = frames[k];
      if (c >= CYC_MUL_FIRST && c <= CYC_MUL_LAST) mul_owner = frames[k];
      if (c == CYC_RESULT) res_owner = frames[k];
      // R(n) is held in the accumulator from cycle 11 on
      if (!arm_now && c >= CYC_R_HELD && c <= CYC_RESULT) begin
        racc_checks++;
        got_r = sx_acc(r_acc);
        if (got_r != frames[k].r)
          fail($sformatf(
               "r_acc_o %0d in cycle %0d of sample %0d, expected R = %0d",
               got_r,
               c,
               frames[k].n,
               frames[k].r
               ));
      end
    end

    // ring port: the table's reads and write, readout reads in free clocks only
    if (!arm_now) begin
      if (ram_owner != null) begin
        int c = int'(t - ram_owner.t_start);
        ram_checks++;
        if (rd_grant_prev)
          fail($sformatf("readout read collides with RAM slot %0d of sample %0d", c, ram_owner.n));
        if (c == CYC_WRITE) begin
          if (ram_req.valid !== 1'b1 || ram_req.write !== 1'b1 || ram_req.addr !== ram_owner.ram_addr[c] ||
              ram_req.wdata !== ram_owner.wdata)
            fail($sformatf(
                 "cycle 4 of sample %0d: RAM valid %0b write %0b addr %0d data %h, expected write of %h at %0d",
                 ram_owner.n,
                 ram_req.valid,
                 ram_req.write,
                 ram_req.addr,
                 ram_req.wdata,
                 ram_owner.wdata,
                 ram_owner.ram_addr[c]
                 ));
        end else if (ram_req.valid === 1'b1) begin
          if (ram_req.write !== 1'b0 || ram_req.addr !== ram_owner.ram_addr[c])
            fail($sformatf(
                 "cycle %0d of sample %0d: RAM write %0b addr %0d, expected read of %0d",
                 c,
                 ram_owner.n,
                 ram_req.write,
                 ram_req.addr,
                 ram_owner.ram_addr[c]
                 ));
        end else if (ram_owner.ram_must[c]) begin
          fail($sformatf(
               "cycle %0d of sample %0d: no RAM read of %0d", c, ram_owner.n, ram_owner.ram_addr[c]
               ));
        end
      end else if (rd_grant_prev) begin
        if (ram_req.valid !== 1'b1 || ram_req.write !== 1'b0 || ram_req.addr !== rd_grant_addr)
          fail($sformatf(
               "readout read of %0d granted, RAM valid %0b write %0b addr %0d",
               rd_grant_addr,
               ram_req.valid,
               ram_req.write,
               ram_req.addr
               ));
      end else if (ram_req.valid !== 1'b0) begin
        fail($sformatf(
             "RAM access (write %0b addr %0d) in a clock with no table slot or grant",
             ram_req.write,
             ram_req.addr
             ));
      end
    end
    if (rd_grant_prev) begin  // the ring as it is in the read clock
      rd_exp_data  = ring_copy[rd_grant_addr];
      rd_exp_known = ring_known[rd_grant_addr];
    end

    // multiplier: one request per table slot, operands as in the table
    if (!arm_now) begin
      if (mul_owner != null) begin
        int c = int'(t - mul_owner.t_start);
        mul_checks++;
        got_a = sx_smp(mul_req.a);
        got_b = sx_smp(mul_req.b);
        if (mul_req.valid !== 1'b1)
          fail($sformatf("no multiplier request in cycle %0d of sample %0d", c, mul_owner.n));
        else if (mul_owner.op_care[c] && !pair_matches(
                got_a, got_b, mul_owner.op_a[c], mul_owner.op_b[c]
            ))
          fail($sformatf(
               "cycle %0d of sample %0d (%s): multiplier %0d * %0d, expected %0d * %0d",
               c,
               mul_owner.n,
               config_name(
                   mul_owner.fine
               ),
               got_a,
               got_b,
               mul_owner.op_a[c],
               mul_owner.op_b[c]
               ));
      end else if (mul_req.valid !== 1'b0) begin
        fail("multiplier request in a clock the table leaves free");
      end
    end

    // result(n) in cycle 18, exactly one per running frame
    if (res_owner != null) begin
      check_result(res_owner, arm_now);
      if (!arm_now && res.valid === 1'b1) begin
        if (res_owner.gap == PACE) results_back_to_back++;
        else results_slow++;
        // the detector's decision, sent in cycle 36
        decide = force_fine_restart || (rng.below(1_000_000) < restart_ppm);
        if (decide && !rs_sched_valid && !rs_pend_valid && res_owner.n >= cur_t0) begin
          rs_sched_valid = 1'b1;
          rs_sched_clock = res_owner.t_start + CYC_DECIDE;
          rs_sched_at = res_owner.n + RESTART_LEAD +
              ((rng.below(4) == 0) ? longint'(rng.below(restart_extra_max + 1)) : 0);
          rs_sched_fine = force_fine_restart || (rng.below(1000) < fine_permille);
          force_fine_restart = 1'b0;
        end
      end
    end else begin
      if (res.valid !== 1'b0)
        fail($sformatf("result (idx %0d) with no running frame in cycle 18", res.idx));
      if (frame_end.valid !== 1'b0)
        fail($sformatf("frame_end_o (idx %0d) with no running frame in cycle 18", frame_end.idx));
    end

    // the ring write of cycle 4 (uncertain in the arm clock)
    if (ram_owner != null && t - ram_owner.t_start == CYC_WRITE) begin
      ring_copy[ram_owner.ram_addr[CYC_WRITE]]  = ram_owner.wdata;
      ring_known[ram_owner.ram_addr[CYC_WRITE]] = !arm_now;
    end

    // readout data two clocks after the grant
    if (rd_grant_clock == t - RD_LATENCY) begin
      if (rd_rsp.valid !== 1'b1)
        fail($sformatf("no readout data %0d clocks after the grant", RD_LATENCY));
      else if (rd_exp_known) begin
        rd_checked++;
        if (rd_rsp.data !== rd_exp_data)
          fail($sformatf(
               "readout of %0d: %h, ring holds %h", rd_grant_addr, rd_rsp.data, rd_exp_data));
      end
      rd_state = RD_IDLE;
    end else if (rd_rsp.valid !== 1'b0) begin
      fail("readout data with no grant two clocks before");
    end

    // events of this clock
    if (arm_now) begin
      arms++;
      foreach (frames[k]) begin
        if (t - frames[k].t_start <= CYC_RESULT) arm_at_cycle[t-frames[k].t_start]++;
        if (t - frames[k].t_start < CYC_RESULT) begin
          frames_cancelled++;
          arms_in_flight++;
        end
      end
      if (rs_pend_valid) arms_pending++;
      if (rs_sched_valid) arms_scheduled++;
      frames.delete();
      if (smp.valid) arm_samples++;
      prev_run_start = -1000;
      n_next = 0;
      cur_fine = 1'b0;
      cur_t0 = 0;
      rs_pend_valid = 1'b0;
      rs_sched_valid = 1'b0;
    end else if (smp.valid) begin
      longint n = n_next;
      if (smp.idx !== IDX_W'(n)) fail("bench: sample index out of step");
      hist_i[int'(n%HIST)] = sx_smp(smp.i);
      hist_q[int'(n%HIST)] = sx_smp(smp.q);
      n_next++;
      samples_total++;
      if (n == 0 && t == arm_clock + 1) first_after_arm++;
      if (run) begin
        frame_c f;
        if (rs_pend_valid && rs_pend_at == n) begin
          cur_fine = rs_pend_fine;
          cur_t0 = n;
          rs_pend_valid = 1'b0;
          if (cur_fine) restarts_fine++;
          else restarts_coarse++;
        end
        f = build_frame(t, n, smp.idx);
        f.gap = t - prev_run_start;
        prev_run_start = t;
        frames.push_back(f);
        frames_run++;
        if (sx_smp(smp.i) inside {SMP_MIN, SMP_MAX} || sx_smp(smp.q) inside {SMP_MIN, SMP_MAX})
          rail_samples++;
      end else begin
        nonrun_samples++;
      end
    end
    if (restart.valid) begin
      rs_pend_valid = 1'b1;
      rs_pend_at = rs_sched_at;
      rs_pend_fine = rs_sched_fine;
      rs_sched_valid = 1'b0;
    end

    // readout grant: only if the next clock has no table RAM slot
    if (rd_state == RD_REQ && rd_req.valid) begin
      if (rd_ready === 1'b1) begin
        rd_grants++;
        if (ram_slot_in(t + 1)) fail("readout granted in the clock before a table RAM slot");
        if (!run) rd_frozen++;
        rd_grant_clock = t;
        rd_grant_addr = rd_req.addr;
        rd_state = RD_WAIT;
      end else if (!run && !ram_slot_in(t + 1)) begin
        fail("readout read not granted at once while no frame runs");
      end else if (t - rd_since > RD_GRANT_MAX_WAIT) begin
        fail($sformatf("readout read not granted in %0d clocks", RD_GRANT_MAX_WAIT));
        rd_state = RD_IDLE;
      end
    end

    // retire finished frames
    while (frames.size() > 0 && t - frames[0].t_start >= CYC_RESULT) void'(frames.pop_front());
  endtask

  always @(posedge clk) begin
    cyc = cyc + 1;
    if (cyc > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks without finishing", WATCHDOG_CLOCKS);
      $fatal(1);
    end
    if (!rst_n) begin
      if (reset_edges > 0 && (res.valid !== 1'b0 || frame_end.valid !== 1'b0 || ram_req.valid !== 1'b0 ||
                              mul_req.valid !== 1'b0 || rd_rsp.valid !== 1'b0))
        fail("a valid output is high in reset");
      reset_edges++;
    end else begin
      reset_edges = 0;
    end
    if (rst_n && !in_reset) check_clock();
  end

  // ---------------------------------------------------------------- sequencer
  task automatic forget_in_flight();
    foreach (frames[k]) begin
      if (cyc - frames[k].t_start < CYC_WRITE) ring_known[frames[k].ram_addr[CYC_WRITE]] = 1'b0;
      if (cyc - frames[k].t_start < CYC_RESULT) frames_reset++;
    end
    frames.delete();
    prev_run_start = -1000;
    n_next = 0;
    cur_fine = 1'b0;
    cur_t0 = 0;
    rs_pend_valid = 1'b0;
    rs_sched_valid = 1'b0;
    rd_state = RD_IDLE;
    rd_grant_clock = -1000;
    arm_req = 1'b0;
    drop_req = 1'b0;
  endtask

  task automatic wait_samples(longint count);
    longint target = samples_total + count;
    longint start = cyc;
    while (samples_total < target) begin
      @(posedge clk);
      if (cyc - start > count * (SLOW_GAP_MAX + 4) + 1000) begin
        $display("TEST FAILED: watchdog while waiting for %0d samples", count);
        $fatal(1);
      end
    end
  endtask

  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_arm(bit with_sample);
    longint start = cyc;
    arm_with_sample = with_sample;
    arm_req = 1'b1;
    while (arm_req) begin
      @(posedge clk);
      if (cyc - start > 1000) begin
        $display("TEST FAILED: watchdog while waiting to arm");
        $fatal(1);
      end
    end
  endtask

  // Run low until the next arm, as FROZEN lasts until arm in the block.
  task automatic do_drop_and_rearm(int nonrun_count);
    drop_req = 1'b1;
    drops++;
    wait_samples(nonrun_count);
    do_arm(rng.below(2) == 1);
  endtask

  // Asynchronous assertion inside a clock, release after a falling edge.
  task automatic do_reset_in_operation();
    int unsigned choice;
    @(posedge clk);
    choice = rng.below(4);
    case (choice)
      0: #1;
      1: #3;
      2: #7;
      default: #9;
    endcase
    resets++;
    if (frames.size() > 0) resets_in_flight++;
    in_reset = 1'b1;
    rst_n = 1'b0;
    forget_in_flight();
    repeat (2 + rng.below(5)) @(negedge clk);  // at least one rising edge in reset
    #1 rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic random_phase();
    int unsigned choice;
    longint length = 500 + longint'(rng.below(5000));
    rate_mode = rate_e'(rng.below(3));
    choice = rng.below(4);
    case (choice)
      0: restart_ppm = 0;
      1: restart_ppm = 250_000;
      2: restart_ppm = 20_000;
      default: restart_ppm = 2_000;
    endcase
    fine_permille = rng.below(1001);
    restart_extra_max = (rng.below(2) == 1) ? 0 : 40;
    rd_permille = rng.below(40);
    for (int part = 0; part < 2; part++) begin
      wait_samples(length / 3);
      phase_action();
    end
    wait_samples(length - 2 * (length / 3));
  endtask

  task automatic phase_action();
    int unsigned choice;
    choice = rng.below(7);
    case (choice)
      0: do_arm(1'b0);
      1: do_arm(1'b1);
      2: do_drop_and_rearm(20 + int'(rng.below(600)));
      3: begin
        do_reset_in_operation();
        wait_samples(10 + longint'(rng.below(200)));  // IDLE: paced, nothing runs
        do_arm(1'b0);
      end
      4: begin  // restarts right after arm, inside the arm masking
        do_arm(rng.below(2) == 1);
        force_fine_restart = (rng.below(2) == 1);
        restart_ppm = 250_000;
      end
      default: ;
    endcase
  endtask

  initial begin
    longint unsigned seed;
    string reasons;
    int phases;
    seed = DEFAULT_SEED;
    reasons = "";
    phases = 0;
    void'($value$plusargs("seed=%d", seed));
    rng = new((seed == 0) ? DEFAULT_SEED : seed);
    foreach (ring_known[a]) ring_known[a] = 1'b0;
    foreach (arm_at_cycle[c]) arm_at_cycle[c] = 0;
    foreach (hist_i[k]) begin
      hist_i[k] = 0;
      hist_q[k] = 0;
    end
    arm = 1'b0;
    run = 1'b0;
    smp = '0;
    restart = '0;
    rd_req = '0;
    thk = THK_W'(rng.next64());
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
    #1 in_reset = 1'b0;

    // IDLE after reset: samples are paced and counted, nothing runs, reads granted at once
    samples_on  = 1'b1;
    rate_mode   = RATE_SLOW;
    rd_permille = 30;
    wait_samples(300);
    // coarse at 16 clocks with restarts, then an arm mid-run with a sample in its clock
    rate_mode = RATE_EXACT;
    restart_ppm = 10_000;
    fine_permille = 500;
    rd_permille = 10;
    do_arm(1'b0);
    wait_samples(4000);
    do_arm(1'b1);
    rate_mode = RATE_SLOW;
    wait_samples(2000);
    // a long fine run: the index wraps, the fill counters saturate
    rate_mode   = RATE_EXACT;
    restart_ppm = 0;
    rd_permille = 3;
    do_arm(1'b0);
    force_fine_restart = 1'b1;
    wait_samples(IDX_WRAP + 2000);
    restart_ppm = 3_000;
    wait_samples(3000);
    // arms in every frame cycle, with restarts pending and in flight
    rate_mode   = RATE_EXACT;
    rd_permille = 2;
    for (int storm = 0; storm < 400; storm++) begin
      restart_ppm = 500_000;
      restart_extra_max = (storm % 2 == 0) ? 0 : 40;
      fine_permille = rng.below(1001);
      if (storm == 200) rate_mode = RATE_MIXED;
      do_arm(rng.below(4) == 0);
      if (rng.below(2) == 1) force_fine_restart = 1'b1;
      wait_clocks(1 + int'(rng.below(120)));
    end
    // random phases
    while (samples_total < TARGET_SAMPLES || phases < 20) begin
      random_phase();
      phases++;
    end
    samples_on  = 1'b0;
    rd_permille = 0;
    wait_clocks(200);

    // every check must have run
    if (samples_total < MIN_SAMPLES) reasons = {reasons, " too few samples;"};
    if (results_checked < MIN_SAMPLES * 8 / 10) reasons = {reasons, " too few results checked;"};
    if (frames_run != results_checked + results_missing + frames_cancelled + frames_reset)
      reasons = {
        reasons,
        $sformatf(
            " %0d running frames but %0d results, %0d missing, %0d cancelled by arm, %0d by reset;",
            frames_run,
            results_checked,
            results_missing,
            frames_cancelled,
            frames_reset
        )
      };
    if (results_coarse < 10_000 || results_fine < 10_000)
      reasons = {reasons, " too few results of one configuration;"};
    if (results_coarse_full < 5000 || results_fine_full < 5000)
      reasons = {reasons, " too few full windows;"};
    if (results_fine_mask_a < 100 || results_fine_mask_c < 100)
      reasons = {reasons, " too few fine results under the arm masking;"};
    if (results_wrapped < 1000) reasons = {reasons, " too few results after the index wrap;"};
    if (results_back_to_back < 50_000 || results_slow < 5000)
      reasons = {reasons, " too few results at 16 or at slower rates;"};
    if (results_big < 100 || results_negative < 100) reasons = {reasons, " too few extreme sums;"};
    if (results_coarse_p_only < 1000 || results_coarse_wr_edge < 20)
      reasons = {reasons, " too few coarse results with P leaving and R not yet;"};
    if (results_coarse_r_big < 100) reasons = {reasons, " too few coarse R above 2^29;"};
    if (bound_checks == 0) reasons = {reasons, " bound checks did not run;"};
    if (CFG.short_len != COARSE_LAG || CFG.fine_lag != FINE_LAG || CFG.fine_win != FINE_WIN ||
        CFG.depth != DEPTH || CFG.clks_per_sample != PACE)
      reasons = {reasons, " the package's default configuration is not the specification's;"};
    if (rail_samples < 1000) reasons = {reasons, " too few full-scale samples;"};
    if (restarts_fine < 50 || restarts_coarse < 50) reasons = {reasons, " too few restarts;"};
    if (arms < 10 || arm_samples < 2 || arms_in_flight < 5 || first_after_arm < 3)
      reasons = {reasons, " too few arm cases;"};
    if (arms_pending < 10 || arms_scheduled < 10)
      reasons = {reasons, " too few arms across a restart;"};
    // (cycle 0 is the sample presented in the arm clock itself, counted in arm_samples)
    for (int c = 1; c <= CYC_RESULT; c++) begin
      if (arm_at_cycle[c] < 3)
        reasons = {reasons, $sformatf(" too few arms in frame cycle %0d;", c)};
    end
    if (resets < 2 || resets_in_flight < 1) reasons = {reasons, " too few resets in operation;"};
    if (drops < 2 || nonrun_samples < 500) reasons = {reasons, " too few run-low periods;"};
    if (rd_checked < 500 || rd_frozen < 50) reasons = {reasons, " too few readout reads checked;"};
    if (ram_checks == 0 || mul_checks == 0 || racc_checks == 0)
      reasons = {reasons, " table checks did not run;"};
    $display("engine: %0d samples, %0d of them not running", samples_total, nonrun_samples);
    $display("engine: %0d results: %0d coarse, %0d fine; full windows %0d coarse, %0d fine",
             results_checked, results_coarse, results_fine, results_coarse_full, results_fine_full);
    $display("engine: %0d results after the index wrap, %0d at 16 clocks, %0d slower",
             results_wrapped, results_back_to_back, results_slow);
    $display("engine: restarts %0d fine, %0d coarse; %0d arms, %0d with a sample in the arm clock",
             restarts_fine, restarts_coarse, arms, arm_samples);
    $display("engine: %0d frames cancelled by arm, %0d first samples in the clock after the arm",
             frames_cancelled, first_after_arm);
    $display("engine: %0d arms with a restart pending, %0d with one decided but not sent",
             arms_pending, arms_scheduled);
    $display("engine: %0d resets (%0d with frames in flight), %0d run-low periods", resets,
             resets_in_flight, drops);
    $display("engine: %0d readout grants, %0d reads checked, %0d granted while not running",
             rd_grants, rd_checked, rd_frozen);
    $display("engine: %0d RAM, %0d multiplier, %0d accumulator checks", ram_checks, mul_checks,
             racc_checks);
    $display("engine: coarse %0d with P leaving and R not yet, %0d at n - t0 = 127 or 128,",
             results_coarse_p_only, results_coarse_wr_edge);
    $display("engine: %0d coarse R above 2^29, %0d bound checks", results_coarse_r_big,
             bound_checks);
    if (errors > 0) reasons = {reasons, $sformatf(" %0d check(s) failed;", errors)};
    if (reasons != "") begin
      $display("TEST FAILED:%s", reasons);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

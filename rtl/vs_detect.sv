// Detection state machine of volley-sync: threshold compare, coarse maximum search
// with time-out, fine window with edge rejection and boundary, offset estimate (one
// rotation, one vectoring), freeze post_extra samples after the window end, and the
// readout header. Bit-true to the specification, sections "Detection" and
// "Bit-true arithmetic"; frame cycles as in "Sample frame and slot table".

module vs_detect
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG = VS_CFG_DEFAULT,
    parameter type SMP_T = vs_smp_t,
    parameter type RES_T = vs_corr_res_t,
    parameter type RESTART_T = vs_restart_t,
    parameter type CREQ_T = vs_cordic_req_t,
    parameter type CRSP_T = vs_cordic_rsp_t,
    parameter type HDR_T = vs_hdr_t
) (
    input  logic                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                    arm_i,
    input  logic        [      7:0] thresh_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only valid and idx of the sample, and no unscaled R, are used here.
    input  SMP_T                    smp_i,
    input  logic                    clip_i,
    input  logic                    overrun_i,
    input  RES_T                    res_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    cordic_ready_i,
    input  CRSP_T                   cordic_rsp_i,
    output logic                    run_o,
    output RESTART_T                restart_o,
    output logic        [THK_W-1:0] thk_o,
    output CREQ_T                   cordic_req_o,
    output HDR_T                    hdr_o,
    output logic                    det_o,
    output logic                    sym_start_o,
    output logic signed [CFO_W-1:0] cfo_o,
    output logic                    cfo_valid_o,
    output logic                    frozen_o,
    output vs_state_e               state_o
);

  // ---------------------------------------------------------------- constants
  localparam int unsigned THRESH_W = 8;
  localparam int unsigned THK_PROD_W = THRESH_W + THK_W;  // thresh * K_Q before >> 8
  // (mag << shift) > thR is mag > (thR >> shift) for integers: the shift of the
  // frame's configuration is applied to thR at capture, off the decision path.
  localparam int unsigned CMP_SHIFT_MIN = (CMP_SHIFT_C < CMP_SHIFT_F) ? CMP_SHIFT_C : CMP_SHIFT_F;
  localparam int unsigned TH_CMP_W = THR_W - CMP_SHIFT_MIN;
  // Coarse angle to fine lag: the coarse phase is over short_len samples, the fine
  // one over fine_lag, so the coarse correction of the fine sum is 8 * thc.
  localparam int unsigned COARSE_TO_FINE_SHIFT = $clog2(CFG.fine_lag / CFG.short_len);
  localparam int unsigned CFO_EXT_W = CFO_W - ANG_W - COARSE_TO_FINE_SHIFT;
  localparam logic [IDX_W-1:0] IDX_ONE = IDX_W'(1);
  localparam logic [IDX_W-1:0] RESTART_AHEAD_IDX = IDX_W'(RESTART_AHEAD);
  localparam logic [IDX_W-1:0] MAX_SEARCH_IDX = IDX_W'(CFG.max_search);
  localparam logic [IDX_W-1:0] FINE_START_IDX = IDX_W'(CFG.fine_cand_start);
  localparam logic [IDX_W-1:0] FINE_LEN_IDX = IDX_W'(CFG.fine_cand_len);
  localparam logic [IDX_W-1:0] FINE_LAST_IDX = IDX_W'(CFG.fine_cand_len - 1);  // E - ws
  localparam logic [IDX_W-1:0] FREEZE_IDX = IDX_W'(CFG.fine_cand_len - 1 + CFG.post_extra);  // F - ws
  localparam logic [IDX_W-1:0] SYM_PERIOD_IDX = IDX_W'(CFG.fine_lag + CFG.cp_len);  // from B
  localparam logic [RSC_W-1:0] R_MIN = RSC_W'(CFG.r_min);
  localparam logic [IDX_W-1:0] COARSE_WR_IDX = IDX_W'(wr_coarse(CFG));
  localparam logic [IDX_W-1:0] FINE_WR_IDX = IDX_W'(wr_fine(CFG));
  localparam logic [NCAP_W-1:0] DEPTH_CAP = NCAP_W'(CFG.depth);
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'(CFG.depth - 1);  // ring of depth samples
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  // Freeze sequence, in frame cycles of sample F (cycle 0: F presented).
  localparam int unsigned FZ_W = $clog2(SLOT_FREEZE);
  localparam logic [FZ_W-1:0] FZ_IDLE = FZ_W'(0);
  localparam logic [FZ_W-1:0] FZ_FIRST = FZ_W'(1);  // first = F - n_cap + 1
  localparam logic [FZ_W-1:0] FZ_POS = FZ_W'(2);  // positions within the capture
  localparam logic [FZ_W-1:0] FZ_DONE = FZ_W'(SLOT_FREEZE - 1);  // frozen_o from cycle 5

  // Side information of one result, carried with its vectoring request.
  typedef struct packed {
    logic [IDX_W-1:0]    idx;
    logic                fine;       // configuration of the frame
    logic                stale;      // result of the sums before a restart: discarded
    logic                r_ok;       // R_scaled >= r_min
    logic                filled;     // n - t0 >= WR: the energy window has filled
    logic                r_ge_cr;    // R_scaled >= cr >> 1: the fine energy condition
    logic [RSC_W-1:0]    r_scaled;
    logic [TH_CMP_W-1:0] th_cmp;     // thR >> CMP_SHIFT of the frame's configuration
    logic                in_win;     // ws <= idx <= E
    logic                win_first;  // idx = ws
    logic                win_last;   // idx = E
  } side_t;

  // ---------------------------------------------------------------- registers
  // Control state (reset).
  vs_state_e state_q;
  logic run_q;
  logic det_q;
  logic cfo_valid_q;
  logic frozen_q;
  logic signed [CFO_W-1:0] cfo_q;
  logic sym_start_q;
  logic sym_armed_q;  // boundary fixed, sym_start_o not yet sent
  logic restart_valid_q;
  logic restart_fine_q;
  logic [THK_W-1:0] thk_q;
  logic req_valid_q;
  logic req_frame_q;  // the request in req_* is the vectoring of a result
  logic flight_valid_q;  // a result's vectoring is in the CORDIC
  logic pend_t0_q;  // restart decided, result t0 not yet captured
  logic [IDX_W-1:0] t0_q;  // restart index: 0 at arm, n + 3 after a restart decision
  logic filled_q;  // a result with n - t0 >= WR has been captured since t0
  logic fine_first_q;  // no fine window result taken yet
  logic [CNT_W-1:0] n_timeout_q;
  logic [CNT_W-1:0] n_reject_q;
  logic [CNT_W-1:0] n_edge_q;
  logic edge_rej_q;  // a fine maximum on a window edge was rejected since arm
  logic [NCAP_W-1:0] n_cap_q;
  logic [FZ_W-1:0] fz_q;

  // Datapath (written before every read in a capture, no reset).
  vs_cordic_mode_e req_mode_q;
  logic signed [CIN_W-1:0] req_x_q;
  logic signed [CIN_W-1:0] req_y_q;
  logic [ANG_W-1:0] req_angle_q;
  side_t cap_q;  // result of the request in req_*
  side_t flight_q;  // result whose vectoring is in the CORDIC
  logic signed [CIN_W-1:0] flight_x_q;
  logic signed [CIN_W-1:0] flight_y_q;
  logic [IDX_W-1:0] p_q;  // coarse maximum
  logic [IDX_W-1:0] nx_q;  // coarse crossing
  logic [COUT_W-1:0] cmag_q;
  logic [ANG_W-1:0] thc_q;
  logic [RSC_W-1:0] cr_q;
  logic [IDX_W-1:0] ws_q;  // fine window start
  logic [IDX_W-1:0] b_q;  // nf + 1, the boundary B once the window has ended
  logic [COUT_W-1:0] fmag_q;
  logic [ANG_W-1:0] thf_q;
  logic signed [CIN_W-1:0] xf_q;
  logic signed [CIN_W-1:0] yf_q;
  logic fpass_q;  // fcmp and fr >= cr >> 1 of the fine maximum
  logic nf_edge_q;  // the fine maximum is ws (or E)
  logic [ANG_W-1:0] thr_q;
  logic hdr_clip_q;
  logic hdr_overrun_q;
  logic [IDX_W-1:0] first_q;  // F, then the first captured index
  logic [IDX_W-1:0] b_pos_q;
  logic [IDX_W-1:0] p_pos_q;

  // ---------------------------------------------------------------- capture stage
  // Frame cycle 18: result(n) is captured and, if the detector reads it, its
  // vectoring is requested for cycle 19.
  logic [IDX_W-1:0] cap_win_offset;
  logic [IDX_W-1:0] cap_fill_offset;
  logic [IDX_W-1:0] cap_wr_len;
  logic [TH_CMP_W-1:0] cap_th_cmp;
  side_t cap_side;
  logic cap_read;
  logic signed [CIN_W-1:0] cap_ps_x;
  logic signed [CIN_W-1:0] cap_ps_y;

  assign cap_win_offset  = res_i.idx - ws_q;
  // The hold-off n - t0 >= WR is latched once true, so it survives index wrap.
  assign cap_fill_offset = res_i.idx - t0_q;
  assign cap_wr_len      = res_i.fine ? FINE_WR_IDX : COARSE_WR_IDX;

  // thR >> CMP_SHIFT of the frame's configuration, from the registered result.
  assign cap_th_cmp      = TH_CMP_W'(res_i.th_r >> (res_i.fine ? CMP_SHIFT_F : CMP_SHIFT_C));

  always_comb begin
    cap_side.idx       = res_i.idx;
    cap_side.fine      = res_i.fine;
    // A result captured before its restart decision is marked by that decision
    // (restart_valid_q, below); one captured after it is stale until t0 arrives.
    cap_side.stale     = restart_valid_q || (pend_t0_q && (res_i.idx != t0_q));
    cap_side.r_ok      = (res_i.r_scaled >= R_MIN);
    cap_side.filled    = filled_q || (cap_fill_offset >= cap_wr_len);
    // cr is fixed from the MAXSEARCH exit on, before any fine window result. It
    // spans both halves of the coarse window, as much energy as the scaled fine
    // window; half of it, one half's energy, keeps a margin of two against noise.
    cap_side.r_ge_cr   = (res_i.r_scaled >= (cr_q >> 1));
    cap_side.r_scaled  = res_i.r_scaled;
    cap_side.th_cmp    = cap_th_cmp;
    cap_side.in_win    = (cap_win_offset < FINE_LEN_IDX);
    cap_side.win_first = (cap_win_offset == '0);
    cap_side.win_last  = (cap_win_offset == FINE_LAST_IDX);
  end

  // Ps: the coarse sum fits 31 bits; the fine sum is scaled by FINE_SHIFT.
  always_comb begin
    if (res_i.fine) begin
      cap_ps_x = signed'(res_i.p_re[CIN_W-1+FINE_SHIFT:FINE_SHIFT]);
      cap_ps_y = signed'(res_i.p_im[CIN_W-1+FINE_SHIFT:FINE_SHIFT]);
    end else begin
      cap_ps_x = signed'(res_i.p_re[CIN_W-1:0]);
      cap_ps_y = signed'(res_i.p_im[CIN_W-1:0]);
    end
  end

  // Every coarse result is vectored (a discarded one is ignored at its answer);
  // in FINE only the window [ws, E]; none after E, so the CORDIC is free for the
  // estimate from cycle 36 of E.
  assign cap_read = res_i.valid && !arm_i && !cap_side.stale
      && ((state_q inside {ST_SEARCH, ST_MAXSEARCH}) || ((state_q == ST_FINE) && cap_side.in_win));

  // ---------------------------------------------------------------- decision stage
  // Frame cycle 35: the CORDIC answers with mag(n) and ang(n); the decision is
  // registered, so every output moves in cycle 36.
  logic [COUT_W-1:0] rsp_mag;
  logic [ANG_W-1:0] rsp_ang;
  logic rsp_frame;  // the answer of a result's vectoring
  logic result_read;  // ... of a result that is not discarded
  logic cmp;
  logic mag_gt_cmag;
  logic mag_gt_fmag;
  logic [IDX_W-1:0] search_age;  // n - n_x
  logic search_timeout;

  logic search_cross;  // SEARCH: cmp(n)
  logic max_found;  // MAXSEARCH: the compare fails, the maximum is p
  logic max_take;  // MAXSEARCH: a larger metric
  logic max_timeout;  // MAXSEARCH: compare still true max_search after n_x
  logic fine_read;  // FINE: a result inside [ws, E]
  logic fine_take;
  logic fine_end;  // FINE: result E
  logic fine_edge;  // FINE: the maximum at E is ws or E
  logic fine_pass;
  logic fine_reject;
  logic edge_reject;
  logic restart_now;
  logic est_rot_done;  // ESTIMATE: rotation answer, cycle 52 of E
  logic est_vec_done;  // ESTIMATE: vectoring answer, cycle 69 of E
  logic freeze_start;  // POST: sample F presented, frame cycle 0
  logic freeze_done;
  logic sym_hit;

  logic signed [CIN_W-1:0] rot_x;
  logic signed [CIN_W-1:0] rot_y;
  logic [ANG_W-1:0] rot_angle;
  logic signed [CFO_W-1:0] cfo_sum;
  vs_state_e state_d;

  assign rsp_mag = unsigned'(cordic_rsp_i.x);
  assign rsp_ang = cordic_rsp_i.angle;
  assign rsp_frame = cordic_rsp_i.valid && flight_valid_q && (cordic_rsp_i.mode == CORDIC_VEC)
      && !arm_i;
  assign result_read = rsp_frame && !flight_q.stale;

  // cmp(n) = ((mag << CMP_SHIFT) > thR) and (R_scaled >= r_min) and (n - t0 >= WR):
  // strict, exact, held off until the energy window has filled since the restart.
  assign cmp = (rsp_mag > COUT_W'(flight_q.th_cmp)) && flight_q.r_ok && flight_q.filled;
  assign mag_gt_cmag = (rsp_mag > cmag_q);
  assign mag_gt_fmag = (rsp_mag > fmag_q);
  assign search_age = flight_q.idx - nx_q;
  assign search_timeout = (search_age >= MAX_SEARCH_IDX);

  assign search_cross = result_read && (state_q == ST_SEARCH) && cmp;
  assign max_found = result_read && (state_q == ST_MAXSEARCH) && !cmp;
  assign max_take = result_read && (state_q == ST_MAXSEARCH) && cmp && mag_gt_cmag;
  assign max_timeout = result_read && (state_q == ST_MAXSEARCH) && cmp && search_timeout;
  // The first result of the window is always taken; later ones only when larger
  // (ties keep the earlier sample).
  assign fine_read = result_read && (state_q == ST_FINE) && flight_q.in_win;
  assign fine_take = fine_read && (fine_first_q || mag_gt_fmag);
  assign fine_end = fine_read && flight_q.win_last;
  // A maximum on an edge of the window is rejected first (a maximum taken at E is
  // E itself); one inside must pass the compare and carry the coarse energy at p.
  assign fine_edge = fine_take || nf_edge_q;
  assign edge_reject = fine_end && fine_edge;
  assign fine_pass = fine_end && !fine_edge && fpass_q;
  assign fine_reject = fine_end && !fine_edge && !fpass_q;
  assign restart_now = max_found || max_timeout || fine_reject || edge_reject;

  assign est_rot_done = cordic_rsp_i.valid && !arm_i && (state_q == ST_ESTIMATE)
      && (cordic_rsp_i.mode == CORDIC_ROT);
  assign est_vec_done = cordic_rsp_i.valid && !arm_i && (state_q == ST_ESTIMATE)
      && (cordic_rsp_i.mode == CORDIC_VEC) && !flight_valid_q;

  assign freeze_start = smp_i.valid && !arm_i && (state_q == ST_POST)
      && ((smp_i.idx - ws_q) == FREEZE_IDX);
  assign freeze_done = (fz_q == FZ_DONE);
  assign sym_hit = smp_i.valid && !arm_i && sym_armed_q && ((smp_i.idx - b_q) == SYM_PERIOD_IDX);

  // Rotation of the fine sum at its maximum by -8 * thc (mod 2^16); a passing
  // maximum lies inside the window, so it is the held one.
  assign rot_x = xf_q;
  assign rot_y = yf_q;
  assign rot_angle = '0 - {thc_q[ANG_W-1-COARSE_TO_FINE_SHIFT:0], {COARSE_TO_FINE_SHIFT{1'b0}}};

  // cfo = 8 * thc + thr, both signed 16 bits, 20-bit result.
  assign cfo_sum = signed'({{CFO_EXT_W{thc_q[ANG_W-1]}}, thc_q, {COARSE_TO_FINE_SHIFT{1'b0}}})
      + signed'({{(CFO_W - ANG_W) {rsp_ang[ANG_W-1]}}, rsp_ang});

  always_comb begin
    state_d = state_q;
    if (arm_i) state_d = ST_SEARCH;
    else if (search_cross) state_d = ST_MAXSEARCH;
    else if (max_found) state_d = ST_FINE;
    else if (max_timeout) state_d = ST_SEARCH;
    else if (fine_pass) state_d = ST_ESTIMATE;
    else if (fine_reject || edge_reject) state_d = ST_SEARCH;
    else if (est_vec_done) state_d = ST_POST;
    else if (freeze_done) state_d = ST_FROZEN;
  end

  // ---------------------------------------------------------------- control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_IDLE;
      run_q           <= 1'b0;
      det_q           <= 1'b0;
      cfo_valid_q     <= 1'b0;
      frozen_q        <= 1'b0;
      cfo_q           <= '0;
      sym_start_q     <= 1'b0;
      sym_armed_q     <= 1'b0;
      restart_valid_q <= 1'b0;
      restart_fine_q  <= 1'b0;
      thk_q           <= '0;
      req_valid_q     <= 1'b0;
      req_frame_q     <= 1'b0;
      flight_valid_q  <= 1'b0;
      pend_t0_q       <= 1'b0;
      t0_q            <= '0;
      filled_q        <= 1'b0;
      fine_first_q    <= 1'b0;
      n_timeout_q     <= '0;
      n_reject_q      <= '0;
      n_edge_q        <= '0;
      edge_rej_q      <= 1'b0;
      n_cap_q         <= '0;
      fz_q            <= FZ_IDLE;
    end else if (arm_i) begin
      // The arm pulse starts a new capture; every other unit cancels its frames
      // and the CORDIC is flushed in this clock.
      state_q         <= ST_SEARCH;
      run_q           <= 1'b1;
      det_q           <= 1'b0;
      cfo_valid_q     <= 1'b0;
      frozen_q        <= 1'b0;
      cfo_q           <= '0;
      sym_start_q     <= 1'b0;
      sym_armed_q     <= 1'b0;
      restart_valid_q <= 1'b0;
      restart_fine_q  <= 1'b0;
      thk_q           <= THK_W'(THK_PROD_W'(thresh_i) * THK_PROD_W'(K_Q) >> THRESH_W);
      req_valid_q     <= 1'b0;
      req_frame_q     <= 1'b0;
      flight_valid_q  <= 1'b0;
      pend_t0_q       <= 1'b0;
      t0_q            <= '0;
      filled_q        <= 1'b0;
      fine_first_q    <= 1'b0;
      n_timeout_q     <= '0;
      n_reject_q      <= '0;
      n_edge_q        <= '0;
      edge_rej_q      <= 1'b0;
      n_cap_q         <= '0;
      fz_q            <= FZ_IDLE;
    end else begin
      state_q         <= state_d;
      sym_start_q     <= sym_hit;
      restart_valid_q <= restart_now;
      if (restart_now) restart_fine_q <= max_found;

      if (max_found) det_q <= 1'b1;
      else if (fine_reject || edge_reject) det_q <= 1'b0;

      if (est_vec_done) begin
        cfo_valid_q <= 1'b1;
        cfo_q       <= cfo_sum;
      end

      if (fine_pass) sym_armed_q <= 1'b1;
      else if (sym_hit) sym_armed_q <= 1'b0;

      if (max_found) fine_first_q <= 1'b1;
      else if (fine_take) fine_first_q <= 1'b0;

      if (max_timeout && (n_timeout_q != CNT_MAX)) n_timeout_q <= n_timeout_q + 1'b1;
      if (fine_reject && (n_reject_q != CNT_MAX)) n_reject_q <= n_reject_q + 1'b1;
      if (edge_reject && (n_edge_q != CNT_MAX)) n_edge_q <= n_edge_q + 1'b1;
      if (edge_reject) edge_rej_q <= 1'b1;

      // Restart at t0 = n + 3: results until t0 are discarded.
      if (restart_now) pend_t0_q <= 1'b1;
      else if (res_i.valid && (res_i.idx == t0_q)) pend_t0_q <= 1'b0;
      if (restart_now) t0_q <= flight_q.idx + RESTART_AHEAD_IDX;

      // A discarded result belongs to the old sums and never fills the new window.
      if (restart_now) filled_q <= 1'b0;
      else if (res_i.valid && !cap_side.stale && cap_side.filled) filled_q <= 1'b1;

      // N_CAP counts the frames that run (the scheduler samples run_o in cycle 0).
      if (smp_i.valid && run_q && (n_cap_q != DEPTH_CAP)) n_cap_q <= n_cap_q + 1'b1;

      if (freeze_start) fz_q <= FZ_FIRST;
      else if (freeze_done) fz_q <= FZ_IDLE;
      else if (fz_q != FZ_IDLE) fz_q <= fz_q + 1'b1;

      if (freeze_done) begin
        frozen_q <= 1'b1;
        run_q    <= 1'b0;  // F was the last frame to run
      end

      // One request register, three sources that never meet in one clock, loaded
      // at the end of cycle 18 of a result (its vectoring), 35 of E (the
      // rotation) and 52 of E (the estimate's vectoring).
      req_valid_q <= cap_read || fine_pass || est_rot_done;
      req_frame_q <= cap_read;

      if (req_valid_q && req_frame_q) flight_valid_q <= 1'b1;
      else if (cordic_rsp_i.valid) flight_valid_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- datapath
  always_ff @(posedge clk) begin
    // Request register and the side information of its result.
    if (cap_read) begin
      req_mode_q  <= CORDIC_VEC;
      req_x_q     <= cap_ps_x;
      req_y_q     <= cap_ps_y;
      req_angle_q <= '0;
      cap_q       <= cap_side;
    end else if (fine_pass) begin
      req_mode_q  <= CORDIC_ROT;
      req_x_q     <= rot_x;
      req_y_q     <= rot_y;
      req_angle_q <= rot_angle;
    end else if (est_rot_done) begin
      // |K * Ps_f| < 2^31: the low 32 bits of the rotated vector are exact.
      req_mode_q  <= CORDIC_VEC;
      req_x_q     <= $signed(cordic_rsp_i.x[CIN_W-1:0]);
      req_y_q     <= $signed(cordic_rsp_i.y[CIN_W-1:0]);
      req_angle_q <= '0;
    end

    // In flight: the result whose vectoring the CORDIC runs now. A restart
    // decision (visible as restart_valid_q in cycle 36) marks every result
    // already in the pipeline, which can only be n + 1.
    if (req_valid_q && req_frame_q) begin
      flight_q       <= cap_q;
      flight_q.stale <= cap_q.stale || restart_valid_q;
      flight_x_q     <= req_x_q;
      flight_y_q     <= req_y_q;
    end else if (restart_valid_q) begin
      flight_q.stale <= 1'b1;
    end

    // Coarse maximum.
    if (search_cross) nx_q <= flight_q.idx;
    if (search_cross || max_take) begin
      p_q    <= flight_q.idx;
      cmag_q <= rsp_mag;
      thc_q  <= rsp_ang;
      cr_q   <= flight_q.r_scaled;
    end
    if (max_found) ws_q <= p_q + FINE_START_IDX;

    // Fine maximum; b_q holds nf + 1, which is B once result E has been read.
    if (fine_take) begin
      b_q       <= flight_q.idx + IDX_ONE;
      fmag_q    <= rsp_mag;
      thf_q     <= rsp_ang;
      xf_q      <= flight_x_q;
      yf_q      <= flight_y_q;
      fpass_q   <= cmp && flight_q.r_ge_cr;
      nf_edge_q <= flight_q.win_first || flight_q.win_last;
    end

    if (est_vec_done) thr_q <= rsp_ang;

    // Header positions, in the first frame cycles of F.
    if (freeze_start) begin
      hdr_clip_q    <= clip_i;
      hdr_overrun_q <= overrun_i;
      first_q       <= smp_i.idx;
    end
    if (fz_q == FZ_FIRST) first_q <= first_q - IDX_W'(n_cap_q) + IDX_ONE;
    if (fz_q == FZ_POS) begin
      b_pos_q <= b_q - first_q;
      p_pos_q <= p_q - first_q;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign run_o       = run_q;
  assign thk_o       = thk_q;
  assign det_o       = det_q;
  assign sym_start_o = sym_start_q;
  assign cfo_o       = cfo_q;
  assign cfo_valid_o = cfo_valid_q;
  assign frozen_o    = frozen_q;
  assign state_o     = state_q;

  always_comb begin
    restart_o        = '0;
    restart_o.valid  = restart_valid_q;
    restart_o.fine   = restart_fine_q;
    restart_o.at_idx = t0_q;
  end

  always_comb begin
    cordic_req_o       = '0;
    cordic_req_o.valid = req_valid_q;
    cordic_req_o.mode  = req_mode_q;
    cordic_req_o.x     = req_x_q;
    cordic_req_o.y     = req_y_q;
    cordic_req_o.angle = req_angle_q;
  end

  // Every field is final by frame cycle 5 of F and held until the next arm.
  always_comb begin
    hdr_o            = '0;
    hdr_o.clip       = hdr_clip_q;
    hdr_o.overrun    = hdr_overrun_q;
    hdr_o.edge_rej   = edge_rej_q;
    hdr_o.short_cap  = (n_cap_q < DEPTH_CAP);
    hdr_o.n_cap      = n_cap_q;
    hdr_o.first_addr = first_q[ADDR_W-1:0] & ADDR_MASK;
    hdr_o.b_pos      = b_pos_q;
    hdr_o.p_pos      = p_pos_q;
    hdr_o.thc        = thc_q;
    hdr_o.thf        = thf_q;
    hdr_o.thr        = thr_q;
    hdr_o.cfo        = cfo_q;
    hdr_o.cmag       = cmag_q[MAG_HDR_W-1:0];
    hdr_o.cr         = MAG_HDR_W'(cr_q);
    hdr_o.fmag       = fmag_q[MAG_HDR_W-1:0];
    hdr_o.n_timeout  = n_timeout_q;
    hdr_o.n_reject   = n_reject_q;
    hdr_o.n_edge     = n_edge_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  logic [IDX_W-1:0] last_idx_q;  // index of the last sample presented
  logic [IDX_W-1:0] last_idx;
  logic [IDX_W-1:0] restart_lead;

  logic outstanding_q;  // a CORDIC operation is in flight

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_idx_q    <= '0;
      outstanding_q <= 1'b0;
    end else begin
      if (smp_i.valid) last_idx_q <= smp_i.idx;
      // The CORDIC takes a new operation in the clock it answers the last one;
      // the arm pulse flushes it.
      if (arm_i) outstanding_q <= 1'b0;
      else if (cordic_req_o.valid) outstanding_q <= 1'b1;
      else if (cordic_rsp_i.valid) outstanding_q <= 1'b0;
    end
  end
  assign last_idx     = smp_i.valid ? smp_i.idx : last_idx_q;
  assign restart_lead = restart_o.at_idx - last_idx;

  if (CFO_EXT_W < 1 || (CFG.fine_lag >> COARSE_TO_FINE_SHIFT) != CFG.short_len) begin : g_cfg_check
    $error("vs_detect: fine_lag must be 8 * short_len for the coarse rotation");
  end

  a_det_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_o |-> state_o inside {ST_FINE, ST_ESTIMATE, ST_POST, ST_FROZEN})
  else $error("vs_detect: det_o high in %s", state_o.name());

  a_cfo_valid_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfo_valid_o |-> state_o inside {ST_POST, ST_FROZEN})
  else $error("vs_detect: cfo_valid_o high in %s", state_o.name());

  a_frozen_state :
  assert property (@(posedge clk) disable iff (!rst_n) frozen_o == (state_o == ST_FROZEN))
  else $error("vs_detect: frozen_o and FROZEN disagree");

  a_run_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_o == !(state_o inside {ST_IDLE, ST_FROZEN}))
  else $error("vs_detect: run_o wrong in %s", state_o.name());

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_o inside {ST_IDLE, ST_SEARCH, ST_MAXSEARCH, ST_FINE, ST_ESTIMATE, ST_POST, ST_FROZEN})
  else $error("vs_detect: illegal state %0d", state_o);

  // In the arm-pulse clock the CORDIC is flushed and drops every request.
  a_cordic_req_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      cordic_req_o.valid && !arm_i |-> cordic_ready_i)
  else $error("vs_detect: CORDIC request while it is not ready");

  a_cordic_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_rsp_i.valid |-> outstanding_q)
  else $error("vs_detect: CORDIC response without a request");

  a_req_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cap_read, fine_pass, est_rot_done}
  ))
  else $error("vs_detect: two CORDIC requests in one clock");

  // A result read is answered at its decision clock, unless an arm pulse intervenes.
  a_decide_latency :
  assert property (@(posedge clk) disable iff (!rst_n || arm_i)
      cap_read |-> ##(SLOT_CORDIC_REQ - SLOT_RESULT) cordic_req_o.valid
      ##(SLOT_DECIDE - SLOT_CORDIC_REQ) rsp_frame)
  else $error("vs_detect: a read result was not answered in its decision clock");

  a_restart_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) restart_o.valid |=> !restart_o.valid)
  else $error("vs_detect: restart command longer than one clock");

  a_restart_future :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_o.valid |-> (restart_lead != '0) && !restart_lead[IDX_W-1])
  else $error("vs_detect: restart index %0d not after sample %0d", restart_o.at_idx, last_idx);

  a_sym_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) sym_start_o |=> !sym_start_o)
  else $error("vs_detect: sym_start_o longer than one clock");

  a_result_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_read && (state_q != ST_FINE || flight_q.in_win) |-> flight_q.fine == (state_q == ST_FINE))
  else $error("vs_detect: result of the wrong configuration read in %s", state_q.name());

  a_no_result_idle :
  assert property (@(posedge clk) disable iff (!rst_n) res_i.valid |-> state_q != ST_IDLE)
  else $error("vs_detect: result while IDLE");

  // The compare in the form of the specification, (mag << CMP_SHIFT) > thR with the
  // full thR carried beside the request: the shift folded into thR at capture is
  // exact, 11 coarse and 10 fine.
  localparam int unsigned CHK_CMP_W = COUT_W + CMP_SHIFT_C;
  logic [   THR_W-1:0] chk_req_th_r_q;
  logic [   THR_W-1:0] chk_flight_th_r_q;
  logic [CHK_CMP_W-1:0] chk_mag_shifted;

  always_ff @(posedge clk) begin
    if (cap_read) chk_req_th_r_q <= res_i.th_r;
    if (req_valid_q && req_frame_q) chk_flight_th_r_q <= chk_req_th_r_q;
  end

  assign chk_mag_shifted = flight_q.fine ? (CHK_CMP_W'(rsp_mag) << CMP_SHIFT_F)
                                         : (CHK_CMP_W'(rsp_mag) << CMP_SHIFT_C);

  a_cmp_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_read |-> (rsp_mag > COUT_W'(flight_q.th_cmp))
                      == (chk_mag_shifted > CHK_CMP_W'(chk_flight_th_r_q)))
  else $error("vs_detect: compare differs from (mag << CMP_SHIFT) > thR");

  // The hold-off n - t0 >= WR against a wide count of the results since t0 (the
  // first result of the new sums is t0; every running frame gives one result).
  localparam int unsigned CHK_W = 32;
  localparam logic [CHK_W-1:0] CHK_IDX_HALF = 1 << (IDX_W - 1);
  localparam logic [CHK_W-1:0] CHK_WR_COARSE = wr_coarse(CFG);
  localparam logic [CHK_W-1:0] CHK_WR_FINE = wr_fine(CFG);
  logic [CHK_W-1:0] chk_off_q;  // n - t0 of the next result of the current sums
  logic             chk_cap;

  assign chk_cap = res_i.valid && !arm_i && !cap_side.stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_off_q <= '0;
    end else if (arm_i || restart_now) begin
      chk_off_q <= '0;
    end else if (chk_cap) begin
      chk_off_q <= chk_off_q + 1'b1;
    end
  end

  a_hold_off_wr :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_cap |-> cap_side.filled == (chk_off_q >= (res_i.fine ? CHK_WR_FINE : CHK_WR_COARSE)))
  else $error("vs_detect: hold-off is not n - t0 >= WR at result %0d", res_i.idx);

  a_t0_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_cap && (chk_off_q < CHK_IDX_HALF) |-> (cap_fill_offset == chk_off_q[IDX_W-1:0]))
  else $error("vs_detect: result %0d is not n - t0 = %0d after t0", res_i.idx, chk_off_q);

  // The window end has exactly one outcome; a maximum on ws or E is rejected, one
  // inside passes or is rejected by the compare or the energy condition.
  logic [IDX_W-1:0] nf_offset;  // nf - ws, once the fine maximum is taken

  assign nf_offset = b_q - IDX_ONE - ws_q;

  a_fine_end_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) fine_end |-> $onehot(
      {fine_pass, fine_reject, edge_reject}
  ))
  else $error("vs_detect: window end without exactly one outcome");

  a_edge_reject_on_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_reject |=> (nf_offset == '0) || (nf_offset == FINE_LAST_IDX))
  else $error("vs_detect: edge rejection of a maximum inside the window");

  a_pass_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      fine_pass |-> !fine_take ##1 (nf_offset != '0) && (nf_offset < FINE_LAST_IDX))
  else $error("vs_detect: fine maximum on a window edge accepted");

  // The fine energy condition fr >= cr >> 1, taken at capture, still holds for the
  // cr of the decision (cr does not change in FINE).
  a_fine_energy :
  assert property (@(posedge clk) disable iff (!rst_n)
      fine_take |-> flight_q.r_ge_cr == (flight_q.r_scaled >= (cr_q >> 1)))
  else $error("vs_detect: fine energy condition is not fr >= cr >> 1");

  a_edge_reject_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
      edge_reject |=> !det_o && (state_o == ST_SEARCH) && restart_o.valid && !restart_o.fine
                      && edge_rej_q)
  else $error("vs_detect: edge rejection did not drop det_o and restart coarse");

  // The edge rejection count and flag one clock after each decision clock.
  logic             chk_edge_due_q;  // the last clock was not an arm pulse
  logic [CNT_W-1:0] chk_n_edge_q;
  logic             chk_edge_rej_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_edge_due_q <= 1'b0;
      chk_n_edge_q   <= '0;
      chk_edge_rej_q <= 1'b0;
    end else begin
      chk_edge_due_q <= !arm_i;
      chk_n_edge_q   <= n_edge_q + CNT_W'(edge_reject && (n_edge_q != CNT_MAX));
      chk_edge_rej_q <= edge_rej_q || edge_reject;
    end
  end

  a_edge_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_edge_due_q |-> (n_edge_q == chk_n_edge_q) && (edge_rej_q == chk_edge_rej_q))
  else $error("vs_detect: edge rejection count or flag not counted, saturated or kept until arm");

  a_header_edge :
  assert property (@(posedge clk) disable iff (!rst_n)
      (hdr_o.edge_rej == edge_rej_q) && (hdr_o.n_edge == n_edge_q) && (edge_rej_q == (n_edge_q != '0)))
  else $error("vs_detect: header edge fields disagree with the edge rejections");
`endif

endmodule

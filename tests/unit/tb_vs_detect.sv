// Unit test of vs_detect with the real vs_cordic. The bench plays the front end and the
// correlator, and an independent reference of the detection state machine, written from
// the specification (sections "Detection", "Bit-true arithmetic", "Sample frame and slot
// table", "Interface", "Readout"), predicts every output at its frame cycle: the
// coarse and fine compares with their own shifts and hold-offs, the maximum searches,
// the edge rejection of the fine maximum and the header's counts and flags.

// One counted check; the message is only formatted when the check fails.
`define CHECK(cond, msg) \
  do begin \
    checks++; \
    if (!(cond)) fail(msg); \
  end while (1'b0)

module tb_vs_detect;
  import vs_pkg::*;
  import tb_rand_pkg::*;
  import vsm_dpi_pkg::*;

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  // The specification's values ("Configuration", "Bit-true arithmetic", "Detection"),
  // written here rather than taken from the package: the compare shifts, energy windows
  // and counter limits are the behaviour under test. The run fails if the shipped
  // configuration is not the specification's default.
  localparam int SHORT_LEN = 64;
  localparam int FINE_LAG = 512;
  localparam int FINE_WIN = 1024;
  localparam int WR_COARSE = 128;  // coarse energy window and hold-off, L + W
  localparam int WR_FINE = 1024;  // fine energy window and hold-off, W
  localparam int CMP_SHIFT_COARSE = 11;
  localparam int CMP_SHIFT_FINE = 10;
  localparam int SPEC_FINE_SHIFT = 3;
  localparam int SPEC_K_Q = 1686;
  localparam int MAX_SEARCH = 320;
  localparam longint R_MIN = 4096;
  localparam int CAND_START = 1400;
  localparam int CAND_LEN = 400;
  localparam int POST_EXTRA = 256;
  localparam int CP_LEN = 128;
  localparam int SYM_PER = FINE_LAG + CP_LEN;
  localparam int DEPTH = 4096;
  localparam int CNT_MAX = 255;
  localparam int ENERGY_SHIFT = 1;  // the fine energy condition fr >= cr >> 1

  // Frame cycles of the timing reference.
  localparam int CYC_RES = 18;
  localparam int CYC_CREQ = 19;
  localparam int CYC_OUT = 36;
  localparam int CYC_VEC2 = 53;
  localparam int CYC_CFO = 70;
  localparam int CYC_FRZ = 5;
  localparam int CYC_SYM = 1;

  localparam longint COARSE_RSC_CAP = 64'd1 << 30;
  localparam longint FINE_RSC_CAP = 64'd1 << 30;
  localparam longint PLATEAU_RSC_CAP = 64'd1 << 26;
  localparam longint WATCHDOG_CLOCKS = 64'd60_000_000;
  localparam int MAX_REPORTED = 40;
  localparam int MAX_ERRORS = 1000;  // a run this far off stops
  localparam longint unsigned DEFAULT_SEED = 64'h7e57_de7e_c700_0005;

  // ---------------------------------------------------------------- DUT
  logic                       clk;
  logic                       rst_n;
  logic                       arm;
  logic           [      7:0] thresh;
  vs_smp_t                    smp;
  logic                       clip;
  logic                       overrun;
  vs_corr_res_t               res;
  logic                       cordic_ready;
  vs_cordic_rsp_t             cordic_rsp;
  logic                       run;
  vs_restart_t                restart;
  logic           [THK_W-1:0] thk;
  vs_cordic_req_t             cordic_req;
  vs_hdr_t                    hdr;
  logic                       det;
  logic                       sym_start;
  logic signed    [CFO_W-1:0] cfo;
  logic                       cfo_valid;
  logic                       frozen;
  vs_state_e                  state;

  vs_detect #(
      .CFG      (CFG),
      .SMP_T    (vs_smp_t),
      .RES_T    (vs_corr_res_t),
      .RESTART_T(vs_restart_t),
      .CREQ_T   (vs_cordic_req_t),
      .CRSP_T   (vs_cordic_rsp_t),
      .HDR_T    (vs_hdr_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_i         (arm),
      .thresh_i      (thresh),
      .smp_i         (smp),
      .clip_i        (clip),
      .overrun_i     (overrun),
      .res_i         (res),
      .cordic_ready_i(cordic_ready),
      .cordic_rsp_i  (cordic_rsp),
      .run_o         (run),
      .restart_o     (restart),
      .thk_o         (thk),
      .cordic_req_o  (cordic_req),
      .hdr_o         (hdr),
      .det_o         (det),
      .sym_start_o   (sym_start),
      .cfo_o         (cfo),
      .cfo_valid_o   (cfo_valid),
      .frozen_o      (frozen),
      .state_o       (state)
  );

  vs_cordic #(
      .CREQ_T(vs_cordic_req_t),
      .CRSP_T(vs_cordic_rsp_t)
  ) u_cordic (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush_i    (arm),
      .req_i      (cordic_req),
      .req_ready_o(cordic_ready),
      .rsp_o      (cordic_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------- bench utilities
  tb_rand rng;  // built from the seed at the start of the run
  longint cyc = 0;
  int errors = 0;
  longint checks = 0;

  int unsigned error_kinds[string];

  function automatic void fail(string msg);
    string kind = "";
    for (int i = 0; i < msg.len(); i++) begin
      if (msg[i] >= "0" && msg[i] <= "9") break;
      kind = {kind, string'(msg[i])};
    end
    if (error_kinds.exists(kind)) error_kinds[kind]++;
    else error_kinds[kind] = 1;
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", cyc, msg);
    if (errors == MAX_REPORTED) $display("(further errors not shown)");
    if (errors >= MAX_ERRORS) begin
      foreach (error_kinds[k]) $display("detect: %0d errors of kind '%s'", error_kinds[k], k);
      $display("TEST FAILED: %0d errors, stopping", errors);
      $fatal(1);
    end
  endfunction


  function automatic longint sx32(longint value);
    return longint'(int'(value[31:0]));
  endfunction

  function automatic int s16(int value);
    return int'(shortint'(value[15:0]));
  endfunction

  function automatic longint sx_cin(logic [CIN_W-1:0] value);
    return longint'(int'(value));
  endfunction

  function automatic longint thk_of(int th);
    return longint'((th * SPEC_K_Q) >> 8);
  endfunction

  // The fine energy floor: half the coarse energy at p, one 64-sample half of it.
  function automatic longint cr_floor();
    return ref_cr >>> ENERGY_SHIFT;
  endfunction

  function automatic int cmp_shift(bit fine);
    return fine ? CMP_SHIFT_FINE : CMP_SHIFT_COARSE;
  endfunction

  // ---------------------------------------------------------------- expected events
  typedef enum int {
    EV_STATE,
    EV_DET,
    EV_RESTART,
    EV_CREQ,
    EV_CFO,
    EV_FROZEN,
    EV_SYM,
    EV_ARM,
    EV_RESET
  } ev_kind_e;

  typedef struct {
    longint          at;
    ev_kind_e        kind;
    vs_state_e       st;
    bit              level;
    bit              fine;
    int              idx;
    vs_cordic_mode_e mode;
    longint          x;
    longint          y;
    int              angle;
    int              cfo;
    int              thk;
  } ev_t;

  ev_t events[$];

  function automatic ev_t ev_new(longint at, ev_kind_e kind);
    ev_t ev;
    ev = '{
        at: at,
        kind: kind,
        st: ST_IDLE,
        level: 1'b0,
        fine: 1'b0,
        idx: 0,
        mode: CORDIC_VEC,
        x: 0,
        y: 0,
        angle: 0,
        cfo: 0,
        thk: 0
    };
    return ev;
  endfunction

  function automatic void post(ev_t ev);
    events.push_back(ev);
  endfunction

  function automatic void post_state(longint at, vs_state_e st);
    ev_t ev = ev_new(at, EV_STATE);
    ev.st = st;
    post(ev);
  endfunction

  function automatic void drop_events_after(longint t);
    ev_t kept[$];
    foreach (events[i]) if (events[i].at <= t) kept.push_back(events[i]);
    events = kept;
  endfunction

  // expected levels and pulses of the current clock
  bit exp_det = 0;
  bit exp_frozen = 0;
  bit exp_cfo_valid = 0;
  int exp_cfo = 0;
  bit exp_thk_valid = 0;
  int exp_thk = 0;
  vs_state_e exp_state = ST_IDLE;
  bit exp_in_reset = 1;
  vs_hdr_t exp_hdr;
  vs_hdr_t pending_hdr;
  bit p_restart;
  bit p_restart_fine;
  int p_restart_idx;
  bit p_sym;
  bit p_creq;
  bit p_creq_opt;
  vs_cordic_mode_e p_creq_mode;
  longint p_creq_x;
  longint p_creq_y;
  int p_creq_angle;

  // ---------------------------------------------------------------- coverage counters
  int unsigned n_results = 0;
  int unsigned n_read = 0;
  int unsigned n_crossings = 0;
  int unsigned n_timeouts = 0;
  int unsigned n_passes = 0;
  int unsigned n_rej_ratio = 0;
  int unsigned n_rej_rmin = 0;
  int unsigned n_rej_energy = 0;
  int unsigned n_pass_fr_eq_cr = 0;  // passes with fr == cr >> 1 exactly
  int unsigned n_pass_fr_below_cr = 0;  // passes with cr >> 1 <= fr < cr
  int unsigned n_edge_ws = 0;  // edge rejections with the maximum at ws
  int unsigned n_edge_e = 0;  // and at E
  int unsigned n_edge_would_pass = 0;  // edge maxima that pass the compare and fr >= cr
  int unsigned n_edge_would_fail = 0;
  int unsigned n_edge_pass_at[2] = '{0, 0};  // would pass, at ws [0] and at E [1]
  int unsigned n_edge_fail_at[2] = '{0, 0};
  int unsigned n_edge_tie = 0;  // maximum at ws with a later equal one inside
  int unsigned n_pass_near_edge = 0;  // passing maxima at ws + 1 or E - 1
  int unsigned n_sat_edge = 0;
  int unsigned n_seq_both = 0;  // captures with edge rejections at ws and at E before the freeze
  int unsigned n_edge_and_fine = 0;  // captures frozen with edge and fine rejections counted
  int unsigned n_gap_coarse = 0;  // coarse: mag << 10 <= thR < mag << 11 (true), R >= r_min
  int unsigned n_gap_fine = 0;  // fine: the same range, which must compare false
  int unsigned n_holdoff_wr = 0;  // SEARCH results held off with 64 <= n - t0 < 128
  int unsigned n_cross_at_wr = 0;  // crossings at exactly n - t0 = 128
  int unsigned n_tie_coarse = 0;
  int unsigned n_tie_fine = 0;
  int unsigned n_zero_read = 0;
  int unsigned n_rmin_block = 0;  // read results whose ratio passes but R is below r_min
  int unsigned n_strict_eq = 0;  // read results with mag << 10 == thR exactly
  int unsigned n_holdoff_block = 0;  // read results that would compare true but for the hold-off
  int unsigned n_discard_bait = 0;  // discarded results that would compare true if read
  int unsigned n_prewin_bait = 0;  // fine results before the window, larger than the maximum
  int unsigned n_wrap_pass = 0;
  int unsigned n_sat_timeout = 0;
  int unsigned n_sat_reject = 0;
  int unsigned n_freeze = 0;
  int unsigned n_sym = 0;
  int unsigned n_cfo = 0;
  int unsigned n_hdr_checks = 0;
  int unsigned n_resets = 0;
  int unsigned n_arms = 0;
  int unsigned n_arm_in_state[7];
  int unsigned n_pass_gap[5];
  int unsigned n_ts_boundary = 0;  // maximum found with n - n_x = max_search - 1
  int unsigned n_clip_f_seen = 0;
  int unsigned n_clip_f_late = 0;
  int unsigned n_gen_miss = 0;
  int unsigned n_arm_clock_res = 0;
  int unsigned n_opt_creq_seen = 0;
  int unsigned n_opt_creq_skipped = 0;

  // ---------------------------------------------------------------- reference (ahead)
  // Processes result(n) when the bench presents it (cycle 18) and posts the events the
  // specification puts at cycles 19 .. 70 of n. Indices are absolute (since arm).
  vs_state_e ref_st;
  int ref_t0;
  int ref_p;
  int ref_nx;
  longint ref_cmag;
  int ref_thc;
  longint ref_cr;
  int ref_ws;
  int ref_e;
  bit ref_taken;
  int ref_nf;
  longint ref_fmag;
  int ref_thf;
  longint ref_xf;
  longint ref_yf;
  longint ref_fr;
  bit ref_fcmp;
  bit ref_b_known;
  int ref_b;
  bit ref_edge;  // sticky: an edge maximum was rejected since arm
  int ref_nedge;
  int ref_tie_of;  // the fine maximum that a later equal result tied with
  bit ref_edge_ws_seen;
  bit ref_edge_e_seen;
  int ref_thr;
  int ref_cfo;
  int ref_f;
  bit ref_sym_done;
  int ref_ntimeout;
  int ref_nreject;
  int ref_thresh;
  longint ref_thk;

  // ---------------------------------------------------------------- stimulus plan
  typedef enum int {
    ATT_PASS,
    ATT_TIMEOUT,
    ATT_REJ_RATIO,
    ATT_REJ_RMIN,
    ATT_REJ_ENERGY,
    ATT_EDGE_WS,  // the fine maximum on the window's first sample
    ATT_EDGE_E  // and on its last
  } att_e;

  typedef enum int {
    K_TRUE,
    K_TRUE_EDGE,  // thR = (mag << 10) - 1: compare just true
    K_EQUAL,  // thR = mag << 10: compare just false (strict)
    K_RATIO,
    K_RMIN,
    K_ZERO,
    K_TINY
  } kind_e;

  att_e att_kind;
  att_e peak_kind;  // how the fine maximum itself compares (an edge attempt: pass or fail)
  int plan_quiet;
  int plan_plateau;
  int plan_peak_k;
  int plan_tie_k;
  real plan_amp;
  longint plan_peak_re;
  longint plan_peak_im;
  int plan_fpeak;
  int plan_ftie;
  real plan_famp;
  longint plan_fpeak_re;
  longint plan_fpeak_im;
  bit plan_fpeak_set;
  int plan_fr_mode;  // passing maximum: 0 fr = cr >> 1, 1 fr below cr, else any
  // capture knobs, set by the sequence before each arm
  int cap_gap_mode = 0;
  int cap_first_quiet = -1;  // forced quiet length of the first attempt (-1: random)
  bit cap_zero = 0;  // quiet results all zero
  int cap_force_timeouts = 0;
  int cap_force_rejects = 0;
  int cap_force_edges = 0;
  att_e cap_force_seq[$];  // attempts of the next capture, in order, before the random ones
  int cap_pass_permille = 450;
  bit cap_wrap = 0;

  // ---------------------------------------------------------------- bench scheduler
  typedef struct {
    longint at;
    int     n;
    bit     fine;
  } frame_t;
  frame_t frames[$];
  bit sch_fine = 0;
  bit sch_pending = 0;
  bit sch_pending_fine = 0;
  int sch_pending_idx = 0;
  int n_abs = 0;  // index of the next sample since arm
  longint next_smp_at = 20;
  bit smp_on = 1;
  bit clip_lvl = 0;
  bit ovr_lvl = 0;
  bit clip_next = 0;
  bit ovr_next = 0;
  bit arm_req = 0;
  bit arm_align = 0;
  int arm_wait = 0;
  int arm_req_thresh = 0;
  bit reset_req = 0;
  int reset_len = 0;
  int reset_left = 0;
  int frozen_state_cycles = 0;

  function automatic int gap_clocks();
    case (cap_gap_mode)
      0: return 16;
      1: return 17;
      2: return 20;
      3: return (rng.below(20) == 0) ? 16 + rng.below(70) : 16 + rng.below(9);
      default: return 37 + rng.below(30);  // the decision of n lands before frame n+1 starts
    endcase
  endfunction

  // ---------------------------------------------------------------- value generator
  // One result: P (35 bits), R, R_scaled, thR chosen so that the compare is what the kind
  // asks for. ps_* is the CORDIC input Ps. Returns 0 if the kind could not be met.
  function automatic bit make_value(input bit fine, input real amp, input kind_e kind,
                                    input longint rsc_lo_req, input longint rsc_hi_req,
                                    output longint p_re, output longint p_im, output longint rsc,
                                    output longint thr, output longint ps_re, output longint ps_im);
    real phi;
    longint mag;
    longint yres;
    int ang;
    longint m10;
    longint lo;
    longint hi;
    longint cap;
    cap   = fine ? FINE_RSC_CAP : COARSE_RSC_CAP;
    p_re  = 0;
    p_im  = 0;
    rsc   = 0;
    thr   = 0;
    ps_re = 0;
    ps_im = 0;
    if (kind == K_ZERO) return 1'b1;
    if (kind == K_TINY) begin
      ps_re = longint'(rng.below(7)) - 3;
      ps_im = longint'(rng.below(7)) - 3;
    end else begin
      phi   = 6.283185307179586 * rng.unit_real();
      ps_re = longint'($rtoi($floor(amp * $cos(phi) + 0.5)));
      ps_im = longint'($rtoi($floor(amp * $sin(phi) + 0.5)));
    end
    p_re = fine ? (ps_re <<< SPEC_FINE_SHIFT) + longint'(rng.below(8)) : ps_re;
    p_im = fine ? (ps_im <<< SPEC_FINE_SHIFT) + longint'(rng.below(8)) : ps_im;
    vsm_cordic_vec(ps_re, ps_im, mag, yres, ang);
    m10 = mag <<< cmp_shift(fine);
    case (kind)
      K_TRUE: begin
        lo = (rsc_lo_req > R_MIN) ? rsc_lo_req : R_MIN;
        hi = (ref_thk > 0) ? (m10 - 1) / ref_thk : cap;
        if (hi > cap) hi = cap;
        if (hi > rsc_hi_req) hi = rsc_hi_req;
        if (m10 == 0 || lo > hi) return 1'b0;
        rsc = rng.range_long(lo, hi);
        thr = ref_thk * rsc;
      end
      K_TRUE_EDGE, K_EQUAL: begin
        lo = (rsc_lo_req > R_MIN) ? rsc_lo_req : R_MIN;
        hi = (rsc_hi_req < cap) ? rsc_hi_req : cap;
        if (m10 == 0 || lo > hi) return 1'b0;
        rsc = rng.range_long(lo, hi);
        thr = (kind == K_EQUAL) ? m10 : m10 - 1;
      end
      K_RATIO: begin
        if (ref_thk == 0) return 1'b0;
        lo = (m10 + ref_thk - 1) / ref_thk;
        if (lo < rsc_lo_req) lo = rsc_lo_req;
        if (lo < R_MIN) lo = R_MIN;
        hi = (rsc_hi_req < cap) ? rsc_hi_req : cap;
        if (lo > hi) return 1'b0;
        rsc = rng.range_long(lo, hi);
        thr = ref_thk * rsc;
      end
      default: begin  // K_RMIN, K_TINY: R below the energy floor
        lo = (rsc_lo_req > 0) ? rsc_lo_req : 0;
        hi = (rsc_hi_req < R_MIN - 1) ? rsc_hi_req : R_MIN - 1;
        if (lo > hi) return 1'b0;
        rsc = rng.range_long(lo, hi);
        thr = ref_thk * rsc;
      end
    endcase
    return 1'b1;
  endfunction

  // make_value with retries; a compare-true kind scales up, a false one falls back.
  function automatic void gen_value(input bit fine, input real amp, input kind_e kind,
                                    input longint rsc_lo_req, input longint rsc_hi_req,
                                    output longint p_re, output longint p_im, output longint rsc,
                                    output longint thr, output longint ps_re, output longint ps_im);
    real a = amp;
    real a_cap = fine ? 2.0 ** 28.5 : 2.0 ** 28;
    for (int attempt = 0; attempt < 12; attempt++) begin
      if (make_value(fine, a, kind, rsc_lo_req, rsc_hi_req, p_re, p_im, rsc, thr, ps_re, ps_im))
        return;
      if (kind == K_RATIO) a = a / 2.0;
      else a = (a * 2.0 < a_cap) ? a * 2.0 : a_cap;
    end
    n_gen_miss++;
    void'(make_value(fine, a, K_ZERO, 0, 0, p_re, p_im, rsc, thr, ps_re, ps_im));
  endfunction

  function automatic kind_e quiet_kind();
    int unsigned draw;
    if (cap_zero) return K_ZERO;
    draw = rng.below(100);
    if (draw < 15) return K_ZERO;
    if (draw < 25) return K_TINY;
    if (draw < 50) return K_RMIN;
    if (draw < 85) return K_RATIO;
    return K_EQUAL;
  endfunction

  function automatic void new_attempt();
    int unsigned draw;
    if (cap_force_seq.size() > 0) begin
      att_kind = cap_force_seq.pop_front();
    end else if (cap_force_timeouts > 0) begin
      cap_force_timeouts--;
      att_kind = ATT_TIMEOUT;
    end else if (cap_force_rejects > 0 || cap_force_edges > 0) begin
      if (cap_force_edges > 0 && (cap_force_rejects == 0 || rng.below(2) == 0)) begin
        cap_force_edges--;
        att_kind = (rng.below(2) == 0) ? ATT_EDGE_WS : ATT_EDGE_E;
      end else begin
        cap_force_rejects--;
        att_kind = att_e'(ATT_REJ_RATIO + rng.below(3));
      end
    end else if (rng.below(1000) < cap_pass_permille) begin
      att_kind = ATT_PASS;
    end else begin
      draw = rng.below(6);
      att_kind = att_e'(ATT_TIMEOUT + draw);
    end
    // an edge maximum is rejected whatever its compare: both kinds of maximum
    peak_kind = att_kind;
    if (att_kind inside {ATT_EDGE_WS, ATT_EDGE_E})
      peak_kind = (rng.below(2) == 0) ? ATT_PASS : att_e'(ATT_REJ_RATIO + rng.below(3));
    if (cap_first_quiet >= 0) begin
      plan_quiet = cap_first_quiet;
      cap_first_quiet = -1;
    end else begin
      plan_quiet = (rng.below(4) == 0) ? rng.below(3) : rng.below(160);
    end
    if (att_kind == ATT_TIMEOUT) plan_plateau = MAX_SEARCH + 1 + rng.below(40);
    else begin
      draw = rng.below(10);
      if (draw == 0) plan_plateau = 1;
      else if (draw == 1) plan_plateau = MAX_SEARCH - rng.below(2);
      else plan_plateau = 1 + rng.below(150);
    end
    draw = rng.below(4);
    if (draw == 0) plan_peak_k = 0;
    else if (draw == 1) plan_peak_k = plan_plateau - 1;
    else plan_peak_k = rng.below(plan_plateau);
    if (plan_peak_k > MAX_SEARCH) plan_peak_k = rng.below(MAX_SEARCH);
    plan_tie_k = (rng.below(3) == 0) ? plan_peak_k + 1 + rng.below(8) : -1;
    plan_amp   = rng.log_uniform(15.0, 24.0);
  endfunction

  function automatic void plan_fine();
    int unsigned draw;
    real need;
    need = real'(ref_cr) * real'(ref_thk) / (1024.0 * 1.6467602) + 16384.0;
    draw = rng.below(5);
    if (att_kind == ATT_EDGE_WS) plan_fpeak = 0;
    else if (att_kind == ATT_EDGE_E) plan_fpeak = CAND_LEN - 1;
    else if (draw == 0) plan_fpeak = 1;  // just inside the edges
    else if (draw == 1) plan_fpeak = CAND_LEN - 2;
    else plan_fpeak = 1 + rng.below(CAND_LEN - 2);
    plan_ftie = -1;
    if (rng.below(3) == 0 && plan_fpeak < CAND_LEN - 1) begin
      if (rng.below(3) == 0) plan_ftie = CAND_LEN - 1;
      else plan_ftie = plan_fpeak + 1 + rng.below(CAND_LEN - 1 - plan_fpeak);
    end
    if (peak_kind == ATT_REJ_RATIO) plan_famp = rng.log_uniform(14.0, 22.0);
    else plan_famp = need * (1.5 + 4.0 * rng.unit_real());
    if (plan_famp > 2.0 ** 28) plan_famp = 2.0 ** 28;
    plan_fpeak_set = 0;
    plan_fr_mode   = rng.below(4);
  endfunction

  // Result values for frame n, from the plan and the reference's state before result(n).
  function automatic void gen_result(input int n, input bit fine, output longint p_re,
                                     output longint p_im, output longint rsc, output longint thr);
    longint ps_re;
    longint ps_im;
    int k;
    int off;
    kind_e kind;
    p_re = 0;
    p_im = 0;
    rsc  = 0;
    thr  = 0;
    case (ref_st)
      ST_SEARCH: begin
        if (n < ref_t0 || n - ref_t0 < WR_COARSE) begin
          // discarded or held off: values that would cross if they were read
          if (rng.below(4) != 0)
            gen_value(fine, rng.log_uniform(16.0, 24.0), K_TRUE, 0, PLATEAU_RSC_CAP, p_re, p_im,
                      rsc, thr, ps_re, ps_im);
          else
            gen_value(fine, rng.log_uniform(8.0, 24.0), quiet_kind(), 0, COARSE_RSC_CAP, p_re, p_im,
                      rsc, thr, ps_re, ps_im);
        end else if (plan_quiet > 0) begin
          plan_quiet--;
          gen_value(fine, rng.log_uniform(8.0, 24.0), quiet_kind(), 0, COARSE_RSC_CAP, p_re, p_im,
                    rsc, thr, ps_re, ps_im);
        end else begin
          // the crossing, k = 0 of the plateau
          gen_value(fine, plateau_amp(0), (rng.below(20) == 0) ? K_TRUE_EDGE : K_TRUE, 0,
                    PLATEAU_RSC_CAP, p_re, p_im, rsc, thr, ps_re, ps_im);
          if (plan_peak_k == 0) begin
            plan_peak_re = p_re;
            plan_peak_im = p_im;
          end
        end
      end
      ST_MAXSEARCH: begin
        k = n - ref_nx;
        if (k < plan_plateau) begin
          if (k == plan_tie_k) begin
            p_re = plan_peak_re;
            p_im = plan_peak_im;
            coarse_rsc_for(p_re, p_im, rsc, thr);
          end else begin
            gen_value(fine, plateau_amp(k), (rng.below(20) == 0) ? K_TRUE_EDGE : K_TRUE, 0,
                      PLATEAU_RSC_CAP, p_re, p_im, rsc, thr, ps_re, ps_im);
            if (k == plan_peak_k) begin
              plan_peak_re = p_re;
              plan_peak_im = p_im;
            end
          end
        end else begin
          kind = quiet_kind();
          if (kind == K_ZERO && rng.below(2) == 0) kind = K_RATIO;
          gen_value(fine, rng.log_uniform(8.0, 24.0), kind, 0, COARSE_RSC_CAP, p_re, p_im, rsc, thr,
                    ps_re, ps_im);
        end
      end
      ST_FINE: begin
        if (n < ref_t0) begin
          gen_value(fine, rng.log_uniform(16.0, 24.0), K_TRUE, 0, PLATEAU_RSC_CAP, p_re, p_im, rsc,
                    thr, ps_re, ps_im);
        end else if (n < ref_ws) begin
          // larger than the coming maximum and passing: ignored before the window
          gen_value(fine, plan_famp * (1.5 + rng.unit_real()), K_TRUE, ref_cr, FINE_RSC_CAP, p_re,
                    p_im, rsc, thr, ps_re, ps_im);
        end else begin
          off = n - ref_ws;
          if (off == plan_fpeak) fine_peak(p_re, p_im, rsc, thr);
          else if (off == plan_ftie && plan_fpeak_set) begin
            p_re = plan_fpeak_re;
            p_im = plan_fpeak_im;
            // the later equal maximum would pass if it were taken
            fine_rsc_for(p_re, p_im, cr_floor(), rsc, thr);
          end else begin
            // non-maximum values: passing ones where the attempt must fail, and
            // the reverse, so that only the maximum's compare can decide
            if (peak_kind == ATT_PASS || peak_kind == ATT_REJ_RATIO)
              kind = (rng.below(2) == 0) ? K_RATIO : K_RMIN;
            else kind = (rng.below(4) == 0) ? K_RATIO : K_TRUE;
            if (!make_value(
                    fine,
                    plan_famp * (0.3 + 0.55 * rng.unit_real()),
                    kind,
                    (kind == K_TRUE) ? cr_floor() : 0,
                    FINE_RSC_CAP,
                    p_re,
                    p_im,
                    rsc,
                    thr,
                    ps_re,
                    ps_im
                ))
              gen_value(fine, plan_famp * 0.5, K_RMIN, 0, FINE_RSC_CAP, p_re, p_im, rsc, thr, ps_re,
                        ps_im);
          end
        end
      end
      default: begin  // results not read: random values, half of them passing
        gen_value(fine, rng.log_uniform(8.0, 26.0), (rng.below(2) == 0) ? K_TRUE : quiet_kind(), 0,
                  fine ? FINE_RSC_CAP : COARSE_RSC_CAP, p_re, p_im, rsc, thr, ps_re, ps_im);
      end
    endcase
  endfunction

  function automatic real plateau_amp(int k);
    real rel;
    int  distance = (k > plan_peak_k) ? k - plan_peak_k : plan_peak_k - k;
    rel = 1.0 - 0.004 * real'(distance);
    if (rel < 0.3) rel = 0.3;
    if (k != plan_peak_k) rel = rel * 0.99;
    return plan_amp * rel;
  endfunction

  // A compare-true R for a given coarse P (the tie of the coarse maximum).
  function automatic void coarse_rsc_for(input longint p_re, input longint p_im, output longint rsc,
                                         output longint thr);
    longint mag;
    longint yres;
    int ang;
    longint hi;
    vsm_cordic_vec(p_re, p_im, mag, yres, ang);
    hi = (ref_thk > 0) ? ((mag <<< CMP_SHIFT_COARSE) - 1) / ref_thk : PLATEAU_RSC_CAP;
    if (hi > PLATEAU_RSC_CAP) hi = PLATEAU_RSC_CAP;
    rsc = (hi >= R_MIN) ? rng.range_long(R_MIN, hi) : R_MIN;
    thr = ref_thk * rsc;
  endfunction

  // A compare-true R_scaled at or above lo for a given fine P (the later tie).
  function automatic void fine_rsc_for(input longint p_re, input longint p_im, input longint lo,
                                       output longint rsc, output longint thr);
    longint mag;
    longint yres;
    int ang;
    longint hi;
    longint low;
    vsm_cordic_vec(p_re >>> SPEC_FINE_SHIFT, p_im >>> SPEC_FINE_SHIFT, mag, yres, ang);
    hi = (ref_thk > 0) ? ((mag <<< CMP_SHIFT_FINE) - 1) / ref_thk : FINE_RSC_CAP;
    if (hi > FINE_RSC_CAP) hi = FINE_RSC_CAP;
    low = (lo > R_MIN) ? lo : R_MIN;
    rsc = (hi >= low) ? rng.range_long(low, hi) : low;
    thr = ref_thk * rsc;
  endfunction

  // The fine maximum, passing or failing as the attempt asks.
  function automatic void fine_peak(output longint p_re, output longint p_im, output longint rsc,
                                    output longint thr);
    longint ps_re;
    longint ps_im;
    longint lo;
    case (peak_kind)
      ATT_REJ_RATIO: begin
        gen_value(1'b1, plan_famp, K_RATIO, ref_cr, FINE_RSC_CAP, p_re, p_im, rsc, thr, ps_re,
                  ps_im);
      end
      ATT_REJ_RMIN: begin
        gen_value(1'b1, plan_famp, K_RMIN, 0, FINE_RSC_CAP, p_re, p_im, rsc, thr, ps_re, ps_im);
      end
      ATT_REJ_ENERGY: begin
        if (cr_floor() > R_MIN)
          gen_value(1'b1, plan_famp, K_TRUE, R_MIN, cr_floor() - 1, p_re, p_im, rsc, thr, ps_re,
                    ps_im);
        else
          gen_value(1'b1, plan_famp, K_RMIN, 0, FINE_RSC_CAP, p_re, p_im, rsc, thr, ps_re, ps_im);
      end
      default: begin  // a passing maximum, sometimes with fr == cr >> 1 exactly
        lo = (cr_floor() > R_MIN) ? cr_floor() : R_MIN;
        if (plan_fr_mode == 0)
          gen_value(1'b1, plan_famp, K_TRUE, lo, lo, p_re, p_im, rsc, thr, ps_re, ps_im);
        else if (plan_fr_mode == 1 && ref_cr - 1 > lo)
          gen_value(1'b1, plan_famp, K_TRUE, lo, ref_cr - 1, p_re, p_im, rsc, thr, ps_re, ps_im);
        else
          gen_value(1'b1, plan_famp, K_TRUE, lo, FINE_RSC_CAP, p_re, p_im, rsc, thr, ps_re, ps_im);
      end
    endcase
    plan_fpeak_re  = p_re;
    plan_fpeak_im  = p_im;
    plan_fpeak_set = 1'b1;
  endfunction

  // ---------------------------------------------------------------- reference processing
  function automatic void ref_clear(int th);
    ref_st           = ST_SEARCH;
    ref_t0           = 0;
    ref_p            = 0;
    ref_nx           = 0;
    ref_cmag         = 0;
    ref_thc          = 0;
    ref_cr           = 0;
    ref_ws           = 0;
    ref_e            = 0;
    ref_taken        = 0;
    ref_nf           = 0;
    ref_fmag         = 0;
    ref_thf          = 0;
    ref_xf           = 0;
    ref_yf           = 0;
    ref_fr           = 0;
    ref_fcmp         = 0;
    ref_b_known      = 0;
    ref_b            = 0;
    ref_edge         = 0;
    ref_nedge        = 0;
    ref_tie_of       = -1;
    ref_edge_ws_seen = 0;
    ref_edge_e_seen  = 0;
    ref_thr          = 0;
    ref_cfo          = 0;
    ref_f            = -1;
    ref_sym_done     = 0;
    ref_ntimeout     = 0;
    ref_nreject      = 0;
    ref_thresh       = th;
    ref_thk          = thk_of(th);
  endfunction

  function automatic void post_restart(longint at, bit fine, int n);
    ev_t ev = ev_new(at, EV_RESTART);
    ev.fine = fine;
    ev.idx  = (n + 3) & 16'hffff;
    post(ev);
  endfunction

  function automatic void ref_result(int n, bit fine, longint p_re, longint p_im, longint rsc,
                                     longint thr, longint t18);
    longint ps_re;
    longint ps_im;
    longint mag;
    longint yres;
    int ang;
    bit ratio;
    bit cmp;
    bit would;
    longint t36;
    ev_t ev;
    t36 = t18 + (CYC_OUT - CYC_RES);
    n_results++;
    ps_re = fine ? (p_re >>> SPEC_FINE_SHIFT) : p_re;
    ps_im = fine ? (p_im >>> SPEC_FINE_SHIFT) : p_im;
    vsm_cordic_vec(ps_re, ps_im, mag, yres, ang);
    ang   = ang & 16'hffff;
    ratio = (mag <<< cmp_shift(fine)) > thr;
    would = ratio && (rsc >= R_MIN);
    if (!(ref_st inside {ST_SEARCH, ST_MAXSEARCH, ST_FINE})) return;
    // A vectoring request is required for every result that can change a decision;
    // for a discarded result or one before the fine window it is optional, but if
    // issued it must carry that frame's Ps in its cycle 19.
    ev = ev_new(t18 + (CYC_CREQ - CYC_RES), EV_CREQ);
    ev.mode = CORDIC_VEC;
    ev.x = ps_re;
    ev.y = ps_im;
    ev.level = !(n < ref_t0 || (ref_st == ST_FINE && n < ref_ws));
    post(ev);
    if (n < ref_t0) begin
      if (would && ref_st == ST_SEARCH) n_discard_bait++;
      return;
    end
    n_read++;
    cmp = would && (n - ref_t0 >= (fine ? WR_FINE : WR_COARSE));
    if (p_re == 0 && p_im == 0 && rsc == 0) n_zero_read++;
    if (ratio && rsc < R_MIN) n_rmin_block++;
    if ((mag <<< cmp_shift(fine)) == thr && rsc >= R_MIN) n_strict_eq++;
    if (would && !cmp && ref_st == ST_SEARCH) n_holdoff_block++;
    if (would && ref_st == ST_SEARCH && n - ref_t0 >= SHORT_LEN && n - ref_t0 < WR_COARSE)
      n_holdoff_wr++;
    if (cmp && ref_st == ST_SEARCH && n - ref_t0 == WR_COARSE) n_cross_at_wr++;
    if (rsc >= R_MIN && (mag <<< CMP_SHIFT_FINE) <= thr && thr < (mag <<< CMP_SHIFT_COARSE)) begin
      if (!fine && ref_st inside {ST_SEARCH, ST_MAXSEARCH}) n_gap_coarse++;
      if (fine && ref_st == ST_FINE && n >= ref_ws && n <= ref_e) n_gap_fine++;
    end
    case (ref_st)
      ST_SEARCH: begin
        if (cmp) begin
          ref_st   = ST_MAXSEARCH;
          ref_p    = n;
          ref_nx   = n;
          ref_cmag = mag;
          ref_thc  = ang;
          ref_cr   = rsc;
          n_crossings++;
          post_state(t36, ST_MAXSEARCH);
        end
      end
      ST_MAXSEARCH: begin
        if (!cmp) begin
          if (n - ref_nx == MAX_SEARCH) n_ts_boundary++;
          ref_st = ST_FINE;
          ref_ws = ref_p + CAND_START;
          ref_e = ref_ws + CAND_LEN - 1;
          ref_t0 = n + 3;
          ref_taken = 0;
          ref_tie_of = -1;
          ev = ev_new(t36, EV_DET);
          ev.level = 1'b1;
          post(ev);
          post_restart(t36, 1'b1, n);
          post_state(t36, ST_FINE);
          plan_fine();
        end else begin
          if (mag == ref_cmag) n_tie_coarse++;
          if (mag > ref_cmag) begin
            ref_p    = n;
            ref_cmag = mag;
            ref_thc  = ang;
            ref_cr   = rsc;
          end
          if (n - ref_nx >= MAX_SEARCH) begin
            n_timeouts++;
            if (ref_ntimeout < CNT_MAX) ref_ntimeout++;
            ref_st = ST_SEARCH;
            ref_t0 = n + 3;
            post_restart(t36, 1'b0, n);
            post_state(t36, ST_SEARCH);
            new_attempt();
          end
        end
      end
      default: begin  // ST_FINE
        if (n >= ref_ws && n <= ref_e) begin
          if (ref_taken && mag == ref_fmag) begin
            n_tie_fine++;
            ref_tie_of = ref_nf;
          end
          if (!ref_taken || mag > ref_fmag) begin
            ref_taken = 1;
            ref_nf    = n;
            ref_fmag  = mag;
            ref_thf   = ang;
            ref_xf    = ps_re;
            ref_yf    = ps_im;
            ref_fr    = rsc;
            ref_fcmp  = cmp;
          end
          if (n == ref_e) begin
            if (ref_nf == ref_ws || ref_nf == ref_e) begin
              // the maximum on an edge of the window: rejected, whatever its compare
              if (ref_nf == ref_ws) begin
                n_edge_ws++;
                ref_edge_ws_seen = 1;
                if (ref_tie_of == ref_ws) n_edge_tie++;
              end else begin
                n_edge_e++;
                ref_edge_e_seen = 1;
              end
              if (ref_fcmp && ref_fr >= cr_floor()) begin
                n_edge_would_pass++;
                n_edge_pass_at[(ref_nf==ref_ws)?0 : 1]++;
              end else begin
                n_edge_would_fail++;
                n_edge_fail_at[(ref_nf==ref_ws)?0 : 1]++;
              end
              if (ref_nedge < CNT_MAX) ref_nedge++;
              ref_edge = 1;
              ref_st = ST_SEARCH;
              ref_t0 = n + 3;
              ev = ev_new(t36, EV_DET);
              ev.level = 1'b0;
              post(ev);
              post_restart(t36, 1'b0, n);
              post_state(t36, ST_SEARCH);
              new_attempt();
            end else if (ref_fcmp && ref_fr >= cr_floor()) begin
              if (ref_nf == ref_ws + 1 || ref_nf == ref_e - 1) n_pass_near_edge++;
              ref_pass(t18);
            end else begin
              if (!ref_fcmp && ref_fr < R_MIN) n_rej_rmin++;
              else if (!ref_fcmp) n_rej_ratio++;
              else n_rej_energy++;
              if (ref_nreject < CNT_MAX) ref_nreject++;
              ref_st = ST_SEARCH;
              ref_t0 = n + 3;
              ev = ev_new(t36, EV_DET);
              ev.level = 1'b0;
              post(ev);
              post_restart(t36, 1'b0, n);
              post_state(t36, ST_SEARCH);
              new_attempt();
            end
          end
        end else if (n < ref_ws && mag > plan_famp * 1.6467602 && plan_famp > 0) begin
          n_prewin_bait++;
        end
      end
    endcase
  endfunction

  // Window end with a passing maximum: boundary, rotation, vectoring and cfo.
  function automatic void ref_pass(longint t18);
    int rot;
    longint xo;
    longint yo;
    int zres;
    longint xr;
    longint yr;
    longint mag2;
    longint yres2;
    int thr_ang;
    ev_t ev;
    n_passes++;
    n_pass_gap[cap_gap_mode]++;
    if (cap_wrap) n_wrap_pass++;
    if (ref_fr == cr_floor()) n_pass_fr_eq_cr++;
    if (ref_fr < ref_cr) n_pass_fr_below_cr++;
    ref_b = ref_nf + 1;
    ref_b_known = 1;
    rot = (-(8 * ref_thc)) & 16'hffff;
    vsm_cordic_rot(ref_xf, ref_yf, rot, xo, yo, zres);
    xr = sx32(xo);
    yr = sx32(yo);
    vsm_cordic_vec(xr, yr, mag2, yres2, thr_ang);
    ref_thr = thr_ang & 16'hffff;
    ref_cfo = 8 * s16(ref_thc) + s16(ref_thr);
    ref_st  = ST_POST;
    ref_f   = ref_e + POST_EXTRA;
    post_state(t18 + (CYC_OUT - CYC_RES), ST_ESTIMATE);
    ev = ev_new(t18 + (CYC_OUT - CYC_RES), EV_CREQ);
    ev.mode = CORDIC_ROT;
    ev.level = 1'b1;
    ev.x = ref_xf;
    ev.y = ref_yf;
    ev.angle = rot;
    post(ev);
    ev = ev_new(t18 + (CYC_VEC2 - CYC_RES), EV_CREQ);
    ev.mode = CORDIC_VEC;
    ev.x = xr;
    ev.y = yr;
    ev.level = 1'b1;
    post(ev);
    ev = ev_new(t18 + (CYC_CFO - CYC_RES), EV_CFO);
    ev.cfo = ref_cfo;
    post(ev);
    post_state(t18 + (CYC_CFO - CYC_RES), ST_POST);
  endfunction

  // Header of the capture frozen at F (absolute index m).
  function automatic vs_hdr_t ref_header(int m, bit clip_seen, bit ovr_seen);
    vs_hdr_t h;
    int written = m + 1;
    int n_cap = (written < DEPTH) ? written : DEPTH;
    int first = m - n_cap + 1;
    h.clip       = clip_seen;
    h.overrun    = ovr_seen;
    h.edge_rej   = ref_edge;
    h.short_cap  = (n_cap < DEPTH);
    h.n_cap      = NCAP_W'(n_cap);
    h.first_addr = ADDR_W'(first % DEPTH);
    h.b_pos      = IDX_W'(ref_b - first);
    h.p_pos      = IDX_W'(ref_p - first);
    h.thc        = ANG_W'(ref_thc);
    h.thf        = ANG_W'(ref_thf);
    h.thr        = ANG_W'(ref_thr);
    h.cfo        = CFO_W'(ref_cfo);
    h.cmag       = MAG_HDR_W'(ref_cmag);
    h.cr         = MAG_HDR_W'(ref_cr);
    h.fmag       = MAG_HDR_W'(ref_fmag);
    h.n_timeout  = CNT_W'(ref_ntimeout);
    h.n_reject   = CNT_W'(ref_nreject);
    h.n_edge     = CNT_W'(ref_nedge);
    return h;
  endfunction

  function automatic void check_hdr();
    n_hdr_checks++;
    `CHECK(hdr.clip === exp_hdr.clip, $sformatf("hdr clip %b, expected %b", hdr.clip, exp_hdr.clip
           ));
    `CHECK(hdr.overrun === exp_hdr.overrun, $sformatf(
           "hdr overrun %b, expected %b", hdr.overrun, exp_hdr.overrun));
    `CHECK(hdr.edge_rej === exp_hdr.edge_rej, $sformatf(
           "hdr edge_rej %b, expected %b", hdr.edge_rej, exp_hdr.edge_rej));
    `CHECK(hdr.short_cap === exp_hdr.short_cap, $sformatf(
           "hdr short_cap %b, expected %b", hdr.short_cap, exp_hdr.short_cap));
    `CHECK(hdr.n_cap === exp_hdr.n_cap, $sformatf(
           "hdr n_cap %0d, expected %0d", hdr.n_cap, exp_hdr.n_cap));
    `CHECK(hdr.first_addr === exp_hdr.first_addr, $sformatf(
           "hdr first_addr %0d, expected %0d", hdr.first_addr, exp_hdr.first_addr));
    `CHECK(hdr.b_pos === exp_hdr.b_pos, $sformatf(
           "hdr b_pos %0d, expected %0d", hdr.b_pos, exp_hdr.b_pos));
    `CHECK(hdr.p_pos === exp_hdr.p_pos, $sformatf(
           "hdr p_pos %0d, expected %0d", hdr.p_pos, exp_hdr.p_pos));
    `CHECK(hdr.thc === exp_hdr.thc, $sformatf("hdr thc %h, expected %h", hdr.thc, exp_hdr.thc));
    `CHECK(hdr.thf === exp_hdr.thf, $sformatf("hdr thf %h, expected %h", hdr.thf, exp_hdr.thf));
    `CHECK(hdr.thr === exp_hdr.thr, $sformatf("hdr thr %h, expected %h", hdr.thr, exp_hdr.thr));
    `CHECK(hdr.cfo === exp_hdr.cfo, $sformatf("hdr cfo %0d, expected %0d", hdr.cfo, exp_hdr.cfo));
    `CHECK(hdr.cmag === exp_hdr.cmag, $sformatf("hdr cmag %0d, expected %0d", hdr.cmag, exp_hdr.cmag
           ));
    `CHECK(hdr.cr === exp_hdr.cr, $sformatf("hdr cr %0d, expected %0d", hdr.cr, exp_hdr.cr));
    `CHECK(hdr.fmag === exp_hdr.fmag, $sformatf("hdr fmag %0d, expected %0d", hdr.fmag, exp_hdr.fmag
           ));
    `CHECK(hdr.n_timeout === exp_hdr.n_timeout, $sformatf(
           "hdr n_timeout %0d, expected %0d", hdr.n_timeout, exp_hdr.n_timeout));
    `CHECK(hdr.n_reject === exp_hdr.n_reject, $sformatf(
           "hdr n_reject %0d, expected %0d", hdr.n_reject, exp_hdr.n_reject));
    `CHECK(hdr.n_edge === exp_hdr.n_edge, $sformatf(
           "hdr n_edge %0d, expected %0d", hdr.n_edge, exp_hdr.n_edge));
  endfunction

  // ---------------------------------------------------------------- per-clock process
  function automatic void apply_events();
    ev_t kept[$];
    p_restart = 0;
    p_sym = 0;
    p_creq = 0;
    p_creq_opt = 0;
    foreach (events[i]) begin
      ev_t ev = events[i];
      if (ev.at < cyc) fail($sformatf("bench: event %0d of clock %0d left over", ev.kind, ev.at));
      else if (ev.at > cyc) kept.push_back(ev);
      else begin
        case (ev.kind)
          EV_STATE: exp_state = ev.st;
          EV_DET:   exp_det = ev.level;
          EV_RESTART: begin
            if (p_restart) fail("bench: two restarts in one clock");
            p_restart = 1;
            p_restart_fine = ev.fine;
            p_restart_idx = ev.idx;
          end
          EV_CREQ: begin
            if (p_creq) fail("bench: two CORDIC requests expected in one clock");
            p_creq = 1;
            p_creq_opt = !ev.level;
            p_creq_mode = ev.mode;
            p_creq_x = ev.x;
            p_creq_y = ev.y;
            p_creq_angle = ev.angle;
          end
          EV_CFO: begin
            exp_cfo_valid = 1;
            exp_cfo = ev.cfo;
            n_cfo++;
          end
          EV_FROZEN: begin
            exp_frozen = 1;
            exp_state = ST_FROZEN;
            exp_hdr = pending_hdr;
            n_freeze++;
          end
          EV_SYM: begin
            p_sym = 1;
            n_sym++;
          end
          EV_ARM: begin
            exp_det = 0;
            exp_frozen = 0;
            exp_cfo_valid = 0;
            exp_cfo = 0;
            exp_state = ST_SEARCH;
            exp_thk_valid = 1;
            exp_thk = ev.thk;
          end
          default: begin  // EV_RESET
            exp_det = 0;
            exp_frozen = 0;
            exp_cfo_valid = 0;
            exp_cfo = 0;
            exp_state = ST_IDLE;
            exp_thk_valid = 0;
          end
        endcase
      end
    end
    events = kept;
  endfunction

  function automatic void check_outputs();
    `CHECK(det === exp_det, $sformatf("det_o %b, expected %b", det, exp_det));
    `CHECK(frozen === exp_frozen, $sformatf("frozen_o %b, expected %b", frozen, exp_frozen));
    `CHECK(cfo_valid === exp_cfo_valid, $sformatf(
           "cfo_valid_o %b, expected %b", cfo_valid, exp_cfo_valid));
    `CHECK(cfo === CFO_W'(exp_cfo), $sformatf("cfo_o %0d, expected %0d", cfo, exp_cfo));
    `CHECK(sym_start === p_sym, $sformatf("sym_start_o %b, expected %b", sym_start, p_sym));
    `CHECK(restart.valid === p_restart, $sformatf(
           "restart_o.valid %b, expected %b", restart.valid, p_restart));
    if (restart.valid === 1'b1 && p_restart)
      `CHECK(restart.fine === p_restart_fine && 32'(restart.at_idx) == p_restart_idx, $sformatf(
             "restart_o fine %b at %0d, expected fine %b at %0d",
             restart.fine,
             restart.at_idx,
             p_restart_fine,
             p_restart_idx));
    if (p_creq_opt) begin
      if (cordic_req.valid === 1'b1) n_opt_creq_seen++;
      else n_opt_creq_skipped++;
      `CHECK(cordic_req.valid !== 1'bx, "cordic_req_o.valid unknown");
    end else begin
      `CHECK(cordic_req.valid === p_creq, $sformatf(
             "cordic_req_o.valid %b, expected %b", cordic_req.valid, p_creq));
    end
    if (cordic_req.valid === 1'b1 && p_creq) begin
      `CHECK(cordic_req.mode === p_creq_mode && sx_cin(cordic_req.x) == sx32(p_creq_x) && sx_cin(
             cordic_req.y) == sx32(p_creq_y
             ) && (p_creq_mode == CORDIC_VEC || 32'(cordic_req.angle) == p_creq_angle), $sformatf(
             "cordic_req_o mode %0d x %0d y %0d angle %h, expected %0d %0d %0d %h",
             cordic_req.mode,
             sx_cin(
                 cordic_req.x
             ),
             sx_cin(
                 cordic_req.y
             ),
             cordic_req.angle,
             p_creq_mode,
             p_creq_x,
             p_creq_y,
             p_creq_angle[15:0]
             ));
      `CHECK(cordic_ready === 1'b1, "CORDIC request while the CORDIC is not ready");
    end
    if (exp_thk_valid)
      `CHECK(32'(thk) == exp_thk, $sformatf("thk_o %0d, expected %0d", thk, exp_thk));
    if (exp_frozen) check_hdr();
    if (exp_in_reset)
      `CHECK(run === 1'b0 && det === 1'b0 && frozen === 1'b0 && cfo_valid === 1'b0,
             "outputs not at their reset values in reset");
  endfunction

  function automatic void present_sample();
    int m = n_abs;
    bit runs;
    vs_state_e st_view;
    smp.valid = 1'b1;
    smp.idx   = IDX_W'(m);
    smp.i     = SAMPLE_W'(rng.next64());
    smp.q     = SAMPLE_W'(rng.next64());
    if (!exp_in_reset) begin
      runs = exp_state inside {ST_SEARCH, ST_MAXSEARCH, ST_FINE, ST_ESTIMATE, ST_POST};
      `CHECK(run === runs, $sformatf("run_o %b in cycle 0 of frame %0d, expected %b", run, m, runs
             ));
      st_view = (state == ST_ESTIMATE) ? ST_POST : state;
      `CHECK(st_view === ((exp_state == ST_ESTIMATE) ? ST_POST : exp_state), $sformatf(
             "state_o %0d in cycle 0 of frame %0d, expected %0d", state, m, exp_state));
    end
    // the last frame to run: frozen_o and the header in its cycle 5
    if (ref_st == ST_POST && m == ref_f) begin
      ev_t ev;
      if (clip_lvl) n_clip_f_seen++;
      else if (clip_next) n_clip_f_late++;
      pending_hdr = ref_header(m, clip_lvl, ovr_lvl);
      if (ref_ntimeout == CNT_MAX) n_sat_timeout++;
      if (ref_nreject == CNT_MAX) n_sat_reject++;
      if (ref_nedge == CNT_MAX) n_sat_edge++;
      if (ref_edge_ws_seen && ref_edge_e_seen) n_seq_both++;
      if (ref_nedge > 0 && ref_nreject > 0) n_edge_and_fine++;
      ref_st = ST_FROZEN;
      ev = ev_new(cyc + CYC_FRZ, EV_FROZEN);
      post(ev);
    end
    if (ref_b_known && !ref_sym_done && m == ref_b + SYM_PER) begin
      ref_sym_done = 1;
      post(ev_new(cyc + CYC_SYM, EV_SYM));
    end
    // (a reset asserted in this clock has not reached run_o yet: nothing runs)
    if (run === 1'b1 && rst_n) begin
      if (sch_pending && IDX_W'(m) == IDX_W'(sch_pending_idx)) begin
        sch_fine = sch_pending_fine;
        sch_pending = 0;
      end
      frames.push_back('{at: cyc + CYC_RES, n: m, fine: sch_fine});
    end
    n_abs++;
  endfunction

  function automatic void present_result();
    frame_t fr = frames.pop_front();
    longint p_re;
    longint p_im;
    longint rsc;
    longint thr;
    gen_result(fr.n, fr.fine, p_re, p_im, rsc, thr);
    res.valid = 1'b1;
    res.idx = IDX_W'(fr.n);
    res.fine = fr.fine;
    res.p_re = ACC_W'(p_re);
    res.p_im = ACC_W'(p_im);
    res.r = fr.fine ? ACC_W'((rsc <<< SPEC_FINE_SHIFT) + longint'(rng.below(8))) : ACC_W'(rsc);
    res.r_scaled = RSC_W'(rsc);
    res.th_r = THR_W'(thr);
    ref_result(fr.n, fr.fine, p_re, p_im, rsc, thr, cyc);
  endfunction

  function automatic void do_arm();
    ev_t ev;
    n_arms++;
    n_arm_in_state[exp_in_reset?0 : int'(exp_state)]++;
    arm = 1'b1;
    thresh = 8'(arm_req_thresh);
    drop_events_after(cyc);
    ev = ev_new(cyc + 1, EV_ARM);
    ev.thk = int'(thk_of(arm_req_thresh));
    post(ev);
    ref_clear(arm_req_thresh);
    new_attempt();
    frames.delete();
    sch_fine = 0;
    sch_pending = 0;
    n_abs = 0;
    clip_next = 0;
    ovr_next = 0;
    next_smp_at = cyc + 1 + ((rng.below(3) == 0) ? 0 : rng.below(30));
  endfunction

  task automatic clock_step();
    bit arm_now;
    bit due;
    cyc++;
    if (cyc > WATCHDOG_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", WATCHDOG_CLOCKS);
      $fatal(1);
    end
    apply_events();
    check_outputs();
    if (restart.valid === 1'b1 && rst_n) begin
      sch_pending = 1;
      sch_pending_fine = restart.fine;
      sch_pending_idx = int'(restart.at_idx);
    end
    // inputs of this clock
    arm = 1'b0;
    thresh = 8'(rng.next64());
    smp = '0;
    smp.idx = IDX_W'(rng.next64());
    smp.i = SAMPLE_W'(rng.next64());
    res = '0;
    res.idx = IDX_W'(rng.next64());
    res.p_re = ACC_W'(rng.next64());
    res.p_im = ACC_W'(rng.next64());
    res.r_scaled = RSC_W'(rng.next64());
    res.th_r = THR_W'(rng.next64());
    arm_now = 1'b0;
    due = frames.size() > 0 && frames[0].at == cyc;
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end else if (reset_req) begin
      reset_req = 0;
      n_resets++;
      rst_n = 1'b0;
      reset_left = reset_len;
      exp_in_reset = 1;
      drop_events_after(cyc);
      post(ev_new(cyc + 1, EV_RESET));
      ref_clear(0);
      ref_st = ST_IDLE;
      frames.delete();
      sch_fine = 0;
      sch_pending = 0;
      clip_lvl = 0;
      ovr_lvl = 0;
    end else if (arm_req && rst_n && arm_align && !due && arm_wait < 40) begin
      arm_wait++;  // the arm pulse waits for a clock with a result due
    end else if (arm_req && rst_n) begin
      arm_req = 0;
      arm_wait = 0;
      arm_now = 1'b1;
      exp_in_reset = 0;
      do_arm();
    end
    // the front end's sticky flags; cleared by the arm pulse, seen from the next clock
    if (!arm_now && !exp_in_reset) begin
      if (clip_next) clip_lvl = 1;
      if (ovr_next) ovr_lvl = 1;
      clip_next = 0;
      ovr_next  = 0;
      if (rng.below(400000) == 0) clip_lvl = 1;
      if (rng.below(400000) == 0) ovr_lvl = 1;
    end
    if (smp_on && cyc >= next_smp_at) begin
      // around the last frame, set the flags in its cycle 0 or just after it
      if (!arm_now && ref_st == ST_POST && n_abs == ref_f) begin
        case (rng.below(
            4
        ))
          0: clip_lvl = 1;
          1: clip_next = 1;
          default: ;
        endcase
        case (rng.below(
            4
        ))
          0: ovr_lvl = 1;
          1: ovr_next = 1;
          default: ;
        endcase
      end
      if (arm_now) begin
        // a sample of the old capture in the arm clock: cancelled
        smp.valid = 1'b1;
        smp.idx   = IDX_W'(n_abs + 5);
      end else begin
        present_sample();
        next_smp_at = cyc + gap_clocks();
      end
    end
    if (arm_now && due && rng.below(2) == 0) begin
      // a result of a cancelled frame in the arm clock itself: never read
      res.valid = 1'b1;
      n_arm_clock_res++;
    end
    if (frames.size() > 0 && frames[0].at == cyc && !arm_now) present_result();
    else if (frames.size() > 0 && frames[0].at < cyc) begin
      fail("bench: result slot missed");
      void'(frames.pop_front());
    end
    clip = arm_now ? clip : clip_lvl;
    overrun = arm_now ? overrun : ovr_lvl;
    if (arm_now) begin
      clip_lvl = 0;
      ovr_lvl  = 0;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    arm = 1'b0;
    thresh = '0;
    smp = '0;
    clip = 1'b0;
    overrun = 1'b0;
    res = '0;
    forever begin
      @(posedge clk);
      #1;
      clock_step();
    end
  end

  // ---------------------------------------------------------------- sequence
  task automatic wait_clocks(int count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic arm_with(int th);
    arm_req_thresh = th;
    arm_align = (rng.below(4) == 0);
    arm_req = 1;
    while (arm_req) wait_clocks(1);
  endtask

  task automatic reset_for(int len);
    reset_len = len;
    reset_req = 1;
    while (reset_req || reset_left > 0) wait_clocks(1);
  endtask

  function automatic int pick_thresh();
    int unsigned draw = rng.below(20);
    if (draw == 0) return 0;
    if (draw == 1) return 255;
    return 16 + rng.below(240);
  endfunction

  // Run the capture until it has frozen and its symbol-start pulse is past.
  task automatic finish_capture(int extra);
    longint limit = cyc + 64'd20_000_000;
    while (!(exp_frozen && ref_sym_done && events.size() == 0) && cyc < limit) wait_clocks(16);
    if (cyc >= limit) fail("capture did not freeze in time");
    wait_clocks(extra);
  endtask

  // Arm again once the reference reaches the state, after a random delay.
  task automatic abort_in(vs_state_e target, int delay);
    longint limit = cyc + 64'd12_000_000;
    while (exp_state != target && cyc < limit) wait_clocks(1);
    if (cyc >= limit) fail($sformatf("state %0d not reached for an arm", target));
    wait_clocks(delay);
  endtask

  initial begin
    longint unsigned seed;
    string reasons;
    int unsigned act;
    vs_state_e target;
    int delay;
    seed = DEFAULT_SEED;
    void'($value$plusargs("seed=%d", seed));
    rng = new((seed == 0) ? DEFAULT_SEED : seed);
    foreach (n_arm_in_state[i]) n_arm_in_state[i] = 0;
    foreach (n_pass_gap[i]) n_pass_gap[i] = 0;
    ref_clear(0);
    ref_st = ST_IDLE;
    exp_in_reset = 1;
    reasons = "";
    #1;
    wait_clocks(5);
    rst_n = 1'b1;
    exp_in_reset = 0;
    post(ev_new(cyc + 1, EV_RESET));
    wait_clocks(200);  // samples in IDLE: nothing runs

    // directed: all-zero results never trigger, then a capture
    cap_gap_mode = 0;
    cap_zero = 1;
    cap_first_quiet = 3000;
    cap_pass_permille = 1000;
    arm_with(128);
    wait_clocks(16 * 2000);
    cap_zero = 0;
    finish_capture(100);

    // directed: every gap mode, passes and rejections
    for (int mode = 0; mode < 5; mode++) begin
      for (int rep = 0; rep < 6; rep++) begin
        cap_gap_mode = mode;
        cap_pass_permille = 400;
        arm_with(pick_thresh());
        finish_capture(rng.below(400));
      end
    end

    // directed: index wrap past 65535 in one long SEARCH
    cap_gap_mode = 0;
    cap_wrap = 1;
    cap_first_quiet = 70000;
    cap_pass_permille = 1000;
    arm_with(100);
    finish_capture(50);
    cap_wrap = 0;

    // directed: edge maxima at ws and at E in one capture, with a fine rejection
    // between them, then a pass: the header counts both kinds and keeps the flag
    for (int rep = 0; rep < 4; rep++) begin
      cap_gap_mode = (rep < 2) ? 0 : 3;
      cap_force_seq = '{ATT_EDGE_WS, ATT_REJ_RATIO, ATT_EDGE_E, ATT_EDGE_WS, ATT_PASS};
      cap_pass_permille = 1000;
      arm_with(pick_thresh());
      finish_capture(rng.below(200));
    end

    // directed: counters saturate at 255 (time-outs, fine and edge rejections)
    cap_gap_mode = 0;
    cap_force_timeouts = 258;
    cap_force_rejects = 257;
    cap_force_edges = 257;
    cap_pass_permille = 1000;
    arm_with(90);
    finish_capture(50);

    // random: arm in every state, resets in operation, all gap modes
    for (int cap = 0; cap < 70; cap++) begin
      act = rng.below(10);
      cap_gap_mode = rng.below(5);
      cap_pass_permille = 300 + rng.below(500);
      arm_with(pick_thresh());
      if (act < 6) begin
        target = vs_state_e'(1 + rng.below(6));
        delay  = (target == ST_ESTIMATE) ? rng.below(40) : rng.below(16 * 40);
        abort_in(target, delay);
      end else if (act < 8) begin
        finish_capture(rng.below(300));
      end else begin
        abort_in(vs_state_e'(1 + rng.below(6)), rng.below(200));
        reset_for(1 + rng.below(5));
        wait_clocks(rng.below(400));  // samples in IDLE, then the next arm is from IDLE
      end
    end
    arm_with(pick_thresh());
    finish_capture(100);
    smp_on = 0;
    wait_clocks(200);

    // every check ran
    if (checks < 1_000_000) reasons = {reasons, " too few checks;"};
    if (n_passes < 60) reasons = {reasons, " too few passing windows;"};
    if (n_freeze < 50) reasons = {reasons, " too few freezes;"};
    if (n_sym < 40) reasons = {reasons, " too few symbol-start pulses;"};
    if (n_cfo < 50) reasons = {reasons, " too few estimates;"};
    if (n_hdr_checks < 5000) reasons = {reasons, " too few header checks;"};
    if (n_timeouts < 270) reasons = {reasons, " too few search time-outs;"};
    if (n_rej_ratio < 30) reasons = {reasons, " too few ratio rejections;"};
    if (n_rej_rmin < 30) reasons = {reasons, " too few r_min rejections;"};
    if (n_rej_energy < 30) reasons = {reasons, " too few energy rejections;"};
    if (n_pass_fr_eq_cr < 5 || n_pass_fr_below_cr < 5)
      reasons = {reasons, " too few passes at the energy floor cr >> 1 or below cr;"};
    if (n_edge_ws < 20 || n_edge_e < 20) reasons = {reasons, " too few edge rejections;"};
    if (n_edge_pass_at[0] < 5 || n_edge_pass_at[1] < 5 || n_edge_fail_at[0] < 5 ||
        n_edge_fail_at[1] < 5)
      reasons = {reasons, " too few edge maxima that pass or fail the compare;"};
    if (n_edge_tie < 2) reasons = {reasons, " too few edge maxima at ws with a later tie;"};
    if (n_pass_near_edge < 5) reasons = {reasons, " too few passes next to a window edge;"};
    if (n_sat_edge < 1) reasons = {reasons, " edge count never saturated;"};
    if (n_seq_both < 4) reasons = {reasons, " too few captures with edges at ws and at E;"};
    if (n_edge_and_fine < 5)
      reasons = {reasons, " too few captures with edge and fine rejections;"};
    if (n_gap_coarse < 1000 || n_gap_fine < 100)
      reasons = {reasons, " too few results between the two compare shifts;"};
    if (n_holdoff_wr < 500 || n_cross_at_wr < 3)
      reasons = {reasons, " too few results at the coarse hold-off of 128;"};
    if (CFG.short_len != 32'(SHORT_LEN) || CFG.fine_lag != 32'(FINE_LAG) ||
        CFG.fine_win != 32'(FINE_WIN) || CFG.max_search != 32'(MAX_SEARCH) ||
        CFG.r_min != 32'(R_MIN) || CFG.fine_cand_start != 32'(CAND_START) ||
        CFG.fine_cand_len != 32'(CAND_LEN) || CFG.post_extra != 32'(POST_EXTRA) ||
        CFG.cp_len != 32'(CP_LEN) || CFG.depth != 32'(DEPTH))
      reasons = {reasons, " the package's default configuration is not the specification's;"};
    if (n_tie_coarse < 10 || n_tie_fine < 10) reasons = {reasons, " too few ties;"};
    if (n_zero_read < 2000) reasons = {reasons, " too few all-zero results;"};
    if (n_rmin_block < 1000) reasons = {reasons, " too few results below r_min;"};
    if (n_strict_eq < 200) reasons = {reasons, " too few results at the strict bound;"};
    if (n_holdoff_block < 1000) reasons = {reasons, " too few held-off results;"};
    if (n_discard_bait < 100) reasons = {reasons, " too few discarded results;"};
    if (n_prewin_bait < 1000) reasons = {reasons, " too few results before the window;"};
    if (n_wrap_pass < 1) reasons = {reasons, " no capture past the index wrap;"};
    if (n_sat_timeout < 1 || n_sat_reject < 1) reasons = {reasons, " counters never saturated;"};
    if (n_arm_clock_res < 3) reasons = {reasons, " too few results in an arm clock;"};
    if (n_resets < 5) reasons = {reasons, " too few resets in operation;"};
    if (n_ts_boundary < 3) reasons = {reasons, " too few maxima one sample before a time-out;"};
    if (n_clip_f_seen < 3 || n_clip_f_late < 3)
      reasons = {reasons, " too few flag changes at the last frame;"};
    for (int s = 0; s < 7; s++)
    if (n_arm_in_state[s] < 2)
      reasons = {reasons, $sformatf(" arm in state %0d only %0d times;", s, n_arm_in_state[s])};
    for (int g = 0; g < 5; g++)
    if (n_pass_gap[g] < 3)
      reasons = {reasons, $sformatf(" gap mode %0d passed %0d times;", g, n_pass_gap[g])};
    $display("detect: %0d checks, %0d results (%0d read), %0d crossings, %0d time-outs", checks,
             n_results, n_read, n_crossings, n_timeouts);
    $display("detect: %0d passes, rejections %0d ratio %0d r_min %0d energy, %0d fr == cr >> 1",
             n_passes, n_rej_ratio, n_rej_rmin, n_rej_energy, n_pass_fr_eq_cr);
    $display("detect: %0d passes with fr below cr", n_pass_fr_below_cr);
    $display("detect: edge rejections %0d ws %0d E (%0d would pass, %0d would fail, %0d tied)",
             n_edge_ws, n_edge_e, n_edge_would_pass, n_edge_would_fail, n_edge_tie);
    $display("detect: would pass %0d at ws %0d at E, would fail %0d at ws %0d at E",
             n_edge_pass_at[0], n_edge_pass_at[1], n_edge_fail_at[0], n_edge_fail_at[1]);
    $display("detect: %0d passes next to an edge, %0d captures with ws and E edges,",
             n_pass_near_edge, n_seq_both);
    $display("detect: %0d with edge and fine rejections, edge count saturated %0d times",
             n_edge_and_fine, n_sat_edge);
    $display(
        "detect: between the shifts %0d coarse %0d fine; hold-off 64..127: %0d, crossings at 128: %0d",
        n_gap_coarse, n_gap_fine, n_holdoff_wr, n_cross_at_wr);
    $display("detect: ties %0d coarse %0d fine, %0d freezes, %0d sym", n_tie_coarse, n_tie_fine,
             n_freeze, n_sym);
    $display("detect: %0d zero, %0d below r_min, %0d strict, %0d held off, %0d discarded",
             n_zero_read, n_rmin_block, n_strict_eq, n_holdoff_block, n_discard_bait);
    $display("detect: %0d arms, %0d resets, %0d generator misses, %0d clocks", n_arms, n_resets,
             n_gen_miss, cyc);
    foreach (error_kinds[kind])
    $display("detect: %0d errors of kind '%s'", error_kinds[kind], kind);
    $display("detect: %0d optional CORDIC requests issued, %0d not issued", n_opt_creq_seen,
             n_opt_creq_skipped);
    if (errors > 0) reasons = {reasons, $sformatf(" %0d check(s) failed;", errors)};
    if (reasons != "") begin
      $display("TEST FAILED:%s", reasons);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

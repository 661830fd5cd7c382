// DPI-C imports of the chan_est reference model (chan_est specification, "Verification");
// the C side is tests/chan_est/model/cem.h.

package cem_dpi_pkg;

  localparam int CEM_N = 512;
  localparam int CEM_TAPS_MAX = 16;
  localparam int CEM_PIPE_LAT = 8;
  localparam int CEM_Q_LAT = 6;
  localparam int CEM_DIV_CLKS = 30;
  localparam int CEM_LD_CLKS = 35;
  localparam int CEM_LD_ZERO_CLKS = 5;
  localparam int CEM_H_BOUND = 16389;
  localparam int CEM_STORE_MAX = 23172;
  localparam int CEM_CFO_W = 20;
  localparam int CEM_KIND_PAY = 1;
  localparam int CEM_KIND_EST = 2;
  localparam int CEM_ENT_ACTIVE = 0;
  localparam int CEM_ENT_ZERO = 1;
  localparam int CEM_ENT_UNLOADED = 2;
  // events: flag bit and count index, in the order of the ports
  localparam int CEM_CNT_NOEST = 0;
  localparam int CEM_CNT_SINGLE = 1;
  localparam int CEM_CNT_INCOMPLETE = 2;
  localparam int CEM_CNT_LDFRAME = 3;
  localparam int CEM_CNT_MISSING = 4;
  localparam int CEM_NCNT = 5;
  // cover points of the test plan (cem.h, CEM_CV_*)
  localparam int CEM_CV_LD_RD_WAIT = 0;
  localparam int CEM_CV_LD_WR_PASS = 1;
  localparam int CEM_CV_SQ_WAIT = 2;
  localparam int CEM_CV_UNSWEPT = 3;
  localparam int CEM_CV_REPLAY = 4;
  localparam int CEM_CV_EST2 = 5;
  localparam int CEM_CV_EST1 = 6;
  localparam int CEM_CV_REF0_AGAIN = 7;
  localparam int CEM_CV_ADV_LOW = 8;
  localparam int CEM_CV_IN_FULL = 9;
  localparam int CEM_CV_NONE = 10;
  localparam int CEM_CV_CLR_EVENT = 11;
  localparam int CEM_CV_SAT = 12;
  localparam int CEM_CV_ZERO_ENTRY = 13;
  localparam int CEM_CV_RELOAD = 14;
  localparam int CEM_CV_FMIN_DOWN = 15;
  localparam int CEM_CV_CLEAR_FRAME = 16;
  localparam int CEM_CV_SHIFT_BIG = 17;
  localparam int CEM_CV_SX_NONPOS = 18;
  localparam int CEM_CV_SN_ZERO = 19;
  localparam int CEM_CV_NEW_FRAME = 20;
  localparam int CEM_CV_PAY_GAP = 21;
  localparam int CEM_CV_INDEX_WRAP = 22;
  localparam int CEM_CV_H_BIG = 23;
  localparam int CEM_CV_INCOMPLETE = 24;
  localparam int CEM_CV_SNC_CLAMP = 25;
  localparam int CEM_CV_PULSE = 26;
  localparam int CEM_CV_PULSE_IGNORED = 27;
  localparam int CEM_CV_PULSE_NOCFO = 28;
  localparam int CEM_CV_PULSE_IN_FRAME = 29;
  localparam int CEM_CV_CORR = 30;
  localparam int CEM_NCV = 31;

  // random numbers and seeds
  import "DPI-C" function int unsigned cem_seed(input string name);
  import "DPI-C" function void cem_rng_seed(input int unsigned seed);
  import "DPI-C" function int unsigned cem_rng_u32();
  import "DPI-C" function int cem_rng_range(
    input int lo,
    input int hi
  );
  import "DPI-C" function real cem_rng_uniform();
  import "DPI-C" function real cem_rng_gauss();

  // double-precision estimator: the frame's truth
  import "DPI-C" function void cem_truth_clear();
  import "DPI-C" function void cem_truth_tap(
    input int  d,
    input real re,
    input real im
  );
  import "DPI-C" function void cem_truth_sym(
    input int k,
    input int bits
  );
  import "DPI-C" function int cem_truth_used();
  import "DPI-C" function void cem_truth_frame(
    input real amp,
    input real f_true,
    input real f_est,
    input longint b_true,
    input longint b_est,
    input int backoff
  );
  import "DPI-C" function void cem_truth_chan(
    input  int  k,
    output real re,
    output real im
  );
  import "DPI-C" function void cem_truth_ref(
    input  int  m,
    input  int  k,
    output real re,
    output real im
  );
  import "DPI-C" function real cem_truth_snr_db(input real snr_db);

  // bit-true arithmetic
  import "DPI-C" function int cem_ent_pack(
    input int qi,
    input int qq,
    input int f
  );
  import "DPI-C" function void cem_ent_unpack(
    input  int word,
    output int qi,
    output int qq,
    output int f
  );
  import "DPI-C" function int cem_ent_code(input int word);
  import "DPI-C" function int cem_recip(
    input  int a,
    input  int b,
    output int qi,
    output int qq,
    output int f
  );
  import "DPI-C" function int cem_div_nr(
    input  int a,
    input  int b,
    output int qi,
    output int qq,
    output int f,
    output int t_i,
    output int t_q,
    output int bad
  );
  import "DPI-C" function int cem_nrm(
    input int u,
    input int s
  );
  import "DPI-C" function void cem_hest(
    input  int co_re,
    input  int co_im,
    input  int qi,
    input  int qq,
    input  int s,
    output int h_re,
    output int h_im
  );
  import "DPI-C" function int cem_dbp(input int p);
  import "DPI-C" function int cem_dbm(input int m);
  import "DPI-C" function int cem_lg(input longint x);
  import "DPI-C" function int cem_hw_near(input int i);  // HW[i], -1 outside the table
  import "DPI-C" function int cem_corr_h(
    input int cfo,
    input int cfo_valid
  );
  import "DPI-C" function longint cem_sn_corr(
    input longint sx,
    input longint sn,
    input int h
  );
  import "DPI-C" function void cem_qual_levels(
    input longint sx,
    input longint sn,
    input int n,
    input int ec,
    input int h,
    output int sig,
    output int noise,
    output int snr
  );

  // block model, clock by clock
  import "DPI-C" function void cem_blk_reset();
  import "DPI-C" function void cem_blk_scramble(input int unsigned seed);
  import "DPI-C" function void cem_blk_step(
    input int in_valid,
    input int in_i,
    input int in_q,
    input int in_bin,
    input int in_last,
    input int in_kind,
    input int in_index,
    input int in_exp,
    input int ref_windows,
    input int ld_valid,
    input int ld_clear,
    input int ld_bin,
    input int ld_i,
    input int ld_q,
    input int out_ready,
    input int clr,
    input int sym_start,
    input int cfo,
    input int cfo_valid,
    input int enable
  );
  import "DPI-C" function void cem_blk_out(
    output int valid,
    output int i,
    output int q,
    output int bin,
    output int last,
    output int kind,
    output int index,
    output int exp,
    output int mask
  );
  import "DPI-C" function void cem_blk_ctl(
    output int in_ready,
    output int ld_ready,
    output int tbl_complete,
    output int tbl_count,
    output int busy
  );
  import "DPI-C" function void cem_blk_q(
    output int valid,
    output int sig,
    output int noise,
    output int snr,
    output int nbins
  );
  import "DPI-C" function int cem_blk_flags();
  import "DPI-C" function int cem_blk_count(input int which);
  import "DPI-C" function int cem_blk_events();
  import "DPI-C" function int cem_blk_entry(input int bin);
  import "DPI-C" function int cem_blk_fmin();
  import "DPI-C" function int cem_blk_frame_state();
  import "DPI-C" function int cem_blk_ld_state();
  import "DPI-C" function int cem_blk_est_pass();
  import "DPI-C" function void cem_blk_sweep(
    output int sweeping,
    output int ptr
  );
  import "DPI-C" function int cem_blk_replay();
  import "DPI-C" function void cem_blk_sums(
    output longint sx,
    output longint sn,
    output int n,
    output int ec
  );
  import "DPI-C" function int cem_blk_pending_h();
  import "DPI-C" function int cem_blk_frame_h();
  import "DPI-C" function int cem_blk_est_h();
  import "DPI-C" function longint cem_blk_clock();
  import "DPI-C" function longint cem_blk_cover(input int k);
  import "DPI-C" function string cem_cover_name(input int k);
  import "DPI-C" function void cem_blk_cover_clear();

endpackage

// volley-sync package: the configuration struct, the request/response structs
// passed between units as type parameters, the state enum and named constants.
// Widths are derived in the specification, section "Bit-true arithmetic".

package vs_pkg;

  // ---------------------------------------------------------------- configuration
  typedef struct packed {
    int unsigned clks_per_sample;
    int unsigned short_len;
    int unsigned fine_lag;
    int unsigned fine_win;
    int unsigned depth;
    int unsigned post_extra;
    int unsigned max_search;
    int unsigned r_min;
    int unsigned fine_cand_start;
    int unsigned fine_cand_len;
    int unsigned cp_len;
  } vs_cfg_t;

  localparam vs_cfg_t VS_CFG_DEFAULT = '{
      clks_per_sample: 16,
      short_len: 64,
      fine_lag: 512,
      fine_win: 1024,
      depth: 4096,
      post_extra: 256,
      max_search: 320,
      r_min: 4096,
      fine_cand_start: 1400,
      fine_cand_len: 400,
      cp_len: 128
  };

  // Energy window of each configuration: the coarse R spans all L + W samples
  // of P, the fine R the window W (specification, "Bit-true arithmetic").
  // verilator lint_off UNUSEDSIGNAL
  // Each function reads only the fields of the configuration that it derives from.
  function automatic int unsigned wr_coarse(vs_cfg_t cfg);
    return cfg.short_len + cfg.short_len;
  endfunction

  function automatic int unsigned wr_fine(vs_cfg_t cfg);
    return cfg.fine_win;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------- widths
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned WORD_W = 2 * SAMPLE_W;  // {Q, I} in the ring
  localparam int unsigned IDX_W = 16;
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned ACC_W = 35;
  localparam int unsigned RSC_W = 31;
  localparam int unsigned THK_W = 11;
  localparam int unsigned THR_W = 41;
  localparam int unsigned CHUNK_W = 11;  // R_scaled chunk for the threshold products
  localparam int unsigned CIN_W = 32;
  localparam int unsigned CGUARD = 4;
  localparam int unsigned CORD_W = 38;
  localparam int unsigned COUT_W = 34;
  localparam int unsigned ZW = 20;
  localparam int unsigned ANG_W = 16;
  localparam int unsigned CFO_W = 20;
  localparam int unsigned MAG_HDR_W = 32;  // magnitudes and R as carried in the header
  localparam int unsigned CNT_W = 8;  // saturating event counters
  localparam int unsigned NCAP_W = 13;  // 0 .. depth

  // ---------------------------------------------------------------- constants
  localparam int unsigned FINE_SHIFT = 3;
  localparam int unsigned K_Q = 1686;  // round(K * 2^10), K = 1.6467602...
  localparam int unsigned CORDIC_ITERS = 16;
  localparam int unsigned HDR_LEN = 33;
  localparam logic [7:0] FORMAT_ID = 8'h02;
  // mag << shift against thK * R_scaled: the coarse R spans both halves of P,
  // so its ideal metric is R/2 and the coarse shift carries one more bit.
  localparam int unsigned CMP_SHIFT_C = 11;
  localparam int unsigned CMP_SHIFT_F = 10;

  // Frame cycles of the slot table (specification, "Sample frame and slot table").
  localparam int unsigned SLOT_RESULT = 18;
  localparam int unsigned SLOT_CORDIC_REQ = 19;
  localparam int unsigned SLOT_DECIDE = 35;
  localparam int unsigned SLOT_FREEZE = 5;
  localparam int unsigned RESTART_AHEAD = 3;  // decision on n restarts at n + 3

  // CORDIC angle table: round(2^20 * atan(2^-i) / (2 pi)).
  localparam logic [ZW-1:0] CORDIC_ATAN[CORDIC_ITERS] = '{
      20'd131072,
      20'd77376,
      20'd40884,
      20'd20753,
      20'd10417,
      20'd5213,
      20'd2607,
      20'd1304,
      20'd652,
      20'd326,
      20'd163,
      20'd81,
      20'd41,
      20'd20,
      20'd10,
      20'd5
  };

  // ---------------------------------------------------------------- enums
  typedef enum logic [2:0] {
    ST_IDLE      = 3'd0,
    ST_SEARCH    = 3'd1,
    ST_MAXSEARCH = 3'd2,
    ST_FINE      = 3'd3,
    ST_ESTIMATE  = 3'd4,
    ST_POST      = 3'd5,
    ST_FROZEN    = 3'd6
  } vs_state_e;

  typedef enum logic [2:0] {
    ACC_NONE = 3'd0,
    ACC_R    = 3'd1,
    ACC_PRE  = 3'd2,
    ACC_PIM  = 3'd3,
    ACC_TH   = 3'd4
  } vs_acc_sel_e;

  typedef enum logic {
    CORDIC_VEC = 1'b0,
    CORDIC_ROT = 1'b1
  } vs_cordic_mode_e;

  // ---------------------------------------------------------------- structs
  // Accepted sample from the front end, valid for one clock (frame cycle 0).
  typedef struct packed {
    logic                       valid;
    logic [IDX_W-1:0]           idx;
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } vs_smp_t;

  // Ring access: one per clock; a read answers in the next clock.
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [ADDR_W-1:0] addr;
    logic [WORD_W-1:0] wdata;
  } vs_ram_req_t;

  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] rdata;
  } vs_ram_rsp_t;

  // Readout read through the scheduler: granted by a ready, answered two
  // clocks after the grant.
  typedef struct packed {
    logic              valid;
    logic [ADDR_W-1:0] addr;
  } vs_rd_req_t;

  typedef struct packed {
    logic              valid;
    logic [WORD_W-1:0] data;
  } vs_rd_rsp_t;

  // Accumulate command: travels with a product through the multiplier.
  typedef struct packed {
    logic        valid;   // accumulate this product at all
    vs_acc_sel_e sel;
    logic        negate;  // subtract
    logic        load;    // replace instead of add (TH: load, else TH << 11 + p)
  } vs_acc_cmd_t;

  typedef struct packed {
    logic                       valid;
    logic signed [SAMPLE_W-1:0] a;
    logic signed [SAMPLE_W-1:0] b;
    vs_acc_cmd_t                tag;
  } vs_mul_req_t;

  typedef struct packed {
    logic                     valid;
    logic signed [PROD_W-1:0] prod;
    vs_acc_cmd_t              tag;
  } vs_mul_rsp_t;

  // Frame end strobe from the scheduler, frame cycle 18.
  typedef struct packed {
    logic             valid;
    logic [IDX_W-1:0] idx;
    logic             fine;
  } vs_frame_end_t;

  // result(n), presented in frame cycle 18.
  typedef struct packed {
    logic                    valid;
    logic [IDX_W-1:0]        idx;
    logic                    fine;
    logic signed [ACC_W-1:0] p_re;
    logic signed [ACC_W-1:0] p_im;
    logic signed [ACC_W-1:0] r;
    logic [RSC_W-1:0]        r_scaled;
    logic [THR_W-1:0]        th_r;
  } vs_corr_res_t;

  // Restart of the sums at sample at_idx, with the configuration it starts.
  typedef struct packed {
    logic             valid;
    logic             fine;
    logic [IDX_W-1:0] at_idx;
  } vs_restart_t;

  typedef struct packed {
    logic                    valid;
    vs_cordic_mode_e         mode;
    logic signed [CIN_W-1:0] x;
    logic signed [CIN_W-1:0] y;
    logic [ANG_W-1:0]        angle;  // rotation angle, ignored in vectoring
  } vs_cordic_req_t;

  typedef struct packed {
    logic                     valid;
    vs_cordic_mode_e          mode;
    logic signed [COUT_W-1:0] x;      // vectoring: magnitude times K
    logic signed [COUT_W-1:0] y;
    logic [ANG_W-1:0]         angle;  // vectoring: angle; rotation: residual
  } vs_cordic_rsp_t;

  // Header fields, fixed at freeze (specification, "Readout").
  typedef struct packed {
    logic                    clip;
    logic                    overrun;
    logic                    edge_rej;    // a fine maximum on a window edge was rejected
    logic                    short_cap;
    logic [NCAP_W-1:0]       n_cap;
    logic [ADDR_W-1:0]       first_addr;
    logic [IDX_W-1:0]        b_pos;
    logic [IDX_W-1:0]        p_pos;
    logic [ANG_W-1:0]        thc;
    logic [ANG_W-1:0]        thf;
    logic [ANG_W-1:0]        thr;
    logic signed [CFO_W-1:0] cfo;
    logic [MAG_HDR_W-1:0]    cmag;
    logic [MAG_HDR_W-1:0]    cr;
    logic [MAG_HDR_W-1:0]    fmag;
    logic [CNT_W-1:0]        n_timeout;
    logic [CNT_W-1:0]        n_reject;
    logic [CNT_W-1:0]        n_edge;
  } vs_hdr_t;

endpackage

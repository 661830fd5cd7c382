// fft_framer package: the configuration struct, the request/response structs
// passed between units as type parameters, enums, named constants and the
// quarter-wave table (specification, fft_framer, "Bit-true arithmetic").

package ff_pkg;

  // ---------------------------------------------------------------- configuration
  typedef struct packed {
    int unsigned clks_per_sample;
    int unsigned cp_len;
    int unsigned fft_len;
    int unsigned ring_depth;
    int unsigned drop_margin;
    int unsigned cp_backoff;  // samples every window starts into the cyclic prefix
  } ff_cfg_t;

  localparam ff_cfg_t FF_CFG_DEFAULT = '{
      clks_per_sample: 16,
      cp_len: 128,
      fft_len: 512,
      ring_depth: 2048,
      drop_margin: 16,
      cp_backoff: 8
  };

  // ---------------------------------------------------------------- widths
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned SMP_WORD_W = 2 * SAMPLE_W;  // {Q, I} in the ring
  localparam int unsigned IDX_W = 16;
  localparam int unsigned RING_AW = 11;
  localparam int unsigned RING_WORD_AW = 10;
  localparam int unsigned RING_RDATA_W = 2 * SMP_WORD_W;  // both lanes of a word
  localparam int unsigned CFO_W = 20;
  localparam int unsigned PH_W = 25;
  localparam int unsigned TAB_AW = 9;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned QTAB_LEN = 129;
  localparam int unsigned DEROT_SHIFT = 11;
  localparam int unsigned DEROT_LAT = 4;
  localparam int unsigned DATA_W = 16;
  localparam int unsigned BUF_WORD_W = 2 * DATA_W;  // {Q, I} in a bank
  localparam int unsigned FFT_LOG2 = 9;
  localparam int unsigned BANK_AW = 8;
  localparam int unsigned EXP_W = 5;
  localparam int unsigned BIN_W = 9;
  localparam int unsigned CNT_W = 8;

  // ---------------------------------------------------------------- constants
  localparam int unsigned FFT_N = 512;
  localparam int unsigned NORM_LIM = 8192;  // 2^13, normalized butterfly input bound
  localparam int unsigned SHIFT_MAX = 2;
  localparam int unsigned STORE_MAX = 23172;  // bound on every stored component
  localparam int unsigned BFLY_PERIOD = 2;
  localparam int unsigned BFLY_WR = 7;  // write cycle after the read in cycle 0
  localparam int unsigned BFLY_MUL0 = 3;  // multiplier cycles of a butterfly
  localparam int unsigned BFLY_MUL1 = 4;
  localparam int unsigned STAGE_CLKS = 518;
  localparam int unsigned XFORM_CLKS = FFT_LOG2 * STAGE_CLKS;
  localparam int unsigned REF_WINDOWS_MAX = 2;
  localparam int unsigned WIN_READY_D = 511;  // D at which a window's last sample is in

  // Effective back-off b = min(cp_backoff, cp_len): at cp_len = 0 there is no
  // cyclic prefix to back into.
  function automatic int ff_backoff(int unsigned cp_backoff, int unsigned cp_len);
    return (cp_backoff < cp_len) ? int'(cp_backoff) : int'(cp_len);
  endfunction

  // Legal ranges of the configuration fields (specification, "Configuration").
  localparam int unsigned CLKS_PER_SAMPLE_MIN = 16;
  localparam int unsigned CLKS_PER_SAMPLE_MAX = 255;
  localparam int unsigned CP_BACKOFF_MAX = 16;
  localparam int unsigned DROP_MARGIN = 16;
  // A pulse abandons the earlier pulse's windows, so its reference 0 is decided
  // two clocks after it in every state, with D = 1536 + cp_len + b + (0 or 1);
  // it must not pass the deadline ring_depth - drop_margin.
  localparam int unsigned CP_LEN_MAX = (1 << RING_AW) - DROP_MARGIN - 3 * FFT_N - 1;
  // One window in the loader and one in the other buffer at most.
  localparam int unsigned ABANDON_MAX = 2;

  function automatic bit ff_cfg_legal(ff_cfg_t cfg);
    return (cfg.clks_per_sample >= CLKS_PER_SAMPLE_MIN) &&
        (cfg.clks_per_sample <= CLKS_PER_SAMPLE_MAX) &&
        (cfg.cp_len + $unsigned(ff_backoff(cfg.cp_backoff, cfg.cp_len)) <= CP_LEN_MAX) &&
        (cfg.fft_len == FFT_N) && (cfg.ring_depth == (1 << RING_AW)) &&
        (cfg.drop_margin == DROP_MARGIN) && (cfg.cp_backoff <= CP_BACKOFF_MAX);
  endfunction

  // Window start offsets against s0, back-off included (specification,
  // "Windows, ring and buffers").
  function automatic int ff_ref0_from_s0(int unsigned fft_len, int unsigned cp_len,
                                         int unsigned cp_backoff);
    return -(3 * int'(fft_len)) - int'(cp_len) - ff_backoff(cp_backoff, cp_len);
  endfunction

  function automatic int ff_ref1_from_s0(int unsigned fft_len, int unsigned cp_len,
                                         int unsigned cp_backoff);
    return -(2 * int'(fft_len)) - int'(cp_len) - ff_backoff(cp_backoff, cp_len);
  endfunction

  function automatic int ff_pay1_from_s0(int unsigned fft_len, int unsigned cp_len,
                                         int unsigned cp_backoff);
    return -int'(fft_len) - ff_backoff(cp_backoff, cp_len);
  endfunction

  function automatic int ff_sym_period(int unsigned fft_len, int unsigned cp_len);
    return int'(fft_len) + int'(cp_len);
  endfunction

  // Deadline: a window may start loading while D <= ring_depth - drop_margin.
  function automatic int ff_d_max(int unsigned ring_depth, int unsigned drop_margin);
    return int'(ring_depth) - int'(drop_margin);
  endfunction

  // ---------------------------------------------------------------- table
  typedef logic signed [COEF_W-1:0] ff_coef_w_t;

  typedef struct packed {
    ff_coef_w_t c;  // round(2^14 cos(2 pi k / 512))
    ff_coef_w_t s;  // round(2^14 sin(2 pi k / 512))
  } ff_coef_t;

  localparam real FF_PI = 3.14159265358979323846;

  // QS[m] = round(2^14 sin(2 pi m / 512)); no entry is near a rounding tie.
  function automatic int ff_qsin(int m);
    real v;
    v = $sin(2.0 * FF_PI * real'(m) / real'(FFT_N)) * real'(1 << COEF_FRAC);
    return $rtoi(v + 0.5);
  endfunction

  function automatic ff_coef_w_t [QTAB_LEN-1:0] ff_qtab();
    ff_coef_w_t [QTAB_LEN-1:0] tab;
    for (int m = 0; m < int'(QTAB_LEN); m++) begin
      tab[m] = ff_coef_w_t'(ff_qsin(m));
    end
    return tab;
  endfunction

  localparam ff_coef_w_t [QTAB_LEN-1:0] FF_QTAB = ff_qtab();

  // Full-circle coefficient from the quarter-wave table, k = 0 .. 511.
  function automatic ff_coef_t ff_coef(logic [TAB_AW-1:0] k);
    logic [1:0] quadrant;
    logic [6:0] r;
    ff_coef_t coef;
    quadrant = k[8:7];
    r = k[6:0];
    case (quadrant)
      2'd0: begin
        coef.c = FF_QTAB[8'd128-{1'b0, r}];
        coef.s = FF_QTAB[{1'b0, r}];
      end
      2'd1: begin
        coef.c = -FF_QTAB[{1'b0, r}];
        coef.s = FF_QTAB[8'd128-{1'b0, r}];
      end
      2'd2: begin
        coef.c = -FF_QTAB[8'd128-{1'b0, r}];
        coef.s = -FF_QTAB[{1'b0, r}];
      end
      default: begin
        coef.c = FF_QTAB[{1'b0, r}];
        coef.s = -FF_QTAB[8'd128-{1'b0, r}];
      end
    endcase
    return coef;
  endfunction

  function automatic logic [BIN_W-1:0] ff_bitrev(logic [BIN_W-1:0] x);
    logic [BIN_W-1:0] y;
    for (int bit_pos = 0; bit_pos < int'(BIN_W); bit_pos++) begin
      y[bit_pos] = x[int'(BIN_W)-1-bit_pos];
    end
    return y;
  endfunction

  // Bank of a buffer address: the parity of its bits.
  function automatic logic ff_bank(logic [BIN_W-1:0] x);
    return ^x;
  endfunction

  // ---------------------------------------------------------------- enums
  typedef enum logic {
    FF_KIND_REF = 1'b0,
    FF_KIND_PAY = 1'b1
  } ff_kind_e;

  typedef enum logic [1:0] {
    FR_IDLE   = 2'd0,
    FR_WAIT   = 2'd1,
    FR_LOAD   = 2'd2,
    FR_SETTLE = 2'd3
  } ff_fr_state_e;

  // ---------------------------------------------------------------- structs
  // Accepted sample from the front end, valid for one clock (frame cycle 0).
  typedef struct packed {
    logic                       valid;
    logic [IDX_W-1:0]           idx;
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
  } ff_smp_t;

  // Ring access: a write carries one sample (its lane by addr[0]); a read
  // returns the whole word, both lanes, in the next clock.
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [RING_AW-1:0]    addr;
    logic [SMP_WORD_W-1:0] wdata;
  } ff_ring_req_t;

  typedef struct packed {
    logic                    valid;
    logic [RING_RDATA_W-1:0] rdata;  // {lane 1, lane 0}, each {Q, I}
  } ff_ring_rsp_t;

  // Window description travelling with its values.
  typedef struct packed {
    ff_kind_e         kind;
    logic [IDX_W-1:0] index;    // reference copy 0/1, payload symbol number
    logic             inverse;
  } ff_meta_t;

  // Window command from the framer to the loader, one clock.
  typedef struct packed {
    logic                    valid;
    logic [IDX_W-1:0]        start;  // index of the window's first sample
    logic [PH_W-1:0]         phase;  // phi of the first sample
    logic signed [CFO_W-1:0] cfo;
    ff_meta_t                meta;
  } ff_win_t;

  // One ring sample with its phase, loader to derotator.
  typedef struct packed {
    logic                       valid;
    logic                       first;
    logic                       last;
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    logic [PH_W-1:0]            phase;
    ff_meta_t                   meta;
  } ff_rot_t;

  // One derotated value, derotator to the engine's load port.
  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    logic signed [DATA_W-1:0] i;
    logic signed [DATA_W-1:0] q;
    ff_meta_t                 meta;
  } ff_ld_t;

  // One output bin, engine to output stage (valid/ready).
  typedef struct packed {
    logic                     valid;
    logic signed [DATA_W-1:0] i;
    logic signed [DATA_W-1:0] q;
    logic [BIN_W-1:0]         bin;
    logic                     last;
    logic [EXP_W-1:0]         exponent;
    ff_meta_t                 meta;
  } ff_fout_t;

  // Bank access of a window buffer: one per clock, read data the next clock.
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [BANK_AW-1:0]    addr;
    logic [BUF_WORD_W-1:0] wdata;
  } ff_bank_req_t;

  typedef struct packed {
    logic                  valid;
    logic [BUF_WORD_W-1:0] rdata;
  } ff_bank_rsp_t;

endpackage

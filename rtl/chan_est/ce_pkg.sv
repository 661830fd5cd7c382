// chan_est package: the configuration struct, the request/response structs
// passed between units as type parameters, enums, named constants and the tables
// of the log converter (specification, chan_est, "Bit-true arithmetic").

package ce_pkg;

  // ---------------------------------------------------------------- configuration
  typedef struct packed {
    int unsigned fft_len;     // bins per window and table entries
    int unsigned in_exp_max;  // largest block exponent of the framer's windows
    int unsigned div_radix;   // quotient bits per divider clock: 2 means one bit
  } ce_cfg_t;

  localparam ce_cfg_t CE_CFG_DEFAULT = '{fft_len: 512, in_exp_max: 18, div_radix: 2};

  // Legal values of the configuration fields (specification, "Configuration").
  localparam int unsigned FFT_N = 512;
  localparam int unsigned IN_EXP_MAX = 18;
  localparam int unsigned DIV_RADIX = 2;

  function automatic bit ce_cfg_legal(ce_cfg_t cfg);
    return (cfg.fft_len == FFT_N) && (cfg.in_exp_max == IN_EXP_MAX) && (cfg.div_radix == DIV_RADIX);
  endfunction

  // ---------------------------------------------------------------- widths
  localparam int unsigned DATA_W = 16;  // bin components, in and out
  localparam int unsigned BIN_W = 9;
  localparam int unsigned IDX_W = 16;
  localparam int unsigned IN_EXP_W = 5;
  localparam int unsigned OUT_EXP_W = 6;  // signed
  localparam int unsigned KIND_W = 2;
  localparam int unsigned REF_W = 16;  // loaded reference components
  localparam int unsigned RQ_W = 14;  // reciprocal quotient, signed
  localparam int unsigned RF_W = 4;  // entry exponent f
  localparam int unsigned RQ_FRAC = 12;  // R ~ q * 2^-(RQ_FRAC + f)
  localparam int unsigned NSQ_W = 32;  // N = a^2 + b^2, unsigned
  localparam int unsigned DIV_Q_BITS = 14;  // quotient bits t of one component
  localparam int unsigned DIV_R_W = 34;  // partial remainder, signed
  localparam int unsigned CO_W = 17;  // C_O and D components
  localparam int unsigned PROD_H_W = CO_W + RQ_W;  // C_O x q product
  localparam int unsigned P_W = 32;  // P = C_O x q, each component
  localparam int unsigned SQ_W = 2 * CO_W;  // D^2 product, also the loader's squares
  localparam int unsigned XX_W = 2 * DATA_W;  // X1a x X0a product
  localparam int unsigned SUM_W = 42;  // SX (signed) and SN (unsigned)
  localparam int unsigned LG_W = 12;  // LG(x), 0 .. 2023
  localparam int unsigned LVL_W = 13;  // quality outputs, signed
  localparam int unsigned NBIN_W = 10;  // 0 .. 512
  localparam int unsigned CNT_W = 8;
  localparam int unsigned RAM_AW = 9;
  localparam int unsigned HALF_W = 32;  // one half of a RAM word
  localparam int unsigned RAM_W = 2 * HALF_W;
  localparam int unsigned SH_W = 5;  // alignment shift, 0 .. 18
  localparam int unsigned EC_W = 5;  // common exponent, 0 .. 18

  // ---------------------------------------------------------------- constants
  localparam int unsigned STORE_MAX = 23172;  // the framer's bound on a bin component
  localparam int unsigned RQ_MAX = 4096;  // bound on a quotient, 2^RQ_FRAC
  localparam int unsigned H_SHIFT = 14;  // base shift of P into Ĥ
  localparam int unsigned H_BOUND = 16389;  // bound on an estimate component
  localparam int unsigned RF_UNLOADED = 15;  // f of the unloaded code
  localparam int unsigned FMIN_INIT = 15;  // fmin of an empty table
  localparam int unsigned DIV_CLKS = 30;  // divider start clock to done clock
  localparam int unsigned LD_CLKS = 35;  // transfer to transfer, non-zero entry
  localparam int unsigned LD_ZERO_CLKS = 5;  // transfer to transfer, zero entry
  localparam int unsigned Q_LAT = 6;  // last accumulation to q_valid_o
  localparam int unsigned LG_MANT_W = 6;  // mantissa bits of the log converter
  localparam int unsigned LG_POS_N = SUM_W;  // leading-one positions 0 .. 41
  localparam int signed LVL_MIN = -4096;
  localparam int signed LVL_MAX = 4095;
  localparam int unsigned DB_HALF_POWER = 48;  // round(160 log10 2), the factor 2
  // The framer's share of D, subtracted from SN by the frame's offset
  // (specification, "Bit-true arithmetic", the framer's share of D).
  localparam int unsigned CFO_W = 20;  // the framer's offset, signed, 2^-25 cycles per sample
  localparam int unsigned OFS_F_W = 7;  // step fraction f between the copies: cfo mod 128
  localparam int unsigned OFS_H_W = 13;  // h, at most 6274 (HW_NEAR[12])
  localparam int unsigned OFS_M_W = 16;  // m = cfo mod 2^16, the offset's fraction of a spacing
  localparam int unsigned OFS_NEAR_LIM = 352;  // |m| below it: h from HW_NEAR
  localparam int unsigned OFS_NEAR_N = 88;  // one entry per four m
  localparam int unsigned OFS_NEAR_SHIFT = 2;

  // HW of the specification (chan_est, "Bit-true arithmetic", the framer's share of D):
  // the share of D near a whole spacing, computed from the rotator's own rounding for a
  // signal flat over element C's bins, times 2^27; the model recomputes it from its
  // definition in its self test.
  // verilog_format: off  (the rows of the specification's table, eleven entries each)
  localparam int unsigned HW_NEAR[OFS_NEAR_N] = '{
      6, 40, 114, 228, 381, 573, 805, 1076, 2304, 4227, 5405,
      6043, 6274, 6195, 5887, 5412, 4825, 4367, 4075, 3929, 3914, 4011,
      4214, 4524, 4402, 3916, 3368, 2806, 2219, 1618, 996, 363, 220,
      767, 1256, 1716, 2105, 2459, 2781, 3089, 3644, 4238, 4695, 5012,
      5201, 5270, 5241, 5110, 4917, 4746, 4600, 4479, 4378, 4306, 4263,
      4219, 3924, 3535, 3090, 2587, 2075, 1547, 925, 350, 212, 766,
      1302, 1756, 2195, 2577, 2944, 3314, 3772, 4233, 4576, 4830, 5004,
      5099, 5111, 5027, 4918, 4805, 4700, 4581, 4470, 4359, 4248, 4099
  };
  // verilog_format: on

  function automatic int unsigned ce_hw_near_max();
    int unsigned top;
    top = 0;
    for (int i = 0; i < int'(OFS_NEAR_N); i++) begin
      if (HW_NEAR[i] > top) top = HW_NEAR[i];
    end
    return top;
  endfunction

  localparam int unsigned OFS_H_MAX = ce_hw_near_max();  // f (128 - f) stays at or below 4096
  localparam int unsigned CORR_PRE_SHIFT = 14;  // t = SX >> 14 keeps M8 at 28 x 14 bits
  localparam int unsigned CORR_POST_SHIFT = 13;  // (t h) >> 13 = SX h 2^-27, c = 7.45e-9 h
  localparam int unsigned REF_WINDOWS_MAX = 2;
  localparam int unsigned NEW_FRAME_DELTA = 32768;  // a payload index step at or above: new frame

  // ---------------------------------------------------------------- log tables
  localparam real CE_LOG10_2 = 0.30102999566398119521;

  // DBP[p] = round(160 log10(2) p); no entry is near a rounding tie.
  function automatic int ce_dbp_val(int p);
    return $rtoi(160.0 * CE_LOG10_2 * real'(p) + 0.5);
  endfunction

  // DBM[m] = round(80 (log10(1 + m/64) + log10(1 + (m+1)/64))), the cell's midpoint in dB.
  function automatic int ce_dbm_val(int m);
    real lo;
    real hi;
    lo = $log10(1.0 + real'(m) / 64.0);
    hi = $log10(1.0 + real'(m + 1) / 64.0);
    return $rtoi(80.0 * (lo + hi) + 0.5);
  endfunction

  typedef logic [LG_W-1:0] ce_lg_t;

  function automatic ce_lg_t [LG_POS_N-1:0] ce_dbp_tab();
    ce_lg_t [LG_POS_N-1:0] tab;
    for (int p = 0; p < int'(LG_POS_N); p++) begin
      tab[p] = ce_lg_t'(ce_dbp_val(p));
    end
    return tab;
  endfunction

  function automatic ce_lg_t [(1<<LG_MANT_W)-1:0] ce_dbm_tab();
    ce_lg_t [(1<<LG_MANT_W)-1:0] tab;
    for (int m = 0; m < (1 << LG_MANT_W); m++) begin
      tab[m] = ce_lg_t'(ce_dbm_val(m));
    end
    return tab;
  endfunction

  localparam ce_lg_t [LG_POS_N-1:0] DBP = ce_dbp_tab();
  localparam ce_lg_t [(1<<LG_MANT_W)-1:0] DBM = ce_dbm_tab();

  // ---------------------------------------------------------------- enums
  // Window kinds: the framer's two, widened for the estimate.
  typedef enum logic [KIND_W-1:0] {
    CE_KIND_REF = 2'd0,
    CE_KIND_PAY = 2'd1,
    CE_KIND_EST = 2'd2
  } ce_kind_e;

  // What a stream item does on its way (specification, "Schedule").
  typedef enum logic [2:0] {
    CE_OP_NONE  = 3'd0,  // discarded outside a window
    CE_OP_PASS  = 3'd1,  // payload value, passed through
    CE_OP_STORE = 3'd2,  // reference window 0 into the copy buffer
    CE_OP_EST2  = 3'd3,  // reference window 1 with reference window 0 stored
    CE_OP_EST1  = 3'd4,  // reference window 1 alone
    CE_OP_EST1R = 3'd5   // replay of the stored reference window 0 alone
  } ce_op_e;

  // Frame state of the sequencer (specification, "Errors").
  typedef enum logic [1:0] {
    CE_F_NONE  = 2'd0,  // nothing seen since reset
    CE_F_REF0  = 2'd1,  // reference window 0 stored, reference window 1 expected
    CE_F_EST   = 2'd2,  // an estimate made for the current frame
    CE_F_NOEST = 2'd3   // payload windows of a frame without estimate
  } ce_frame_e;

  // Loader states (specification, "Schedule", load port).
  typedef enum logic [2:0] {
    CE_LD_SWEEP = 3'd0,
    CE_LD_IDLE  = 3'd1,
    CE_LD_ISSUE = 3'd2,
    CE_LD_WAIT  = 3'd3,
    CE_LD_NORM  = 3'd4,
    CE_LD_DIV   = 3'd5,
    CE_LD_WRITE = 3'd6
  } ce_ld_state_e;

  // Divider states.
  typedef enum logic [1:0] {
    CE_DIV_IDLE  = 2'd0,
    CE_DIV_ITER  = 2'd1,
    CE_DIV_ROUND = 2'd2,
    CE_DIV_DONE  = 2'd3
  } ce_div_state_e;

  // Halves of a RAM word and the owners of a RAM access.
  typedef enum logic {
    CE_HALF_COPY  = 1'b0,  // bits 31..0: X0 of reference window 0
    CE_HALF_TABLE = 1'b1   // bits 63..32: the table entry
  } ce_half_e;

  typedef enum logic {
    CE_OWNER_STREAM = 1'b0,
    CE_OWNER_LOADER = 1'b1
  } ce_owner_e;

  // ---------------------------------------------------------------- structs
  typedef logic signed [DATA_W-1:0] ce_data_t;

  typedef struct packed {
    ce_data_t i;
    ce_data_t q;
  } ce_cplx_t;

  // One input value of the framer's stream (the input stage's entries).
  typedef struct packed {
    logic                valid;
    ce_cplx_t            x;
    logic [BIN_W-1:0]    bin;
    logic                last;
    logic                kind;      // 0 reference, 1 payload (the framer's)
    logic [IDX_W-1:0]    index;
    logic [IN_EXP_W-1:0] exponent;
  } ce_in_t;

  // Window description as it leaves the block.
  typedef struct packed {
    ce_kind_e                    kind;
    logic [IDX_W-1:0]            index;
    logic signed [OUT_EXP_W-1:0] exponent;
  } ce_meta_t;

  // A stream item in stages S1 and S2 (sequencer to estimator).
  typedef struct packed {
    logic             valid;
    ce_op_e           op;
    ce_cplx_t         x;        // the input value (X1 or the payload value)
    logic [BIN_W-1:0] bin;
    logic             last;
    ce_meta_t         meta;
    logic [SH_W-1:0]  sh0;      // alignment shift of X0
    logic [SH_W-1:0]  sh1;      // alignment shift of X1
    logic [EC_W-1:0]  ec;       // common exponent, for the quality levels
    logic [RF_W-1:0]  fmin;     // table exponent at the window's opening
    logic             unswept;  // the bin was not yet swept at its read
  } ce_item_t;

  // One output value, estimator to output stage.
  typedef struct packed {
    logic             valid;
    ce_cplx_t         x;
    logic [BIN_W-1:0] bin;
    logic             last;
    ce_meta_t         meta;
    logic             mask;
  } ce_out_t;

  // Table entry, the upper half of a RAM word.
  typedef struct packed {
    logic [RF_W-1:0]        f;
    logic signed [RQ_W-1:0] qq;
    logic signed [RQ_W-1:0] qi;
  } ce_ent_t;

  // RAM access: a write carries one half (its bit mask by half); a read returns
  // the whole word, both halves, in the clock after it executes.
  typedef struct packed {
    logic              valid;
    logic              write;
    ce_half_e          half;
    ce_owner_e         owner;
    logic [RAM_AW-1:0] addr;
    logic [HALF_W-1:0] wdata;
  } ce_ram_req_t;

  typedef struct packed {
    logic             valid;
    ce_owner_e        owner;
    logic [RAM_W-1:0] rdata;  // {table half, copy half}
  } ce_ram_rsp_t;

  // The loader's squares on the quality unit's two D multipliers.
  typedef struct packed {
    logic                    valid;
    logic signed [REF_W-1:0] a;
    logic signed [REF_W-1:0] b;
  } ce_sq_req_t;

  typedef struct packed {
    logic             valid;
    logic [NSQ_W-1:0] a2;     // a^2
    logic [NSQ_W-1:0] b2;     // b^2
  } ce_sq_rsp_t;

  // Table status, loader to sequencer and estimator.
  typedef struct packed {
    logic              complete;
    logic [NBIN_W-1:0] count;
    logic [RF_W-1:0]   fmin;
    logic              sweeping;
    logic [RAM_AW-1:0] sweep_ptr;
    logic              clear_take;  // a clear taken in this clock: sweeping from the next
  } ce_tbl_t;

  // One leading-one conversion request and its result.
  typedef struct packed {
    logic             valid;
    logic [SUM_W-1:0] x;
  } ce_lg_req_t;

  typedef struct packed {
    logic   valid;
    logic   zero;   // x was 0
    ce_lg_t lg;
  } ce_lg_rsp_t;

  // Event pulses of one clock toward the output stage's flags and counts.
  typedef struct packed {
    logic           noest;
    logic           single;
    logic           incomplete;
    logic [IDX_W:0] missing;     // windows found missing, added saturating
  } ce_ev_t;

endpackage

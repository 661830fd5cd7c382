// Butterfly datapath of the transform engine: operand capture from the banks,
// block floating point normalization, sum and difference, the twiddle product
// on two real multipliers over two clocks, rounding, and the class of both
// results (specification, fft_framer, "Schedule", butterfly, and "Bit-true
// arithmetic", transform and block floating point).

module ff_fft_bfly
  import ff_pkg::*;
#(
    parameter type BANK_RSP_T = ff_bank_rsp_t
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                       start_i,     // both operands read in this clock (c0)
    input  logic                       swap_i,      // operand a is in bank 1
    input  logic                       buf_i,       // buffer of the transform
    input  logic      [           1:0] shift_i,     // shift of the stage, read in c2
    // verilator lint_off UNUSEDSIGNAL
    // The valid bits of the bank answers are not needed: the schedule is fixed.
    input  BANK_RSP_T [           3:0] rsp_i,       // bank 2 * buffer + bank
    // verilator lint_on UNUSEDSIGNAL
    input  ff_coef_t                   coef_i,      // C_e, S_e in c3 and c4
    output logic                       wr_valid_o,  // results in this clock (c6)
    output logic      [BUF_WORD_W-1:0] sum_o,       // {Q, I} for address a
    output logic      [BUF_WORD_W-1:0] diff_o,      // {Q, I} of t for address b
    output logic      [           1:0] cls_o        // class of both results
);

  localparam int unsigned EXT_W = DATA_W + 1;
  localparam int unsigned PROD_W = DATA_W + COEF_W;
  localparam logic signed [EXT_W-1:0] HALF_1 = EXT_W'(1);
  localparam logic signed [EXT_W-1:0] HALF_2 = EXT_W'(2);
  localparam logic signed [PROD_W-1:0] ROUND_HALF = 1 << (COEF_FRAC - 1);
  localparam logic [1:0] CLS_NONE = 2'd0;
  localparam logic [1:0] CLS_ONE = 2'd1;
  localparam logic [1:0] CLS_TWO = 2'd2;

  typedef struct packed {
    logic signed [DATA_W-1:0] q;
    logic signed [DATA_W-1:0] i;
  } cplx_t;

  // Control pipeline (reset): a butterfly in cycle c1 .. c6.
  logic                     in_c1_q;
  logic                     in_c2_q;
  logic                     in_c3_q;
  logic                     in_c4_q;
  logic                     in_c5_q;
  logic                     in_c6_q;
  // Datapath (written before read, no reset).
  logic                     swap_q;
  logic                     buf_q;
  cplx_t                    a_word_q;  // c2
  cplx_t                    b_word_q;
  cplx_t                    sum_q;  // c3 .. c4
  cplx_t                    d_q;
  logic signed [PROD_W-1:0] prod0_q;  // M0, c4 and c5
  logic signed [PROD_W-1:0] prod1_q;  // M1
  cplx_t                    sum_c5_q;  // c5 .. c6
  logic signed [DATA_W-1:0] t_re_q;  // c5 .. c6
  logic signed [DATA_W-1:0] t_im_q;  // c6

  cplx_t                    a_nrm;
  cplx_t                    b_nrm;
  logic signed [ EXT_W-1:0] sum_re;
  logic signed [ EXT_W-1:0] sum_im;
  logic signed [ EXT_W-1:0] d_re;
  logic signed [ EXT_W-1:0] d_im;
  logic                     mul_en;
  logic signed [DATA_W-1:0] mul0_d;
  logic signed [DATA_W-1:0] mul1_d;
  logic signed [PROD_W-1:0] t_re_sum;
  logic signed [PROD_W-1:0] t_im_sum;
  logic signed [PROD_W-1:0] t_re_rnd;
  logic signed [PROD_W-1:0] t_im_rnd;
  cplx_t                    t_word;

  // nrm(u, 0) = u; nrm(u, sh) = (u + 2^(sh-1)) >>> sh. Stored values lie
  // within STORE_MAX, so the sum fits EXT_W and the result DATA_W.
  function automatic logic signed [DATA_W-1:0] nrm(logic signed [DATA_W-1:0] value,
                                                   logic [1:0] shift);
    logic signed [EXT_W-1:0] ext;
    ext = EXT_W'(value);
    case (shift)
      2'd0: return value;
      2'd1: return DATA_W'((ext + HALF_1) >>> 1);
      default: return DATA_W'((ext + HALF_2) >>> 2);
    endcase
  endfunction

  // Class of one component: 2 outside [-2^14, 2^14 - 1], 1 outside
  // [-2^13, 2^13 - 1], else 0; read from the top three bits.
  function automatic logic [1:0] comp_cls(logic signed [DATA_W-1:0] value);
    if (value[DATA_W-1] != value[DATA_W-2]) begin
      return CLS_TWO;
    end
    if (value[DATA_W-2] != value[DATA_W-3]) begin
      return CLS_ONE;
    end
    return CLS_NONE;
  endfunction

  function automatic logic [1:0] cls_max(logic [1:0] lhs, logic [1:0] rhs);
    return (lhs > rhs) ? lhs : rhs;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_c1_q <= 1'b0;
      in_c2_q <= 1'b0;
      in_c3_q <= 1'b0;
      in_c4_q <= 1'b0;
      in_c5_q <= 1'b0;
      in_c6_q <= 1'b0;
    end else begin
      in_c1_q <= start_i;
      in_c2_q <= in_c1_q;
      in_c3_q <= in_c2_q;
      in_c4_q <= in_c3_q;
      in_c5_q <= in_c4_q;
      in_c6_q <= in_c5_q;
    end
  end

  // c2: normalize by the stage's shift, sum and difference.
  assign a_nrm.i = nrm(a_word_q.i, shift_i);
  assign a_nrm.q = nrm(a_word_q.q, shift_i);
  assign b_nrm.i = nrm(b_word_q.i, shift_i);
  assign b_nrm.q = nrm(b_word_q.q, shift_i);
  assign sum_re = EXT_W'(a_nrm.i) + EXT_W'(b_nrm.i);
  assign sum_im = EXT_W'(a_nrm.q) + EXT_W'(b_nrm.q);
  assign d_re = EXT_W'(a_nrm.i) - EXT_W'(b_nrm.i);
  assign d_im = EXT_W'(a_nrm.q) - EXT_W'(b_nrm.q);

  // c3: M0 = d.re C, M1 = d.im S; c4: M0 = d.im C, M1 = d.re S.
  assign mul_en = in_c3_q || in_c4_q;
  assign mul0_d = in_c3_q ? d_q.i : d_q.q;
  assign mul1_d = in_c3_q ? d_q.q : d_q.i;

  // c4: t.re = (d.re C + d.im S + 2^13) >>> 14; c5: t.im = (d.im C - d.re S + 2^13) >>> 14.
  assign t_re_sum = prod0_q + prod1_q;
  assign t_im_sum = prod0_q - prod1_q;
  assign t_re_rnd = (t_re_sum + ROUND_HALF) >>> COEF_FRAC;
  assign t_im_rnd = (t_im_sum + ROUND_HALF) >>> COEF_FRAC;

  always_ff @(posedge clk) begin
    // c0 -> c1: where the operands come from.
    if (start_i) begin
      swap_q <= swap_i;
      buf_q  <= buf_i;
    end
    // c1: the macro outputs into the capture flops through one mux.
    a_word_q <= rsp_i[{buf_q, swap_q}].rdata;
    b_word_q <= rsp_i[{buf_q, !swap_q}].rdata;
    if (in_c2_q) begin
      sum_q.i <= DATA_W'(sum_re);
      sum_q.q <= DATA_W'(sum_im);
      d_q.i   <= DATA_W'(d_re);
      d_q.q   <= DATA_W'(d_im);
    end
    if (mul_en) begin
      prod0_q <= PROD_W'(mul0_d) * PROD_W'(coef_i.c);
      prod1_q <= PROD_W'(mul1_d) * PROD_W'(coef_i.s);
    end
    if (in_c4_q) begin
      t_re_q   <= DATA_W'(t_re_rnd);
      sum_c5_q <= sum_q;
    end
    if (in_c5_q) begin
      t_im_q <= DATA_W'(t_im_rnd);
    end
  end

  // c6: results and their class.
  assign t_word.i = t_re_q;
  assign t_word.q = t_im_q;
  assign wr_valid_o = in_c6_q;
  assign sum_o = sum_c5_q;
  assign diff_o = t_word;
  assign cls_o = cls_max(
      cls_max(
          comp_cls(sum_c5_q.i), comp_cls(sum_c5_q.q)
      ),
      cls_max(
          comp_cls(t_re_q), comp_cls(t_im_q))
  );

  // ---- assertions
`ifndef SYNTHESIS
  localparam logic signed [DATA_W-1:0] NRM_MAX = DATA_W'(NORM_LIM);
  localparam logic signed [DATA_W-1:0] STORED_MAX = DATA_W'(STORE_MAX);
  localparam logic signed [EXT_W-1:0] SUM_MAX = EXT_W'(2 * NORM_LIM);
  localparam logic signed [PROD_W-1:0] ROT_MAX = STORE_MAX;
  localparam logic signed [PROD_W-1:0] ROT_SUM_MAX = 1 <<< (2 * COEF_FRAC + 1);

  function automatic logic in_bound(logic signed [DATA_W-1:0] value,
                                    logic signed [DATA_W-1:0] bound);
    return value <= bound && value >= -bound;
  endfunction

  // Clocks since reset, saturating: a $past() reaches only into clocks after it.
  logic [3:0] chk_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_live_q <= '0;
    end else if (chk_live_q != '1) begin
      chk_live_q <= chk_live_q + 1'b1;
    end
  end

  a_start_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(start_i));
  a_one_butterfly_per_period :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |=> !start_i);
  a_shift_legal :
  assert property (@(posedge clk) disable iff (!rst_n) in_c2_q |-> 32'(shift_i) <= SHIFT_MAX);
  // Block floating point: every normalized input within 2^13.
  a_normalized_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_c2_q |-> in_bound(
      a_nrm.i, NRM_MAX
  ) && in_bound(
      a_nrm.q, NRM_MAX
  ) && in_bound(
      b_nrm.i, NRM_MAX
  ) && in_bound(
      b_nrm.q, NRM_MAX
  ));
  // Products only in cycles c3 and c4 of a butterfly, one pair per clock.
  a_products_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n) mul_en |-> ($past(
      start_i, BFLY_MUL0
  ) != $past(
      start_i, BFLY_MUL1
  )));
  a_every_slot_used :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(chk_live_q) >= BFLY_MUL0 && $past(
      start_i, BFLY_MUL0
  ) |-> mul_en);
  a_rotation_sums_fit :
  assert property (@(posedge clk) disable iff (!rst_n) (in_c4_q || in_c5_q) |->
      t_re_sum < ROT_SUM_MAX && t_re_sum > -ROT_SUM_MAX &&
      t_im_sum < ROT_SUM_MAX && t_im_sum > -ROT_SUM_MAX);
  // No overflow: every stored component within STORE_MAX.
  // Sums and differences of normalized inputs fit 16 bits.
  a_sum_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_c2_q |->
      sum_re <= SUM_MAX && sum_re >= -SUM_MAX && sum_im <= SUM_MAX && sum_im >= -SUM_MAX &&
      d_re <= SUM_MAX && d_re >= -SUM_MAX && d_im <= SUM_MAX && d_im >= -SUM_MAX);
  a_rotated_re_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_c4_q |->
      t_re_rnd <= ROT_MAX && t_re_rnd >= -ROT_MAX);
  a_rotated_im_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_c5_q |->
      t_im_rnd <= ROT_MAX && t_im_rnd >= -ROT_MAX);
  a_stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_c6_q |-> in_bound(
      sum_c5_q.i, STORED_MAX
  ) && in_bound(
      sum_c5_q.q, STORED_MAX
  ) && in_bound(
      t_re_q, STORED_MAX
  ) && in_bound(
      t_im_q, STORED_MAX
  ));
  a_results_after_write_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(chk_live_q) >= BFLY_WR |-> wr_valid_o == $past(
      start_i, BFLY_WR - 1
  ));
`endif

endmodule

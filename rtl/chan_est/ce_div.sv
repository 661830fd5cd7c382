// chan_est serial divider: a loaded entry's reciprocal R = (a - jb) / N as two
// 14-bit quotients and an exponent; the denominator normalized by its leading
// one, radix-2 non-restoring iterations, one quotient bit a clock, rounding to
// nearest (specification, chan_est, "Bit-true arithmetic", reference entries).

module ce_div
  import ce_pkg::*;
(
    input  logic                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                    start_i,  // operands valid in this clock only
    input  logic        [NSQ_W-1:0] n_i,      // a^2 + b^2, never 0
    input  logic signed [REF_W-1:0] a_i,
    input  logic signed [REF_W-1:0] b_i,
    output logic                    done_o,   // results valid in this clock
    output logic signed [ RQ_W-1:0] qi_o,
    output logic signed [ RQ_W-1:0] qq_o,
    output logic        [ RF_W-1:0] f_o,
    output logic                    busy_o
);

  localparam int unsigned POS_W = 5;  // leading-one position of N, 0 .. 31
  localparam int unsigned ITER_N = 2 * DIV_Q_BITS;  // both components
  localparam int unsigned CNT_W_DIV = 5;
  localparam logic [CNT_W_DIV-1:0] ITER_LAST_A = CNT_W_DIV'(DIV_Q_BITS - 1);
  localparam logic [CNT_W_DIV-1:0] ITER_FIRST_B = CNT_W_DIV'(DIV_Q_BITS);
  localparam logic [CNT_W_DIV-1:0] ITER_LAST = CNT_W_DIV'(ITER_N - 1);
  localparam int unsigned WIDE_W = NSQ_W + REF_W;  // a component shifted before truncation
  localparam int unsigned T_W = DIV_Q_BITS;
  localparam logic signed [T_W+1:0] ONE_EXT = (T_W + 2)'(1);

  typedef logic signed [DIV_R_W-1:0] rem_t;

  ce_div_state_e                 state_q;
  logic          [CNT_W_DIV-1:0] iter_q;

  // Datapath (loaded at start, read only while busy; no reset).
  logic          [    NSQ_W-1:0] den_q;  // D = N << (31 - p)
  logic          [    NSQ_W-1:0] xa_q;  // |a| << (31 - ((p + 1) >> 1))
  logic          [    NSQ_W-1:0] xb_q;
  logic          [     RF_W-1:0] f_q;
  logic                          neg_a_q;  // q_i takes the negative form
  logic                          neg_b_q;  // q_q takes the negative form (b >= 0)
  rem_t                          rem_q;
  logic          [      T_W-2:0] t_q;  // earlier quotient bits of the current component
  logic          [      T_W-1:0] ta_q;
  logic                          nza_q;
  logic          [      T_W-1:0] tb_q;
  logic                          nzb_q;
  logic signed   [     RQ_W-1:0] qi_q;
  logic signed   [     RQ_W-1:0] qq_q;

  // ---- normalization in the start clock
  logic          [    POS_W-1:0] lead_pos;
  logic          [    POS_W-1:0] num_shift;
  logic          [    NSQ_W-1:0] den_norm;
  logic          [   WIDE_W-1:0] xa_wide;
  logic          [   WIDE_W-1:0] xb_wide;
  logic          [    REF_W-1:0] abs_a;
  logic          [    REF_W-1:0] abs_b;

  always_comb begin
    lead_pos = '0;
    for (int bit_pos = 0; bit_pos < int'(NSQ_W); bit_pos++) begin
      if (n_i[bit_pos]) begin
        lead_pos = POS_W'(unsigned'(bit_pos));
      end
    end
  end

  // |a| and |b| as unsigned: -32768 becomes 32768, still 16 bits.
  assign abs_a     = a_i[REF_W-1] ? unsigned'(-a_i) : unsigned'(a_i);
  assign abs_b     = b_i[REF_W-1] ? unsigned'(-b_i) : unsigned'(b_i);
  assign den_norm  = n_i << (POS_W'(NSQ_W - 1) - lead_pos);
  assign num_shift = POS_W'(NSQ_W - 1) - POS_W'((6'(lead_pos) + 6'd1) >> 1);
  assign xa_wide   = WIDE_W'(abs_a) << num_shift;
  assign xb_wide   = WIDE_W'(abs_b) << num_shift;

  // ---- one non-restoring step: r = X - D to begin a component, then 2r -+ D
  logic first_step;
  rem_t rem_in;
  rem_t rem_next;
  rem_t den_ext;
  logic q_bit;
  logic rem_nz;

  assign first_step = (iter_q == '0) || (iter_q == ITER_FIRST_B);
  assign den_ext    = rem_t'({2'b00, den_q});
  assign rem_in     = (iter_q < ITER_FIRST_B) ? rem_t'({2'b00, xa_q}) : rem_t'({2'b00, xb_q});

  always_comb begin
    if (first_step) begin
      rem_next = rem_in - den_ext;
    end else if (!rem_q[DIV_R_W-1]) begin
      rem_next = (rem_q <<< 1) - den_ext;
    end else begin
      rem_next = (rem_q <<< 1) + den_ext;
    end
  end

  assign q_bit  = !rem_next[DIV_R_W-1];
  // The final correction adds D to a negative remainder: it is zero only for -D.
  assign rem_nz = q_bit ? (rem_next != '0) : (rem_next != -den_ext);

  // ---- rounding: q = (t + 1) >> 1, or (-t - nz + 1) >>> 1 for the negative form
  function automatic logic signed [RQ_W-1:0] round_q(logic [T_W-1:0] t, logic nz, logic neg);
    logic signed [T_W+1:0] t_ext;
    logic signed [T_W+1:0] sum;
    t_ext = signed'({2'b00, t});
    if (neg) begin
      sum = -t_ext - signed'({{(T_W + 1) {1'b0}}, nz}) + ONE_EXT;
    end else begin
      sum = t_ext + ONE_EXT;
    end
    return RQ_W'(sum >>> 1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= CE_DIV_IDLE;
      iter_q  <= '0;
    end else begin
      case (state_q)
        CE_DIV_IDLE: begin
          if (start_i) begin
            state_q <= CE_DIV_ITER;
            iter_q  <= '0;
          end
        end
        CE_DIV_ITER: begin
          iter_q <= iter_q + 1'b1;
          if (iter_q == ITER_LAST) begin
            state_q <= CE_DIV_ROUND;
          end
        end
        CE_DIV_ROUND: begin
          state_q <= CE_DIV_DONE;
        end
        CE_DIV_DONE: begin
          state_q <= CE_DIV_IDLE;
        end
        default: begin
          state_q <= CE_DIV_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == CE_DIV_IDLE && start_i) begin
      den_q   <= den_norm;
      xa_q    <= NSQ_W'(xa_wide);
      xb_q    <= NSQ_W'(xb_wide);
      f_q     <= RF_W'(lead_pos >> 1);
      neg_a_q <= a_i[REF_W-1];
      neg_b_q <= !b_i[REF_W-1];
    end
    if (state_q == CE_DIV_ITER) begin
      rem_q <= rem_next;
      t_q   <= {t_q[T_W-3:0], q_bit};
      if (iter_q == ITER_LAST_A) begin
        ta_q  <= {t_q, q_bit};
        nza_q <= rem_nz;
      end
      if (iter_q == ITER_LAST) begin
        tb_q  <= {t_q, q_bit};
        nzb_q <= rem_nz;
      end
    end
    if (state_q == CE_DIV_ROUND) begin
      qi_q <= round_q(ta_q, nza_q, neg_a_q);
      qq_q <= round_q(tb_q, nzb_q, neg_b_q);
    end
  end

  assign done_o = (state_q == CE_DIV_DONE);
  assign qi_o   = qi_q;
  assign qq_o   = qq_q;
  assign f_o    = f_q;
  assign busy_o = (state_q != CE_DIV_IDLE);

  // The quotient t = floor(X 2^(RQ_FRAC+1) / D) needs RQ_FRAC + 2 bits.
  if (DIV_Q_BITS != RQ_FRAC + 2) begin : g_width_check
    $fatal(1, "ce_div: quotient bits and reciprocal fraction disagree");
  end

  // ---- assertions
`ifndef SYNTHESIS
  // X <= D < 2^32: the bits above the numerator field are zero.
  a_numerator_fits :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |->
      xa_wide[WIDE_W-1:NSQ_W] == '0 && xb_wide[WIDE_W-1:NSQ_W] == '0)
  else $error("ce_div: a numerator beyond 32 bits");
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> state_q == CE_DIV_IDLE)
  else $error("ce_div: start while dividing");
  a_no_zero_divisor :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> n_i != '0)
  else $error("ce_div: zero denominator");
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) start_i |-> ##(DIV_CLKS) done_o)
  else $error("ce_div: done not DIV_CLKS clocks after start");
  a_done_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |=> !done_o);
  a_normalized :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CE_DIV_ITER |->
      den_q[NSQ_W-1] && xa_q <= den_q && xb_q <= den_q)
  else $error("ce_div: operands not normalized");
  a_remainder_bound :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CE_DIV_ITER |->
      rem_next >= -den_ext && rem_next < den_ext)
  else $error("ce_div: partial remainder out of [-D, D)");
  localparam logic signed [RQ_W-1:0] Q_LIM = RQ_W'(signed'(RQ_MAX));
  a_quotient_bound :
  assert property (@(posedge clk) disable iff (!rst_n) done_o |->
      qi_q <= Q_LIM && qi_q >= -Q_LIM && qq_q <= Q_LIM && qq_q >= -Q_LIM && (qi_q != '0 || qq_q != '0))
  else $error("ce_div: quotient out of range or zero");
`endif

endmodule

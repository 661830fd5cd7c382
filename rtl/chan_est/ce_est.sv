// chan_est estimator datapath, stages S2 to S6: the macro's word captured, the
// entry decoded and masked, both copies aligned to their common exponent, C_O and
// D, the complex product C_O x q on four multipliers, the rounding and shift of
// the estimate, and the payload passed through unchanged (specification,
// chan_est, "Bit-true arithmetic", estimate window, and "Schedule", pipeline).

module ce_est
  import ce_pkg::*;
#(
    parameter type ITEM_T    = ce_item_t,
    parameter type RAM_RSP_T = ce_ram_rsp_t,
    parameter type OUT_T     = ce_out_t
) (
    input  logic                   clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                   rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                   adv_i,
    input  ITEM_T                  item_i,       // stage S1
    // verilator lint_off UNUSEDSIGNAL
    // The response's valid and owner are not needed: S2's read is the last one.
    input  RAM_RSP_T               rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                   s3_est2_o,
    output logic                   s3_active_o,
    output logic                   s3_first_o,
    output logic                   s3_last_o,
    output logic        [EC_W-1:0] s3_ec_o,
    output logic signed [CO_W-1:0] s3_d_re_o,
    output logic signed [CO_W-1:0] s3_d_im_o,
    output ce_cplx_t               s3_x0a_o,
    output ce_cplx_t               s3_x1a_o,
    output OUT_T                   out_o,        // stage S6's output value
    output logic                   busy_o
);

  localparam int unsigned NRM_W = DATA_W + IN_EXP_MAX + 2;  // room for the rounding add
  localparam int unsigned RND_W = P_W + 1;
  localparam int unsigned SHIFT_W = 5;  // 14 .. 29
  localparam logic [SHIFT_W-1:0] BASE_SHIFT = SHIFT_W'(H_SHIFT);

  typedef logic signed [CO_W-1:0] co_t;

  // An item in S2, S3: S1's item without its valid (kept apart, with reset).
  typedef struct packed {
    ce_op_e           op;
    ce_cplx_t         x;
    logic [BIN_W-1:0] bin;
    logic             last;
    ce_meta_t         meta;
    logic [SH_W-1:0]  sh0;
    logic [SH_W-1:0]  sh1;
    logic [EC_W-1:0]  ec;
    logic [RF_W-1:0]  fmin;
    logic             unswept;
  } early_t;

  // An item in S4 .. S6: what the output needs.
  typedef struct packed {
    ce_op_e           op;
    ce_cplx_t         x;
    logic [BIN_W-1:0] bin;
    logic             last;
    ce_meta_t         meta;
    logic             mask;
    logic [RF_W-1:0]  s;
  } late_t;

  // Control valid bits of S2 .. S6 (reset); the rest of each stage is datapath,
  // loaded with its valid and read only with it.
  logic                       v2_q;
  logic                       v3_q;
  logic                       v4_q;
  logic                       v5_q;
  logic                       v6_q;
  early_t                     item1;
  early_t                     item2_q;
  early_t                     item3_q;
  logic        [   RAM_W-1:0] word3_q;
  late_t                      item4_q;
  co_t                        co_re4_q;
  co_t                        co_im4_q;
  logic signed [    RQ_W-1:0] qi4_q;
  logic signed [    RQ_W-1:0] qq4_q;
  late_t                      item5_q;
  late_t                      item6_q;
  logic signed [     P_W-1:0] p_re6_q;
  logic signed [     P_W-1:0] p_im6_q;

  logic signed [PROD_H_W-1:0] prod_re_qi;
  logic signed [PROD_H_W-1:0] prod_im_qq;
  logic signed [PROD_H_W-1:0] prod_re_qq;
  logic signed [PROD_H_W-1:0] prod_im_qi;

  function automatic logic is_est(ce_op_e op);
    return (op == CE_OP_EST2) || (op == CE_OP_EST1) || (op == CE_OP_EST1R);
  endfunction

  // nrm(u, 0) = u; nrm(u, s) = (u + 2^(s-1)) >>> s.
  function automatic ce_data_t nrm(ce_data_t u, logic [SH_W-1:0] sh);
    logic signed [NRM_W-1:0] ext;
    logic signed [NRM_W-1:0] half;
    ext  = NRM_W'(u);
    half = (sh == '0) ? NRM_W'(0) : (NRM_W'(1) <<< (sh - 1'b1));
    return DATA_W'((ext + half) >>> sh);
  endfunction

  // (P + 2^(sh-1)) >>> sh, sh = 14 + s.
  function automatic ce_data_t round_h(logic signed [P_W-1:0] p, logic [RF_W-1:0] s);
    logic [SHIFT_W-1:0] sh;
    logic signed [RND_W-1:0] ext;
    sh  = BASE_SHIFT + SHIFT_W'(s);
    ext = RND_W'(p) + (RND_W'(1) <<< (sh - 1'b1));
    return DATA_W'(ext >>> sh);
  endfunction

  // ---- S2 and S3 registers: the item, then the macro's word with no logic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
      v5_q <= 1'b0;
      v6_q <= 1'b0;
    end else if (adv_i) begin
      v2_q <= item_i.valid && (item_i.op == CE_OP_PASS || is_est(item_i.op));
      v3_q <= v2_q;
      v4_q <= v3_q;
      v5_q <= v4_q;
      v6_q <= v5_q;
    end
  end

  always_comb begin
    item1.op      = item_i.op;
    item1.x       = item_i.x;
    item1.bin     = item_i.bin;
    item1.last    = item_i.last;
    item1.meta    = item_i.meta;
    item1.sh0     = item_i.sh0;
    item1.sh1     = item_i.sh1;
    item1.ec      = item_i.ec;
    item1.fmin    = item_i.fmin;
    item1.unswept = item_i.unswept;
  end

  always_ff @(posedge clk) begin
    if (adv_i) begin
      item2_q <= item1;
      item3_q <= item2_q;
      word3_q <= rsp_i.rdata;
    end
  end

  // ---- S3: entry, mask, alignment, C_O and D
  ce_ent_t             ent3;
  ce_cplx_t            x0_word;
  ce_cplx_t            x0_src;
  ce_cplx_t            x1_src;
  ce_cplx_t            x0a;
  ce_cplx_t            x1a;
  co_t                 co_re;
  co_t                 co_im;
  co_t                 d_re;
  co_t                 d_im;
  logic                mask3;
  logic     [RF_W-1:0] s3;
  logic                est3;
  logic                est2_3;

  assign ent3      = ce_ent_t'(word3_q[RAM_W-1:HALF_W]);
  assign x0_word.i = signed'(word3_q[DATA_W-1:0]);
  assign x0_word.q = signed'(word3_q[HALF_W-1:DATA_W]);
  assign est3      = v3_q && is_est(item3_q.op);
  assign est2_3    = v3_q && (item3_q.op == CE_OP_EST2);
  assign mask3     = ((ent3.qi == '0) && (ent3.qq == '0)) || item3_q.unswept;
  assign s3        = mask3 ? '0 : (ent3.f - item3_q.fmin);

  always_comb begin
    case (item3_q.op)
      CE_OP_EST2: begin
        x0_src = x0_word;
        x1_src = item3_q.x;
      end
      CE_OP_EST1R: begin
        x0_src = x0_word;
        x1_src = x0_word;
      end
      CE_OP_EST1, CE_OP_PASS, CE_OP_NONE, CE_OP_STORE: begin
        // One copy, or the pass-through, whose value rides in the item.
        x0_src = item3_q.x;
        x1_src = item3_q.x;
      end
      default: begin
        x0_src = item3_q.x;
        x1_src = item3_q.x;
      end
    endcase
  end

  assign x0a.i       = nrm(x0_src.i, item3_q.sh0);
  assign x0a.q       = nrm(x0_src.q, item3_q.sh0);
  assign x1a.i       = nrm(x1_src.i, item3_q.sh1);
  assign x1a.q       = nrm(x1_src.q, item3_q.sh1);
  assign co_re       = co_t'(x0a.i) + co_t'(x1a.i);
  assign co_im       = co_t'(x0a.q) + co_t'(x1a.q);
  assign d_re        = co_t'(x1a.i) - co_t'(x0a.i);
  assign d_im        = co_t'(x1a.q) - co_t'(x0a.q);

  assign s3_est2_o   = est2_3;
  assign s3_active_o = !mask3;
  assign s3_first_o  = (item3_q.bin == '0);
  assign s3_last_o   = item3_q.last;
  assign s3_ec_o     = item3_q.ec;
  assign s3_d_re_o   = d_re;
  assign s3_d_im_o   = d_im;
  assign s3_x0a_o    = x0a;
  assign s3_x1a_o    = x1a;

  // ---- S4: operand registers of M0 .. M3
  always_ff @(posedge clk) begin
    if (adv_i) begin
      item4_q.op   <= item3_q.op;
      item4_q.x    <= item3_q.x;
      item4_q.bin  <= item3_q.bin;
      item4_q.last <= item3_q.last;
      item4_q.meta <= item3_q.meta;
      item4_q.mask <= mask3;
      item4_q.s    <= s3;
      co_re4_q <= co_re;
      co_im4_q <= co_im;
      // A masked bin multiplies by zero: an unswept word's garbage never counts.
      qi4_q    <= mask3 ? RQ_W'(0) : ent3.qi;
      qq4_q    <= mask3 ? RQ_W'(0) : ent3.qq;
    end
  end

  ce_mul #(
      .A_W(CO_W),
      .B_W(RQ_W)
  ) u_m0 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (co_re4_q),
      .b_i (qi4_q),
      .p_o (prod_re_qi)
  );

  ce_mul #(
      .A_W(CO_W),
      .B_W(RQ_W)
  ) u_m1 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (co_im4_q),
      .b_i (qq4_q),
      .p_o (prod_im_qq)
  );

  ce_mul #(
      .A_W(CO_W),
      .B_W(RQ_W)
  ) u_m2 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (co_re4_q),
      .b_i (qq4_q),
      .p_o (prod_re_qq)
  );

  ce_mul #(
      .A_W(CO_W),
      .B_W(RQ_W)
  ) u_m3 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (co_im4_q),
      .b_i (qi4_q),
      .p_o (prod_im_qi)
  );

  // ---- S5: products registered in the multipliers; S6: P = C_O x q
  always_ff @(posedge clk) begin
    if (adv_i) begin
      item5_q <= item4_q;
      item6_q <= item5_q;
      p_re6_q <= P_W'(prod_re_qi) - P_W'(prod_im_qq);
      p_im6_q <= P_W'(prod_re_qq) + P_W'(prod_im_qi);
    end
  end

  // ---- S6: the output value
  always_comb begin
    out_o       = '0;
    out_o.valid = v6_q;
    out_o.bin   = item6_q.bin;
    out_o.last  = item6_q.last;
    out_o.meta  = item6_q.meta;
    if (is_est(item6_q.op)) begin
      out_o.x.i  = round_h(p_re6_q, item6_q.s);
      out_o.x.q  = round_h(p_im6_q, item6_q.s);
      out_o.mask = item6_q.mask;
    end else begin
      out_o.x = item6_q.x;
    end
  end

  assign busy_o = v2_q || v3_q || v4_q || v5_q || v6_q;

  // ---- assertions
`ifndef SYNTHESIS
  localparam ce_data_t H_LIM = ce_data_t'(H_BOUND);
  localparam logic signed [P_W-1:0] P_LIM = 1 <<< 29;  // 2^28.01 < 2^29
  localparam logic signed [RQ_W-1:0] Q_LIM = RQ_W'(signed'(RQ_MAX));
  a_valid_op :
  assert property (@(posedge clk) disable iff (!rst_n) v6_q |-> item6_q.op == CE_OP_PASS || is_est(
      item6_q.op
  ));
  // No overflow of the estimate: every component within H_BOUND.
  a_estimate_bound :
  assert property (@(posedge clk) disable iff (!rst_n) v6_q && is_est(
      item6_q.op
  ) |-> out_o.x.i <= H_LIM && out_o.x.i >= -H_LIM && out_o.x.q <= H_LIM && out_o.x.q >= -H_LIM)
  else $error("ce_est: estimate component beyond its bound");
  a_product_bound :
  assert property (@(posedge clk) disable iff (!rst_n) v6_q && is_est(
      item6_q.op
  ) |-> p_re6_q < P_LIM && p_re6_q > -P_LIM && p_im6_q < P_LIM && p_im6_q > -P_LIM)
  else $error("ce_est: product beyond its bound");
  // Mask consistency: a masked bin carries zero, an active one a table exponent at
  // or above the table's.
  a_masked_zero :
  assert property (@(posedge clk) disable iff (!rst_n) v6_q && is_est(
      item6_q.op
  ) && item6_q.mask |-> out_o.x.i == '0 && out_o.x.q == '0)
  else $error("ce_est: a masked bin with a non-zero estimate");
  a_entry_above_fmin :
  assert property (@(posedge clk) disable iff (!rst_n) est3 && !mask3 |-> ent3.f >= item3_q.fmin)
  else $error("ce_est: an active entry below the table exponent");
  a_quotient_range :
  assert property (@(posedge clk) disable iff (!rst_n) est3 && !mask3 |->
      ent3.qi <= Q_LIM && ent3.qi >= -Q_LIM && ent3.qq <= Q_LIM && ent3.qq >= -Q_LIM)
  else $error("ce_est: table entry quotient out of range");
  a_read_data_present :
  assert property (@(posedge clk) disable iff (!rst_n) v2_q && is_est(
      item2_q.op
  ) && $past(
      adv_i
  ) |-> rsp_i.valid && rsp_i.owner == CE_OWNER_STREAM)
  else $error("ce_est: estimate item without its read");
`endif

endmodule

// vs_corr: the correlation accumulators P (real, imaginary), R and the threshold
// product TH, updated from the tagged products of the shared multiplier, and
// result(n) in frame cycle 18 (specification, "Sample frame and slot table" and
// "Bit-true arithmetic"). All sums are exact in wrap-around arithmetic.

module vs_corr
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG = VS_CFG_DEFAULT,
    parameter type MUL_RSP_T = vs_mul_rsp_t,
    parameter type FEND_T = vs_frame_end_t,
    parameter type RES_T = vs_corr_res_t
) (
    input  logic                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  MUL_RSP_T                mul_rsp_i,
    input  FEND_T                   frame_end_i,
    output logic signed [ACC_W-1:0] r_acc_o,
    output RES_T                    res_o
);

  logic signed [PROD_W-1:0] prod;
  logic [THR_W-1:0] prod_ext;  // product sign-extended to the widest sum
  logic [THR_W-1:0] addend;  // product, or its ones' complement to subtract
  logic [THR_W-1:0] acc_cur;  // the selected accumulator as it enters the sum
  logic [THR_W-1:0] acc_base;
  logic [THR_W-1:0] acc_sum;
  logic acc_en;
  logic signed [ACC_W-1:0] p_re_q;
  logic signed [ACC_W-1:0] p_im_q;
  logic signed [ACC_W-1:0] r_q;
  logic [THR_W-1:0] th_q;

  assign prod = mul_rsp_i.prod;
  assign prod_ext = {{(THR_W - PROD_W) {prod[PROD_W-1]}}, prod};
  assign acc_en = mul_rsp_i.valid && mul_rsp_i.tag.valid;

  // One product per clock, so one adder serves all four accumulators; a subtraction
  // is the complement plus a carry in. The 35-bit sums wrap exactly: they are the
  // low bits of the 41-bit sum.
  always_comb begin
    case (mul_rsp_i.tag.sel)
      ACC_R: acc_cur = {{(THR_W - ACC_W) {r_q[ACC_W-1]}}, r_q};
      ACC_PRE: acc_cur = {{(THR_W - ACC_W) {p_re_q[ACC_W-1]}}, p_re_q};
      ACC_PIM: acc_cur = {{(THR_W - ACC_W) {p_im_q[ACC_W-1]}}, p_im_q};
      ACC_TH: acc_cur = th_q << CHUNK_W;  // thK * R_scaled, 11-bit chunks, MSB first
      ACC_NONE: acc_cur = '0;
      default: acc_cur = '0;
    endcase
  end

  assign acc_base = mul_rsp_i.tag.load ? '0 : acc_cur;
  assign addend   = prod_ext ^ {THR_W{mul_rsp_i.tag.negate}};
  assign acc_sum  = acc_base + addend + THR_W'(mul_rsp_i.tag.negate);

  // Datapath accumulators: no reset, every frame of a new capture starts with a
  // load (restart frame).
  always_ff @(posedge clk) begin
    if (acc_en && (mul_rsp_i.tag.sel == ACC_R)) begin
      r_q <= $signed(acc_sum[ACC_W-1:0]);
    end
    if (acc_en && (mul_rsp_i.tag.sel == ACC_PRE)) begin
      p_re_q <= $signed(acc_sum[ACC_W-1:0]);
    end
    if (acc_en && (mul_rsp_i.tag.sel == ACC_PIM)) begin
      p_im_q <= $signed(acc_sum[ACC_W-1:0]);
    end
    if (acc_en && (mul_rsp_i.tag.sel == ACC_TH)) begin
      th_q <= acc_sum;
    end
  end

  assign r_acc_o = r_q;

  // result(n): the accumulators as they stand in cycle 18, with the frame's index
  // and configuration; only the fine scaling mux on the path.
  always_comb begin
    res_o          = '0;
    res_o.valid    = frame_end_i.valid;
    res_o.idx      = frame_end_i.idx;
    res_o.fine     = frame_end_i.fine;
    res_o.p_re     = p_re_q;
    res_o.p_im     = p_im_q;
    res_o.r        = r_q;
    res_o.r_scaled = frame_end_i.fine ? r_q[FINE_SHIFT+:RSC_W] : r_q[RSC_W-1:0];
    res_o.th_r     = th_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  // Accumulate commands of one frame arrive as one unbroken run of 15 products
  // (frame cycles 3 .. 17) with the pattern of the slot table; frames are at least
  // one clock apart in it, and the arm pulse can only cut a run short.
  localparam int unsigned RUN_LEN = 15;
  localparam vs_acc_sel_e RUN_SEL[RUN_LEN] = '{
      ACC_R,
      ACC_R,
      ACC_PRE,
      ACC_PRE,
      ACC_PIM,
      ACC_PIM,
      ACC_R,
      ACC_R,
      ACC_PRE,
      ACC_PRE,
      ACC_PIM,
      ACC_PIM,
      ACC_TH,
      ACC_TH,
      ACC_TH
  };
  localparam logic [RUN_LEN-1:0] RUN_NEGATE = 15'b000_011111_100000;  // bit = position
  localparam logic [RUN_LEN-1:0] RUN_MAY_LOAD = 15'b001_000000_010101;
  localparam logic [RUN_LEN-1:0] RUN_MUST_LOAD = 15'b001_000000_000000;
  localparam logic [RUN_LEN-1:0] RUN_LEAVE = 15'b000_111111_000000;
  localparam int unsigned RUN_POS_W = $clog2(RUN_LEN + 1);

  logic [RUN_POS_W-1:0] run_pos_q;  // position of the current product in its run

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_pos_q <= '0;
    end else if (mul_rsp_i.valid) begin
      run_pos_q <= run_pos_q + 1'b1;
    end else begin
      run_pos_q <= '0;
    end
  end

  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n) mul_rsp_i.valid |-> (run_pos_q < RUN_POS_W'(RUN_LEN)))
  else $error("vs_corr: more than one frame of products without a gap");

  a_run_pattern :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_rsp_i.tag.valid && (run_pos_q < RUN_POS_W'(RUN_LEN)) |->
      (mul_rsp_i.tag.sel == RUN_SEL[run_pos_q])
      && (mul_rsp_i.tag.negate == RUN_NEGATE[run_pos_q])
      && (!mul_rsp_i.tag.load || RUN_MAY_LOAD[run_pos_q])
      && (mul_rsp_i.tag.load || !RUN_MUST_LOAD[run_pos_q]))
  else $error("vs_corr: accumulate command out of its slot (position %0d)", run_pos_q);

  // Only a leaving term may be left out (its window not yet full).
  a_run_only_leave_skipped :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_rsp_i.valid && !mul_rsp_i.tag.valid && (run_pos_q < RUN_POS_W'(RUN_LEN)) |-> RUN_LEAVE[run_pos_q])
  else $error("vs_corr: entering or threshold product not accumulated (position %0d)", run_pos_q);

  a_no_tag_without_product :
  assert property (@(posedge clk) disable iff (!rst_n) mul_rsp_i.tag.valid |-> mul_rsp_i.valid)
  else $error("vs_corr: accumulate command without a product");

  // A result comes in the clock after the last product of its frame.
  a_result_after_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end_i.valid |-> !mul_rsp_i.valid && $past(
      mul_rsp_i.valid
  ) && ($past(
      run_pos_q
  ) == RUN_POS_W'(RUN_LEN - 1)))
  else $error("vs_corr: frame end not right after its accumulate window");

  // Both leaving products of R are accumulated or neither, and likewise the four
  // of P; R's window is never shorter than P's, so R leaves only when P does.
  localparam int unsigned POS_R_LEAVE = 6;  // run positions of R -= E.I^2, E.Q^2
  localparam int unsigned POS_P_LEAVE = 8;  // run positions 8 .. 11: P's leaving terms
  localparam int unsigned POS_P_LEAVE_LAST = 11;

  logic leave_r_taken_q;  // R's first leaving product of this run was accumulated

  always_ff @(posedge clk) begin
    if (mul_rsp_i.valid && (run_pos_q == RUN_POS_W'(POS_R_LEAVE))) begin
      leave_r_taken_q <= mul_rsp_i.tag.valid;
    end
  end

  a_leave_r_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_rsp_i.valid && (run_pos_q == RUN_POS_W'(POS_R_LEAVE + 1)) |->
      (mul_rsp_i.tag.valid == leave_r_taken_q))
  else $error("vs_corr: one of R's two leaving products left out");

  a_leave_p_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_rsp_i.valid && (run_pos_q > RUN_POS_W'(POS_P_LEAVE))
      && (run_pos_q <= RUN_POS_W'(POS_P_LEAVE_LAST)) |->
      (mul_rsp_i.tag.valid == $past(
      mul_rsp_i.tag.valid
  )))
  else $error("vs_corr: P's leaving products not all accumulated or all left out");

  a_leave_r_within_p :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_rsp_i.valid && (run_pos_q == RUN_POS_W'(POS_P_LEAVE)) && leave_r_taken_q |->
      mul_rsp_i.tag.valid)
  else $error("vs_corr: R's leaving term accumulated without P's");

  // R is an energy: never negative, at most WR * 2^23 (2^30 coarse, 2^33 fine);
  // |P| at most W * 2^23 per part; R_scaled fits 2^30 in both configurations.
  localparam longint unsigned E_MAX = 64'd1 << (PROD_W - 1);
  localparam longint unsigned R_MAX_COARSE = 64'(wr_coarse(CFG)) * E_MAX;
  localparam longint unsigned R_MAX_FINE = 64'(wr_fine(CFG)) * E_MAX;
  localparam longint P_MAX_COARSE = longint'(CFG.short_len) * longint'(E_MAX);
  localparam longint P_MAX_FINE = longint'(CFG.fine_win) * longint'(E_MAX);
  localparam longint unsigned RSC_MAX = 64'd1 << (RSC_W - 1);
  localparam longint unsigned THR_LIMIT = 64'd1 << THR_W;
  localparam longint unsigned THK_MAX = (64'd1 << THK_W) - 1;  // any thK input

  // The bounds of the specification: R_scaled fits RSC_W bits unshifted (coarse)
  // and shifted (fine), and thK * R_scaled fits THR_W bits.
  if (R_MAX_COARSE > RSC_MAX || (R_MAX_FINE >> FINE_SHIFT) > RSC_MAX
      || THK_MAX * RSC_MAX >= THR_LIMIT) begin : g_bound_check
    $error("vs_corr: energy windows exceed the widths of R_scaled or thR");
  end

  a_r_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n) res_o.valid |-> (res_o.r >= 0))
  else $error("vs_corr: negative R at a result");

  a_r_bound :
  assert property (@(posedge clk) disable iff (!rst_n) res_o.valid && (res_o.r >= 0) |-> ($unsigned(
      64'(res_o.r)
  ) <= (res_o.fine ? R_MAX_FINE : R_MAX_COARSE)))
  else $error("vs_corr: R above its window bound at a result");

  a_p_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_o.valid |->
      (longint'(res_o.p_re) <= (res_o.fine ? P_MAX_FINE : P_MAX_COARSE))
      && (longint'(res_o.p_re) >= -(res_o.fine ? P_MAX_FINE : P_MAX_COARSE))
      && (longint'(res_o.p_im) <= (res_o.fine ? P_MAX_FINE : P_MAX_COARSE))
      && (longint'(res_o.p_im) >= -(res_o.fine ? P_MAX_FINE : P_MAX_COARSE)))
  else $error("vs_corr: P above its window bound at a result");

  // thR = thK * R_scaled stays within thK's width times R_scaled, below 2^41.
  a_th_r_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_o.valid && (res_o.r >= 0) |-> (64'(res_o.th_r) <= THK_MAX * 64'(res_o.r_scaled)))
  else $error("vs_corr: thR above its bound at a result");

  a_r_scaled_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_o.valid && (res_o.r >= 0) |->
      (64'(res_o.r_scaled) <= RSC_MAX)
      && (64'(res_o.r_scaled) == ($unsigned(
      64'(res_o.r)
  ) >> (res_o.fine ? FINE_SHIFT : 0))))
  else $error("vs_corr: R_scaled above 2^30 or not R shifted at a result");
`endif

endmodule

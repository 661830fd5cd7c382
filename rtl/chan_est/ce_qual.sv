// chan_est quality unit: M4 .. M7 for the quality sums (D^2, also the loader's
// squares; X1a X0a), the sums over the active bins of a two-copy estimate, M8 for
// the framer's share of D by the frame's offset, the conversion sequence and the
// signal, noise and SNR outputs in 1/16 dB (specification, chan_est, "Bit-true
// arithmetic", quality, and "Schedule", multipliers, quality and frame offset).

module ce_qual
  import ce_pkg::*;
#(
    parameter type SQ_REQ_T = ce_sq_req_t,
    parameter type SQ_RSP_T = ce_sq_rsp_t,
    parameter type LG_REQ_T = ce_lg_req_t,
    parameter type LG_RSP_T = ce_lg_rsp_t
) (
    input  logic                      clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                      adv_i,
    // Stage S3's item, when it is a two-copy estimate.
    input  logic                      s3_est2_i,
    input  logic                      s3_active_i,  // bin not masked
    input  logic                      s3_first_i,   // bin 0
    input  logic                      s3_last_i,
    input  logic        [   EC_W-1:0] s3_ec_i,
    input  logic signed [   CO_W-1:0] s3_d_re_i,
    input  logic signed [   CO_W-1:0] s3_d_im_i,
    input  ce_cplx_t                  s3_x0a_i,
    input  ce_cplx_t                  s3_x1a_i,
    input  SQ_REQ_T                   sq_req_i,
    output logic                      sq_gnt_o,
    output SQ_RSP_T                   sq_rsp_o,
    input  logic        [OFS_H_W-1:0] frame_h_i,    // h of the frame's offset
    output logic                      q_valid_o,
    output logic signed [  LVL_W-1:0] q_signal_o,
    output logic signed [  LVL_W-1:0] q_noise_o,
    output logic signed [  LVL_W-1:0] q_snr_o,
    output logic        [ NBIN_W-1:0] q_bins_o
);

  localparam int unsigned CALC_W = LVL_W + 1;
  localparam int unsigned T_W = SUM_W - CORR_PRE_SHIFT;  // M8's a: SX >> 14, signed
  localparam int unsigned ESTH_W = OFS_H_W + 1;  // M8's b: h, signed
  // For SX > 0: t < 2^27 and h < 2^13, so the product is below 2^40.
  localparam int unsigned SHARE_P_BITS = (T_W - 1) + OFS_H_W;
  // The conversion sequence after the last bin (A): one state per clock.
  typedef enum logic [2:0] {
    SEQ_IDLE = 3'd0,
    SEQ_SX   = 3'd1,  // A + 1: SX into the converter; M8 multiplies
    SEQ_N    = 3'd2,  // A + 2: n; SN_c formed
    SEQ_SN   = 3'd3,  // A + 3: SN_c; LG(SX) arrives
    SEQ_LG_N = 3'd4,  // A + 4: LG(n) arrives
    SEQ_OUT  = 3'd5   // A + 5: LG(SN_c) arrives; outputs formed
  } seq_state_e;
  localparam logic signed [CALC_W-1:0] HALF_POWER = CALC_W'(DB_HALF_POWER);
  localparam logic signed [LVL_W-1:0] Q_MIN = LVL_W'(LVL_MIN);
  localparam logic signed [LVL_W-1:0] Q_MAX = LVL_W'(LVL_MAX);

  // Control tags of S4 and S5 (reset).
  logic                      est2_4_q;
  logic                      ld_4_q;
  logic                      est2_5_q;
  logic                      ld_5_q;
  seq_state_e                seq_q;
  logic                      q_valid_q;
  // Datapath of S4, S5 (loaded with their tags, no reset).
  logic                      act_4_q;
  logic                      first_4_q;
  logic                      last_4_q;
  logic        [   EC_W-1:0] ec_4_q;
  logic signed [   CO_W-1:0] d_re_4_q;
  logic signed [   CO_W-1:0] d_im_4_q;
  ce_cplx_t                  x0a_4_q;
  ce_cplx_t                  x1a_4_q;
  logic                      act_5_q;
  logic                      first_5_q;
  logic                      last_5_q;
  logic        [   EC_W-1:0] ec_5_q;
  logic signed [   SQ_W-1:0] p_dd_re;
  logic signed [   SQ_W-1:0] p_dd_im;
  logic signed [   XX_W-1:0] p_xx_re;
  logic signed [   XX_W-1:0] p_xx_im;
  // Sums of the current estimate and its results.
  logic signed [  SUM_W-1:0] sx_q;
  logic        [  SUM_W-1:0] sn_q;
  logic        [ NBIN_W-1:0] n_q;
  logic        [   EC_W-1:0] ec_q;
  logic        [OFS_H_W-1:0] est_h_q;
  ce_lg_t                    lg_sx_q;
  ce_lg_t                    lg_n_q;
  logic signed [  LVL_W-1:0] q_signal_q;
  logic signed [  LVL_W-1:0] q_noise_q;
  logic signed [  LVL_W-1:0] q_snr_q;
  logic        [ NBIN_W-1:0] q_bins_q;

  LG_REQ_T                   lg_req;
  LG_RSP_T                   lg_rsp;
  logic                      acc;
  logic signed [  SUM_W-1:0] sx_term;
  logic        [  SUM_W-1:0] sn_term;
  logic                      sx_pos;
  logic signed [  SUM_W-1:0] p_share;
  logic        [  SUM_W-1:0] sx_share;
  logic        [  SUM_W-1:0] sn_corr;
  logic        [  SUM_W-1:0] sn_corr_q;
  logic signed [  LVL_W-1:0] signal_next;
  logic signed [  LVL_W-1:0] noise_next;
  logic signed [  LVL_W-1:0] snr_next;

  // The loader's squares take M4 and M5 when S3 holds no two-copy estimate.
  assign sq_gnt_o = adv_i && sq_req_i.valid && !s3_est2_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est2_4_q <= 1'b0;
      ld_4_q   <= 1'b0;
      est2_5_q <= 1'b0;
      ld_5_q   <= 1'b0;
    end else if (adv_i) begin
      est2_4_q <= s3_est2_i;
      ld_4_q   <= sq_gnt_o;
      est2_5_q <= est2_4_q;
      ld_5_q   <= ld_4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (adv_i) begin
      act_4_q   <= s3_active_i;
      first_4_q <= s3_first_i;
      last_4_q  <= s3_last_i;
      ec_4_q    <= s3_ec_i;
      x0a_4_q   <= s3_x0a_i;
      x1a_4_q   <= s3_x1a_i;
      if (sq_gnt_o) begin
        d_re_4_q <= CO_W'(sq_req_i.a);
        d_im_4_q <= CO_W'(sq_req_i.b);
      end else begin
        d_re_4_q <= s3_d_re_i;
        d_im_4_q <= s3_d_im_i;
      end
      act_5_q   <= act_4_q;
      first_5_q <= first_4_q;
      last_5_q  <= last_4_q;
      ec_5_q    <= ec_4_q;
    end
  end

  ce_mul #(
      .A_W(CO_W),
      .B_W(CO_W)
  ) u_m4 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (d_re_4_q),
      .b_i (d_re_4_q),
      .p_o (p_dd_re)
  );

  ce_mul #(
      .A_W(CO_W),
      .B_W(CO_W)
  ) u_m5 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (d_im_4_q),
      .b_i (d_im_4_q),
      .p_o (p_dd_im)
  );

  ce_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_m6 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (x1a_4_q.i),
      .b_i (x0a_4_q.i),
      .p_o (p_xx_re)
  );

  ce_mul #(
      .A_W(DATA_W),
      .B_W(DATA_W)
  ) u_m7 (
      .clk (clk),
      .en_i(adv_i),
      .a_i (x1a_4_q.q),
      .b_i (x0a_4_q.q),
      .p_o (p_xx_im)
  );

  always_comb begin
    sq_rsp_o       = '0;
    sq_rsp_o.valid = ld_5_q;
    sq_rsp_o.a2    = NSQ_W'(unsigned'(p_dd_re));
    sq_rsp_o.b2    = NSQ_W'(unsigned'(p_dd_im));
  end

  // ---- sums over the active bins, restarted by bin 0
  assign acc     = adv_i && est2_5_q;
  assign sx_term = act_5_q ? (SUM_W'(p_xx_re) + SUM_W'(p_xx_im)) : SUM_W'(0);
  assign sn_term = act_5_q ? (SUM_W'(unsigned'(p_dd_re)) + SUM_W'(unsigned'(p_dd_im))) : '0;

  always_ff @(posedge clk) begin
    if (acc) begin
      // The frame h is stable from its reference window 0's opening to here: no
      // window opens between.
      if (first_5_q) begin
        sx_q    <= sx_term;
        sn_q    <= sn_term;
        n_q     <= NBIN_W'(act_5_q);
        ec_q    <= ec_5_q;
        est_h_q <= frame_h_i;
      end else begin
        sx_q <= sx_q + sx_term;
        sn_q <= sn_q + sn_term;
        n_q  <= n_q + NBIN_W'(act_5_q);
      end
    end
  end

  // ---- conversion sequence: SX, n, SN_c through the converter, then the outputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q     <= SEQ_IDLE;
      q_valid_q <= 1'b0;
    end else begin
      q_valid_q <= (seq_q == SEQ_OUT);
      if (acc && last_5_q) begin
        seq_q <= SEQ_SX;
      end else if (seq_q == SEQ_OUT) begin
        seq_q <= SEQ_IDLE;
      end else if (seq_q != SEQ_IDLE) begin
        seq_q <= seq_state_e'(3'(seq_q) + 3'd1);
      end
    end
  end

  // The framer's rotator adds c SX to SN, c = 7.45e-9 h by the step fraction between
  // the copies (specification, "Bit-true arithmetic", the framer's share of D): M8
  // forms (SX >> 14) h once per estimate, outside the stream's stall; SN_c subtracts
  // it in the next clock. For SX <= 0 nothing is subtracted and the product is unused.
  assign sx_pos = !sx_q[SUM_W-1] && (sx_q != '0);

  ce_mul #(
      .A_W(T_W),
      .B_W(ESTH_W)
  ) u_m8 (
      .clk (clk),
      .en_i(seq_q == SEQ_SX),
      .a_i (signed'(sx_q[SUM_W-1:CORR_PRE_SHIFT])),
      .b_i (signed'({1'b0, est_h_q})),
      .p_o (p_share)
  );

  assign sx_share = unsigned'(p_share) >> CORR_POST_SHIFT;
  assign sn_corr  = !sx_pos ? sn_q : (sn_q > sx_share) ? (sn_q - sx_share) : '0;

  always_comb begin
    lg_req = '0;
    case (seq_q)
      SEQ_SX: begin
        lg_req.valid = 1'b1;
        lg_req.x     = sx_q[SUM_W-1] ? '0 : unsigned'(sx_q);
      end
      SEQ_N: begin
        lg_req.valid = 1'b1;
        lg_req.x     = SUM_W'(n_q);
      end
      SEQ_SN: begin
        lg_req.valid = 1'b1;
        lg_req.x     = sn_corr_q;
      end
      // No request while idle or while the converter's answers come back.
      SEQ_IDLE, SEQ_LG_N, SEQ_OUT: begin
      end
      default: begin
      end
    endcase
  end

  ce_log u_log (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(lg_req),
      .rsp_o(lg_rsp)
  );

  // Outputs: LG(SX) - LG(n) + DBP[2 Ec], LG(SN_c) - LG(n) - 48 + DBP[2 Ec],
  // LG(SX) - LG(SN_c) + 48, with the floors and the ceiling of the specification;
  // LG(SN_c) and its zero flag straight from the converter.
  always_comb begin : outputs
    logic signed [CALC_W-1:0] lg_sx;
    logic signed [CALC_W-1:0] lg_sn;
    logic signed [CALC_W-1:0] lg_n;
    logic signed [CALC_W-1:0] db_exp;
    logic                     have_n;
    logic                     sn_zero;
    lg_sx = signed'({2'b00, lg_sx_q});
    lg_sn = signed'({2'b00, lg_rsp.lg});
    lg_n = signed'({2'b00, lg_n_q});
    db_exp = signed'({2'b00, DBP[{ec_q, 1'b0}]});
    have_n = (n_q != '0);
    sn_zero = lg_rsp.zero;
    signal_next = (have_n && sx_pos) ? LVL_W'(lg_sx - lg_n + db_exp) : Q_MIN;
    noise_next = (have_n && !sn_zero) ? LVL_W'(lg_sn - lg_n - HALF_POWER + db_exp) : Q_MIN;
    if (have_n && sx_pos) begin
      snr_next = sn_zero ? Q_MAX : LVL_W'(lg_sx - lg_sn + HALF_POWER);
    end else begin
      snr_next = Q_MIN;
    end
  end

  // SN_c is formed in the clock after M8's product and registered for the
  // converter, so that the product, the subtraction and the leading-one search each
  // have a clock of their own.
  always_ff @(posedge clk) begin
    if (seq_q == SEQ_N) begin
      sn_corr_q <= sn_corr;
    end
    if (seq_q == SEQ_SN) begin
      lg_sx_q <= lg_rsp.lg;
    end
    if (seq_q == SEQ_LG_N) begin
      lg_n_q <= lg_rsp.lg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_signal_q <= '0;
      q_noise_q  <= '0;
      q_snr_q    <= '0;
      q_bins_q   <= '0;
    end else if (seq_q == SEQ_OUT) begin
      q_signal_q <= signal_next;
      q_noise_q  <= noise_next;
      q_snr_q    <= snr_next;
      q_bins_q   <= n_q;
    end
  end

  assign q_valid_o  = q_valid_q;
  assign q_signal_o = q_signal_q;
  assign q_noise_o  = q_noise_q;
  assign q_snr_o    = q_snr_q;
  assign q_bins_o   = q_bins_q;

  // ---- assertions
`ifndef SYNTHESIS
  a_squares_never_with_estimate :
  assert property (@(posedge clk) disable iff (!rst_n) !(est2_4_q && ld_4_q))
  else $error("ce_qual: loader squares and a two-copy estimate in one multiplier stage");
  a_sequence_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n) acc && last_5_q |-> seq_q == SEQ_IDLE)
  else $error("ce_qual: a new estimate's sums before the last conversion");
  a_converter_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_q == SEQ_SN || seq_q == SEQ_LG_N || seq_q == SEQ_OUT) |-> lg_rsp.valid);
  a_quality_latency :
  assert property (@(posedge clk) disable iff (!rst_n) acc && last_5_q |-> ##(Q_LAT) q_valid_o)
  else $error("ce_qual: q_valid_o not Q_LAT clocks after the last sum");
  a_bins_bound :
  assert property (@(posedge clk) disable iff (!rst_n) acc && !first_5_q |-> 32'(n_q) < FFT_N);
  a_noise_non_negative :
  assert property (@(posedge clk) disable iff (!rst_n) acc |-> !sn_term[SUM_W-1]);
  a_estimate_h_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q == SEQ_SX |-> 32'(est_h_q) <= OFS_H_MAX)
  else $error("ce_qual: the estimate's h above the largest share");
  a_share_non_negative :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q == SEQ_N && sx_pos |->
      p_share[SUM_W-1:SHARE_P_BITS] == '0)
  else $error("ce_qual: M8's product out of its range");
  a_corrected_below_noise :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q == SEQ_SN |-> sn_corr_q <= sn_q)
  else $error("ce_qual: SN_c above SN");
  a_uncorrected_without_signal :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q == SEQ_SN && !sx_pos |->
      sn_corr_q == sn_q);
  a_sums_held_in_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q != SEQ_IDLE |-> !acc)
  else $error("ce_qual: the sums moved during the conversion sequence");
`endif

endmodule

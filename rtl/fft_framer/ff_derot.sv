// fft_framer derotator: rotates each framed sample by its phase with the
// quarter-wave table and four real products, rounded to three fraction bits;
// a fixed four-clock pipeline, flushed by an abandon (specification,
// fft_framer, "Bit-true arithmetic", rotator, and "Schedule", derotator).

module ff_derot
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG   = FF_CFG_DEFAULT,
    parameter type     ROT_T = ff_rot_t,
    parameter type     LD_T  = ff_ld_t
) (
    input  logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic rst_n,
    // verilator lint_on SYNCASYNCNET
    input  ROT_T rot_i,
    input  logic abandon_i,
    output LD_T  ld_o,
    output logic last_o
);

  localparam int unsigned PROD_W = SAMPLE_W + COEF_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam logic [PH_W-1:0] PH_HALF_STEP = PH_W'(1) << (PH_W - TAB_AW - 1);
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) << (DEROT_SHIFT - 1);

  // Pipeline control (reset) and data (written before read, no reset).
  logic        [DEROT_LAT-1:0] valid_q;
  logic        [DEROT_LAT-1:0] first_q;
  logic        [DEROT_LAT-1:0] last_q;
  ff_meta_t    [DEROT_LAT-1:0] meta_q;

  logic signed [ SAMPLE_W-1:0] s1_i_q;
  logic signed [ SAMPLE_W-1:0] s1_q_q;
  logic        [   TAB_AW-1:0] s1_k_q;
  logic signed [ SAMPLE_W-1:0] s2_i_q;
  logic signed [ SAMPLE_W-1:0] s2_q_q;
  ff_coef_t                    s2_coef_q;
  logic signed [   PROD_W-1:0] s3_ic_q;
  logic signed [   PROD_W-1:0] s3_qs_q;
  logic signed [   PROD_W-1:0] s3_is_q;
  logic signed [   PROD_W-1:0] s3_qc_q;
  logic signed [   DATA_W-1:0] s4_i_q;
  logic signed [   DATA_W-1:0] s4_q_q;

  logic        [   TAB_AW-1:0] tab_k;
  logic signed [    SUM_W-1:0] sum_i;
  logic signed [    SUM_W-1:0] sum_q;
  logic signed [    SUM_W-1:0] shifted_i;
  logic signed [    SUM_W-1:0] shifted_q;

  // k = ((phi + 2^15) >> 16) mod 512: the nearest of 512 steps a cycle.
  assign tab_k = TAB_AW'((rot_i.phase + PH_HALF_STEP) >> (PH_W - TAB_AW));
  assign sum_i = SUM_W'(s3_ic_q) - SUM_W'(s3_qs_q) + ROUND_HALF;
  assign sum_q = SUM_W'(s3_is_q) + SUM_W'(s3_qc_q) + ROUND_HALF;
  assign shifted_i = sum_i >>> DEROT_SHIFT;
  assign shifted_q = sum_q >>> DEROT_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      first_q <= '0;
      last_q  <= '0;
      meta_q  <= '0;
    end else begin
      if (abandon_i) begin
        // Nothing of an abandoned load leaves after the abandon clock.
        valid_q <= '0;
        first_q <= '0;
        last_q  <= '0;
      end else begin
        valid_q <= {valid_q[DEROT_LAT-2:0], rot_i.valid};
        first_q <= {first_q[DEROT_LAT-2:0], rot_i.valid && rot_i.first};
        last_q  <= {last_q[DEROT_LAT-2:0], rot_i.valid && rot_i.last};
      end
      meta_q[0] <= rot_i.meta;
      for (int stage = 1; stage < int'(DEROT_LAT); stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    // d0: table index with the sample
    s1_i_q    <= rot_i.i;
    s1_q_q    <= rot_i.q;
    s1_k_q    <= tab_k;
    // d1: coefficients
    s2_i_q    <= s1_i_q;
    s2_q_q    <= s1_q_q;
    s2_coef_q <= ff_coef(s1_k_q);
    // d2: the four real products
    s3_ic_q   <= PROD_W'(s2_i_q) * PROD_W'(s2_coef_q.c);
    s3_qs_q   <= PROD_W'(s2_q_q) * PROD_W'(s2_coef_q.s);
    s3_is_q   <= PROD_W'(s2_i_q) * PROD_W'(s2_coef_q.s);
    s3_qc_q   <= PROD_W'(s2_q_q) * PROD_W'(s2_coef_q.c);
    // d3: sums, rounding; |y| <= 23171 fits DATA_W
    s4_i_q    <= DATA_W'(shifted_i);
    s4_q_q    <= DATA_W'(shifted_q);
  end

  always_comb begin
    ld_o       = '0;
    ld_o.valid = valid_q[DEROT_LAT-1];
    ld_o.first = first_q[DEROT_LAT-1];
    ld_o.last  = last_q[DEROT_LAT-1];
    ld_o.i     = s4_i_q;
    ld_o.q     = s4_q_q;
    ld_o.meta  = meta_q[DEROT_LAT-1];
  end

  // The window's last value enters the engine now (last_q is gated by valid).
  assign last_o = last_q[DEROT_LAT-1];

  // ---- assertions
`ifndef SYNTHESIS
  localparam logic signed [SUM_W-1:0] Y_MAX = SUM_W'(STORE_MAX - 1);

  // Abandons in the last DEROT_LAT clocks: they flush values in flight.
  logic [DEROT_LAT-1:0] chk_abandon_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_abandon_q <= '0;
    end else begin
      chk_abandon_q <= {chk_abandon_q[DEROT_LAT-2:0], abandon_i};
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rot_i.valid |-> ##DEROT_LAT
      (ld_o.valid || (chk_abandon_q != '0)));
  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) ld_o.valid |-> $past(
      rot_i.valid, DEROT_LAT
  ));
  a_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i |=> valid_q == '0);
  a_output_bound :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[DEROT_LAT-2] |->
      shifted_i <= Y_MAX && shifted_i >= -Y_MAX && shifted_q <= Y_MAX && shifted_q >= -Y_MAX);
  // Exactly fft_len values from first to last.
  logic [BIN_W:0] chk_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_count_q <= '0;
    end else if (abandon_i) begin
      chk_count_q <= '0;
    end else if (ld_o.valid) begin
      chk_count_q <= ld_o.last ? '0 : chk_count_q + 1'b1;
    end
  end

  a_window_length :
  assert property (@(posedge clk) disable iff (!rst_n) ld_o.valid |->
      (ld_o.first == (chk_count_q == '0)) && (ld_o.last == (32'(chk_count_q) == CFG.fft_len - 1)));
  a_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_o.first || ld_o.last) |-> ld_o.valid);
  // Counterpart of the derotator's proof (fft_framer, "Proofs", ff_derot): a value
  // leaves with the meta it entered with.
  a_meta_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ld_o.valid |-> ld_o.meta == $past(
      rot_i.meta, DEROT_LAT
  ));
`endif

endmodule

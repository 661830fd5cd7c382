// agc_loop level converter: the window energy to a level in 1/16 dB from the
// leading-one position and four mantissa bits, two registered stages, no divider
// (specification, "Energy meter and level", "Level converter").

module agc_log
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG    = AGC_CFG_DEFAULT,
    parameter type      MEAS_T = agc_meas_t,
    parameter type      LVL_T  = agc_lvl_t
) (
    input  logic  clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  MEAS_T meas_i,
    output LVL_T  lvl_o
);

  // The energy is normalized in a 64-bit field by six shift stages (32, 16, ..., 1)
  // instead of a 36-deep priority chain: log depth, and the mantissa falls out of
  // the shifted value. The leading one of a non-zero energy ends in bit NORM_W-1.
  localparam int unsigned NORM_W = 64;
  localparam int unsigned LZ_W = POS_W;
  // Positions below win_log2 (mean power under 1 LSB^2) give level 0:
  // p = NORM_W-1 - lz < win_log2 is lz > NORM_W-1 - win_log2.
  // The same constant is the leading-zero count of octave 0.
  localparam logic [LZ_W-1:0] LZ_OCT0 = LZ_W'(NORM_W - 1 - CFG.win_log2);
  localparam logic [OCT_W-1:0] OCT_LAST = OCT_W'(OCT_N - 1);

  logic [NORM_W-1:0] norm;
  logic [  LZ_W-1:0] lz;
  logic [ OCT_W-1:0] oct;

  logic              s1_valid_q;
  logic              s1_win_end_q;
  logic              s1_clip_over_q;
  logic              s1_zero_q;
  logic [ OCT_W-1:0] s1_oct_q;
  logic [MANT_W-1:0] s1_mant_q;
  logic [ OCT_W-1:0] oct_idx;
  logic [ LVL_W-1:0] level;

  logic              s2_valid_q;
  logic              s2_win_end_q;
  logic              s2_clip_over_q;
  logic [ LVL_W-1:0] s2_level_q;

  // Stage 1: leading zeros of the energy in the 64-bit field, by halving steps.
  always_comb begin
    norm = NORM_W'(meas_i.energy);
    lz   = '0;
    for (int stage = LZ_W - 1; stage >= 0; stage--) begin
      if ((norm >> (NORM_W - (1 << stage))) == '0) begin
        norm      = norm << (1 << stage);
        lz[stage] = 1'b1;
      end
    end
  end

  // Octave o = p - win_log2 = LZ_OCT0 - lz, valid when the level is not zero.
  assign oct = OCT_W'(LZ_OCT0 - lz);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= meas_i.valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  // Datapath registers: loaded with their valid, read only with it.
  always_ff @(posedge clk) begin
    if (meas_i.valid) begin
      s1_win_end_q   <= meas_i.win_end;
      s1_clip_over_q <= meas_i.clip_over;
      s1_zero_q      <= (meas_i.energy == '0) || (lz > LZ_OCT0);
      s1_oct_q       <= oct;
      s1_mant_q      <= norm[NORM_W-2-:MANT_W];
    end
  end

  // Stage 2: the two tables and one add. An octave above the table cannot occur
  // (energy <= 2^(23 + win_log2)); the index is limited so the lookup stays in range.
  assign oct_idx = (s1_oct_q > OCT_LAST) ? OCT_LAST : s1_oct_q;
  assign level   = s1_zero_q ? '0 : DB_EXP[oct_idx] + DB_MANT[s1_mant_q];

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_win_end_q   <= s1_win_end_q;
      s2_clip_over_q <= s1_clip_over_q;
      s2_level_q     <= level;
    end
  end

  always_comb begin
    lvl_o           = '0;
    lvl_o.valid     = s2_valid_q;
    lvl_o.win_end   = s2_win_end_q;
    lvl_o.clip_over = s2_clip_over_q;
    lvl_o.level     = s2_level_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  if (NORM_W != (1 << LZ_W)) begin : g_norm_check
    $error("agc_log: normalization field and leading-zero count disagree");
  end

  // Events of the last two clocks, reset, so no check reaches back before reset.
  logic [CYC_DECIDE-CYC_MEAS-1:0] chk_ev_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ev_q <= '0;
    end else begin
      chk_ev_q <= {chk_ev_q[CYC_DECIDE-CYC_MEAS-2:0], meas_i.valid};
    end
  end

  a_level_follows_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      lvl_o.valid == chk_ev_q[CYC_DECIDE-CYC_MEAS-1])
  else $error("agc_log: level and event two clocks apart disagree");
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lvl_o.valid |-> lvl_o.level <= LVL_W'(LVL_MAX))
  else $error("agc_log: level above its bound");
  a_octave_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q && !s1_zero_q |-> s1_oct_q <= OCT_LAST)
  else $error("agc_log: octave beyond the table");
  a_zero_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      meas_i.valid && meas_i.energy == '0 |=> ##1 lvl_o.level == '0)
  else $error("agc_log: zero energy without level 0");
  a_leading_one :
  assert property (@(posedge clk) disable iff (!rst_n) meas_i.valid && meas_i.energy != '0 |-> norm[NORM_W-1])
  else $error("agc_log: normalization lost the leading one");
`endif

endmodule

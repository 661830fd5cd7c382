// agc_loop controller: the decision on each meter event (clip step, proportional
// acquisition step, tracking attack or decay, in band) in the decision clock, its
// commit to the gain code one clock later, host gain loads, the settled flag, and the
// observed level and RSSI of every window (specification, "Control law", "Interface").

module agc_ctrl
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG   = AGC_CFG_DEFAULT,
    parameter type      LVL_T = agc_lvl_t
) (
    input  logic                     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  LVL_T                     lvl_i,
    input  logic                     enable_i,
    input  logic                     hold_i,
    input  logic        [ LVL_W-1:0] target_i,
    input  logic                     load_i,
    input  logic        [GAIN_W-1:0] load_gain_i,
    output logic                     clear_o,
    output logic                     restart_o,
    output logic        [GAIN_W-1:0] gain_o,
    output logic                     gain_upd_o,
    output logic                     settled_o,
    output logic        [ LVL_W-1:0] level_o,
    output logic                     level_valid_o,
    output logic signed [RSSI_W-1:0] rssi_o,
    output logic                     rssi_valid_o,
    output logic                     at_min_o,
    output logic                     at_max_o,
    output logic                     load_clamp_o
);

  // Gain arithmetic: the code plus a signed change of STEP_W bits never wraps before
  // the limit compare (0 + -63 .. 63 + 63 fits).
  localparam logic signed [STEP_W-1:0] GAIN_MIN = STEP_W'(CFG.gain_min);
  localparam logic signed [STEP_W-1:0] GAIN_MAX = STEP_W'(CFG.gain_max);
  localparam logic [GAIN_W-1:0] GAIN_INIT = GAIN_W'(CFG.gain_init);
  localparam logic [GAIN_W-1:0] LOAD_MIN = GAIN_W'(CFG.gain_min);
  localparam logic [GAIN_W-1:0] LOAD_MAX = GAIN_W'(CFG.gain_max);
  localparam logic signed [STEP_W-1:0] DELTA_CLIP = -STEP_W'(CFG.clip_step);
  localparam logic signed [STEP_W-1:0] DELTA_ATTACK = -STEP_W'(CFG.attack_step);
  localparam logic signed [STEP_W-1:0] DELTA_DECAY = STEP_W'(CFG.decay_step);
  localparam logic signed [STEP_W-1:0] DELTA_ACQ_MAX = STEP_W'(CFG.acq_max_step);
  localparam logic signed [STEP_W-1:0] DELTA_ACQ_MIN = -STEP_W'(CFG.acq_max_step);
  localparam logic signed [ERR_W-1:0] BAND_HI = ERR_W'(CFG.dead_band);
  localparam logic signed [ERR_W-1:0] BAND_LO = -ERR_W'(CFG.dead_band);
  localparam logic signed [ERR_W-1:0] BAND_HI_SETTLED = ERR_W'(CFG.dead_band + CFG.hyst);
  localparam logic signed [ERR_W-1:0] BAND_LO_SETTLED = -ERR_W'(CFG.dead_band + CFG.hyst);
  localparam logic signed [ERR_W-1:0] ACQ_HI = ERR_W'(CFG.acq_thresh);
  localparam logic signed [ERR_W-1:0] ACQ_LO = -ERR_W'(CFG.acq_thresh);
  localparam logic AT_MIN_INIT = (CFG.gain_init == CFG.gain_min);
  localparam logic AT_MAX_INIT = (CFG.gain_init == CFG.gain_max);

  // The proportional step's reciprocal in non-adjacent form (digits +1 and -1, never
  // two neighbours): fewest adders in the shift-and-add product.
  localparam int unsigned RECIP = agc_acq_recip(CFG.acq_gain, CFG.db_per_code);
  localparam int unsigned NAF_W = RECIP_W + 1;

  function automatic logic [NAF_W-1:0] naf_digits(input int unsigned value, input bit negative);
    logic        [NAF_W-1:0] digits;
    int unsigned             rest;
    digits = '0;
    rest   = value;
    for (int bit_idx = 0; bit_idx < int'(NAF_W); bit_idx++) begin
      if (rest % 2 == 1) begin
        if (rest % 4 == 3) begin
          digits[bit_idx] = negative;
          rest = rest + 1;
        end else begin
          digits[bit_idx] = !negative;
          rest = rest - 1;
        end
      end
      rest = rest / 2;
    end
    return digits;
  endfunction

  localparam logic [NAF_W-1:0] RECIP_POS = naf_digits(RECIP, 1'b0);
  localparam logic [NAF_W-1:0] RECIP_NEG = naf_digits(RECIP, 1'b1);
  // -prop = -floor((x + 2^(F-1)) / 2^F) = floor((-x + 2^(F-1) - 1) / 2^F), x = err * recip:
  // the negated change comes straight out of the sum, rounding half up on err.
  localparam logic signed [PROP_W-1:0] NEG_ROUND = PROP_W'((1 << (RECIP_F - 1)) - 1);
  // The stage's nominal gain in 1/16 dB at a code: code * db_per_code + rssi_offset.
  localparam logic [GAIN_W:0] DBPC = (GAIN_W + 1)'(CFG.db_per_code);
  localparam logic signed [GDB_W-1:0] GDB_OFFSET = GDB_W'(CFG.rssi_offset);

  logic                     en_q;
  logic        [ LVL_W-1:0] target_q;
  logic signed [PROP_W-1:0] target_term_q;
  logic        [       1:0] load_q;
  logic        [GAIN_W-1:0] gain_q;
  logic signed [ GDB_W-1:0] gain_db_q;
  logic                     upd_q;
  logic                     settled_q;
  logic                     acq_win_q;
  logic                     low_q;
  logic signed [ ERR_W-1:0] band_hi_q;
  logic signed [ ERR_W-1:0] band_lo_q;
  logic                     at_min_q;
  logic                     at_max_q;
  logic signed [STEP_W-1:0] delta_q;
  logic        [ LVL_W-1:0] level_q;
  logic                     level_valid_q;
  logic signed [RSSI_W-1:0] rssi_q;
  logic                     load_clamp_q;

  logic                     en_edge;
  logic                     discard;
  logic                     allowed;
  logic signed [ ERR_W-1:0] err;
  logic signed [PROP_W-1:0] target_scaled;
  logic signed [PROP_W-1:0] neg_sum;
  logic signed [PROP_W-1:0] neg_prop;
  logic signed [STEP_W-1:0] acq_delta;
  logic                     acq;
  logic                     low;
  agc_dec_e                 decision;
  logic signed [STEP_W-1:0] delta;
  logic                     settled_next;
  logic                     win_event;
  logic signed [ GDB_W-1:0] gain_db;
  logic signed [STEP_W-1:0] gain_sum;
  logic        [GAIN_W-1:0] gain_commit;
  logic                     commit;
  logic                     load_low;
  logic                     load_high;
  logic        [GAIN_W-1:0] load_code;
  logic        [GAIN_W-1:0] gain_next;

  assign en_edge = enable_i && !en_q;
  // A load abandons the meter's pipeline; the events already past it (in agc_log and
  // here) were measured at the old gain and are discarded for three clocks.
  assign discard = load_i || (load_q != '0);
  // No decision in the enable edge clock: the new target is latched at its end.
  assign allowed = enable_i && en_q && !hold_i && !discard;
  assign err = $signed({1'b0, lvl_i.level}) - $signed({1'b0, target_q});
  assign win_event = lvl_i.valid && lvl_i.win_end && !discard;

  // ---------------------------------------------------------------- decision clock
  // target * recip, registered with the target itself at the enable edge, so that the
  // two always agree.
  always_comb begin
    target_scaled = '0;
    for (int bit_idx = 0; bit_idx < int'(NAF_W); bit_idx++) begin
      if (RECIP_POS[bit_idx]) begin
        target_scaled = target_scaled + ($signed(PROP_W'(target_i)) <<< bit_idx);
      end
      if (RECIP_NEG[bit_idx]) begin
        target_scaled = target_scaled - ($signed(PROP_W'(target_i)) <<< bit_idx);
      end
    end
  end

  // -(err * recip) + 2^(F-1) - 1 = (target_term) - level * recip, by shifts and adds.
  always_comb begin
    neg_sum = target_term_q;
    for (int bit_idx = 0; bit_idx < int'(NAF_W); bit_idx++) begin
      if (RECIP_POS[bit_idx]) begin
        neg_sum = neg_sum - ($signed(PROP_W'(lvl_i.level)) <<< bit_idx);
      end
      if (RECIP_NEG[bit_idx]) begin
        neg_sum = neg_sum + ($signed(PROP_W'(lvl_i.level)) <<< bit_idx);
      end
    end
  end

  assign neg_prop = neg_sum >>> RECIP_F;

  // The proportional change in codes (gain down for a level above the target),
  // clamped to the largest step.
  always_comb begin
    if (neg_prop > PROP_W'(DELTA_ACQ_MAX)) begin
      acq_delta = DELTA_ACQ_MAX;
    end else if (neg_prop < PROP_W'(DELTA_ACQ_MIN)) begin
      acq_delta = DELTA_ACQ_MIN;
    end else begin
      acq_delta = STEP_W'(neg_prop);
    end
  end

  // Beyond +A the proportional step is taken at once. Beyond -A it needs a second
  // window in a row there (the first takes a tracking decay): a gap that spares one of
  // two windows costs at most two tracking decays (the second if still below -D); a
  // longer one can read as a fall of the level (specification, "Control law").
  assign low = (err < ACQ_LO);
  assign acq = acq_win_q || (err > ACQ_HI) || (low && low_q);

  always_comb begin
    decision = DEC_NONE;
    if (lvl_i.valid && allowed) begin
      if (lvl_i.clip_over) begin
        decision = DEC_CLIP;
      end else if (lvl_i.win_end) begin
        if ((err <= band_hi_q) && (err >= band_lo_q)) begin
          decision = DEC_INBAND;
        end else if (acq) begin
          decision = DEC_ACQUIRE;
        end else if (err > band_hi_q) begin
          decision = DEC_ATTACK;
        end else begin
          decision = DEC_DECAY;
        end
      end
    end
  end

  always_comb begin
    delta = '0;
    unique case (decision)
      DEC_CLIP:    delta = DELTA_CLIP;
      DEC_ACQUIRE: delta = acq_delta;
      DEC_ATTACK:  delta = DELTA_ATTACK;
      DEC_DECAY:   delta = DELTA_DECAY;
      DEC_NONE:    delta = '0;
      DEC_INBAND:  delta = '0;
    endcase
  end

  // Enable edge, the target and its scaled term latched with it; the last two loads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_q          <= 1'b0;
      target_q      <= '0;
      target_term_q <= NEG_ROUND;
      load_q        <= '0;
    end else begin
      en_q   <= enable_i;
      load_q <= {load_q[0], load_i};
      if (en_edge) begin
        target_q      <= target_i;
        target_term_q <= NEG_ROUND + target_scaled;
      end
    end
  end

  // The decision's code change, for the commit clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_q <= '0;
    end else begin
      delta_q <= delta;
    end
  end

  // Settled: set by a window in band, cleared by any step decision, a load and while
  // disabled. The acquisition window follows the enable edge, a load and a clip step;
  // the low flag remembers a decided window below -A, until hold, disable or a load.
  always_comb begin
    settled_next = settled_q;
    if (!enable_i || load_i) begin
      settled_next = 1'b0;
    end else if (decision == DEC_INBAND) begin
      settled_next = 1'b1;
    end else if (decision != DEC_NONE) begin
      settled_next = 1'b0;
    end
  end

  // The band of the next decision is registered with the settled state it depends
  // on, so the decision clock compares the error against flops, not behind a select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
      band_hi_q <= BAND_HI;
      band_lo_q <= BAND_LO;
      acq_win_q <= 1'b1;
      low_q     <= 1'b0;
    end else begin
      settled_q <= settled_next;
      band_hi_q <= settled_next ? BAND_HI_SETTLED : BAND_HI;
      band_lo_q <= settled_next ? BAND_LO_SETTLED : BAND_LO;
      if (en_edge || load_i || (decision == DEC_CLIP)) begin
        acq_win_q <= 1'b1;
      end else if (decision != DEC_NONE) begin
        acq_win_q <= 1'b0;
      end
      if (!enable_i || hold_i || load_i) begin
        low_q <= 1'b0;
      end else if (decision != DEC_NONE) begin
        low_q <= ((decision == DEC_DECAY) || (decision == DEC_ACQUIRE)) && low;
      end
    end
  end

  // Observed level and RSSI of every completed window that is not discarded; the gain
  // in dB is registered with the code it belongs to.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q       <= '0;
      level_valid_q <= 1'b0;
      rssi_q        <= '0;
    end else begin
      level_valid_q <= win_event;
      if (win_event) begin
        level_q <= lvl_i.level;
        // Exact: level - gain in dB runs from 0 - 5055 to 1110 + 1024, within RSSI_W bits.
        rssi_q  <= $signed({{(GDB_W - LVL_W) {1'b0}}, lvl_i.level}) - gain_db_q;
      end
    end
  end

  // ---------------------------------------------------------------- commit clock
  assign gain_sum = $signed({2'b00, gain_q}) + delta_q;
  assign gain_commit = (gain_sum < GAIN_MIN) ? LOAD_MIN :
                       (gain_sum > GAIN_MAX) ? LOAD_MAX : GAIN_W'($unsigned(
      gain_sum
  ));
  // The change is committed only if hold, disable and a load still leave it alone.
  assign commit = (delta_q != '0) && enable_i && en_q && !hold_i && !load_i;

  // A limit at the end of the code range cannot be passed: no compare for it.
  if (CFG.gain_min == 0) begin : g_load_low_none
    assign load_low = 1'b0;
  end else begin : g_load_low
    assign load_low = (load_gain_i < LOAD_MIN);
  end
  if (CFG.gain_max == GAIN_CODE_MAX) begin : g_load_high_none
    assign load_high = 1'b0;
  end else begin : g_load_high
    assign load_high = (load_gain_i > LOAD_MAX);
  end
  assign load_code = load_low ? LOAD_MIN : load_high ? LOAD_MAX : load_gain_i;

  always_comb begin
    if (load_i) begin
      gain_next = load_code;
    end else if (commit) begin
      gain_next = gain_commit;
    end else begin
      gain_next = gain_q;
    end
  end

  // Gain code, its strobe and limit flags: control state, reset to gain_init.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q       <= GAIN_INIT;
      upd_q        <= 1'b0;
      at_min_q     <= AT_MIN_INIT;
      at_max_q     <= AT_MAX_INIT;
      load_clamp_q <= 1'b0;
    end else begin
      gain_q       <= gain_next;
      upd_q        <= (gain_next != gain_q);
      at_min_q     <= (gain_next == LOAD_MIN);
      at_max_q     <= (gain_next == LOAD_MAX);
      load_clamp_q <= (load_clamp_q && !en_edge) || (load_i && (load_low || load_high));
    end
  end

  // Gain in 1/16 dB of the next code, by shifts and adds.
  always_comb begin
    gain_db = GDB_OFFSET;
    for (int bit_idx = 0; bit_idx <= int'(GAIN_W); bit_idx++) begin
      if (DBPC[bit_idx]) begin
        gain_db = gain_db + ($signed(GDB_W'(gain_next)) <<< bit_idx);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_db_q <= GDB_OFFSET + GDB_W'(int'(CFG.gain_init * CFG.db_per_code));
    end else begin
      gain_db_q <= gain_db;
    end
  end

  assign clear_o       = en_edge;
  // The meter restarts with every committed change and every load.
  assign restart_o     = load_i || (commit && (gain_commit != gain_q));
  assign gain_o        = gain_q;
  assign gain_upd_o    = upd_q;
  assign settled_o     = settled_q;
  assign level_o       = level_q;
  assign level_valid_o = level_valid_q;
  assign rssi_o        = rssi_q;
  assign rssi_valid_o  = level_valid_q;
  assign at_min_o      = at_min_q;
  assign at_max_o      = at_max_q;
  assign load_clamp_o  = load_clamp_q;

  // ---- assertions
`ifndef SYNTHESIS
  localparam int unsigned STEP_FIXED = (CFG.attack_step > CFG.clip_step) ?
      ((CFG.attack_step > CFG.decay_step) ? CFG.attack_step : CFG.decay_step) :
      ((CFG.clip_step > CFG.decay_step) ? CFG.clip_step : CFG.decay_step);
  localparam logic [GAIN_W-1:0] STEP_MAX_CODES = GAIN_W'(
      (STEP_FIXED > CFG.acq_max_step) ? STEP_FIXED : CFG.acq_max_step);
  localparam logic [GAIN_W-1:0] ACQ_MAX_CODES = GAIN_W'(CFG.acq_max_step);
  // An event in the decision clock is committed in the next and seen on gain_o in
  // the one after.
  localparam int unsigned EV_TO_COMMIT = CYC_OUT - CYC_DECIDE;
  localparam int unsigned EV_TO_GAIN = CYC_GAIN - CYC_DECIDE;

  logic        [    GAIN_W-1:0] chk_prev_q;
  logic                         chk_load_q;
  logic        [    GAIN_W-1:0] chk_gain_diff;
  logic signed [     ERR_W-1:0] chk_band_hi;
  logic signed [     ERR_W-1:0] chk_band_lo;
  logic                         chk_step_event;
  logic                         chk_down_ok_q;
  logic                         chk_up_ok_q;
  logic        [EV_TO_GAIN-1:0] chk_ev_q;
  logic                         chk_acq_q;
  int                           chk_rssi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_prev_q    <= GAIN_INIT;
      chk_load_q    <= 1'b0;
      chk_down_ok_q <= 1'b0;
      chk_up_ok_q   <= 1'b0;
      chk_ev_q      <= '0;
      chk_acq_q     <= 1'b0;
    end else begin
      chk_prev_q    <= gain_o;
      chk_load_q    <= load_i;
      chk_down_ok_q <= lvl_i.valid && (lvl_i.clip_over || (err > chk_band_hi));
      chk_up_ok_q   <= lvl_i.valid && !lvl_i.clip_over && (err < chk_band_lo);
      chk_ev_q      <= {chk_ev_q[EV_TO_GAIN-2:0], lvl_i.valid};
      chk_acq_q     <= (decision == DEC_ACQUIRE);
    end
  end

  assign chk_gain_diff = (gain_o > chk_prev_q) ? gain_o - chk_prev_q : chk_prev_q - gain_o;
  // The band of the current settled state, from the specification's definition.
  assign chk_band_hi = settled_o ? BAND_HI_SETTLED : BAND_HI;
  assign chk_band_lo = settled_o ? BAND_LO_SETTLED : BAND_LO;
  // An event that may step the gain or clear settled_o: clipping, or a window
  // whose error lies beyond the band of the current settled state.
  assign chk_step_event = lvl_i.valid &&
      (lvl_i.clip_over || (lvl_i.win_end && ((err > chk_band_hi) || (err < chk_band_lo))));
  assign chk_rssi = int'(level_o) - (int'(chk_prev_q) * int'(CFG.db_per_code) + CFG.rssi_offset);

  // The loop moves the gain only across an edge where the hold is off and enable_i
  // was high in this clock and the one before; only a load moves it otherwise
  // (blanking is checked at the top level, where the meter's counter is seen).
  a_no_change_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) hold_i && !load_i |=> gain_o == $past(
      gain_o
  ))
  else $error("agc_ctrl: gain changed while held, without a load");
  a_no_change_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(enable_i && en_q) && !load_i |=> gain_o == $past(
      gain_o
  ))
  else $error("agc_ctrl: gain changed while disabled or at the enable edge, without a load");
  a_change_from_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_ev_q[EV_TO_COMMIT-1] && !load_i |=> gain_o == $past(
      gain_o
  ))
  else $error("agc_ctrl: gain changed without a meter event a clock before or a load");
  a_update_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      gain_upd_o |-> chk_ev_q[EV_TO_GAIN-1] || chk_load_q)
  else $error("agc_ctrl: gain update neither two clocks after an event nor after a load");
  a_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_load_q |-> chk_gain_diff <= STEP_MAX_CODES)
  else $error("agc_ctrl: gain step larger than the configured steps");
  a_acq_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_acq_q |-> (delta_q <= DELTA_ACQ_MAX) && (delta_q >= DELTA_ACQ_MIN) && (delta_q != '0))
  else $error("agc_ctrl: proportional step zero or beyond acq_max_step");
  a_acq_change_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_acq_q && !load_i |=> chk_gain_diff <= ACQ_MAX_CODES)
  else $error("agc_ctrl: proportional change beyond acq_max_step");
  a_acq_outside_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision == DEC_ACQUIRE |-> (err > band_hi_q) || (err < band_lo_q))
  else $error("agc_ctrl: proportional step inside the band");
  a_acq_up_confirmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision == DEC_ACQUIRE && err < 0 |-> acq_win_q || low_q)
  else $error("agc_ctrl: proportional step up on the first window below the threshold");
  a_acq_sign :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision == DEC_ACQUIRE |-> (err > 0) == (acq_delta < 0))
  else $error("agc_ctrl: proportional step against the error");
  a_within_limits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (int'(gain_o) >= int'(CFG.gain_min)) && (int'(gain_o) <= int'(CFG.gain_max)))
  else $error("agc_ctrl: gain outside its limits");
  a_upd_when_changed :
  assert property (@(posedge clk) disable iff (!rst_n) gain_upd_o == (gain_o != chk_prev_q))
  else $error("agc_ctrl: update strobe and gain change disagree");
  a_limit_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (at_min_o == (gain_o == GAIN_W'(CFG.gain_min))) &&
      (at_max_o == (gain_o == GAIN_W'(CFG.gain_max))))
  else $error("agc_ctrl: limit flags disagree with the gain");
  a_load_sets_gain :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |=> int'(gain_o) == ((int'($past(
      load_gain_i
  )) < int'(CFG.gain_min)) ? int'(CFG.gain_min) : (int'($past(
      load_gain_i
  )) > int'(CFG.gain_max)) ? int'(CFG.gain_max) : int'($past(
      load_gain_i
  ))))
  else $error("agc_ctrl: a load did not set the clamped code");
  a_load_clamp_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_i && ((int'(load_gain_i) < int'(CFG.gain_min)) ||
      (int'(load_gain_i) > int'(CFG.gain_max))) |=> load_clamp_o)
  else $error("agc_ctrl: a clamped load without load_clamp_o");
  a_load_clamp_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(load_clamp_o) |-> $past(load_i))
  else $error("agc_ctrl: load_clamp_o rose without a load");
  a_load_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |-> restart_o)
  else $error("agc_ctrl: a load without a meter restart");
  a_load_unsettles :
  assert property (@(posedge clk) disable iff (!rst_n) load_i |=> !settled_o)
  else $error("agc_ctrl: settled_o high after a load");
  a_discard_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      discard |-> decision == DEC_NONE ##1 !level_valid_o)
  else $error("agc_ctrl: an event within three clocks of a load was used");
  a_restart_is_change :
  assert property (@(posedge clk) disable iff (!rst_n) restart_o && !load_i |=> gain_o != $past(
      gain_o
  ))
  else $error("agc_ctrl: a restart without a gain change or a load");
  a_rssi_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) rssi_valid_o |-> int'(rssi_o) == chk_rssi)
  else $error("agc_ctrl: rssi_o disagrees with level_o and the window's gain");
  a_settled_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable_i |=> !settled_o)
  else $error("agc_ctrl: settled_o high after a disabled clock");
  a_band_of_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (band_hi_q == chk_band_hi) && (band_lo_q == chk_band_lo))
  else $error("agc_ctrl: registered band disagrees with settled_o");
  a_down_only_above_band :
  assert property (@(posedge clk) disable iff (!rst_n)
      !chk_down_ok_q && !load_i |=> gain_o >= $past(
      gain_o
  ))
  else $error("agc_ctrl: gain stepped down without clipping or an error above the band");
  a_up_only_below_band :
  assert property (@(posedge clk) disable iff (!rst_n) !chk_up_ok_q && !load_i |=> gain_o <= $past(
      gain_o
  ))
  else $error("agc_ctrl: gain stepped up without an error below the band");
  a_settled_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled_o && enable_i && !load_i && !chk_step_event |=> settled_o)
  else $error("agc_ctrl: settled_o fell without clipping, an error beyond the band or a load");
  a_settled_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      settled_o
  ) |-> $past(
      decision == DEC_INBAND
  ))
  else $error("agc_ctrl: settled_o rose without a window in band");
`endif

endmodule

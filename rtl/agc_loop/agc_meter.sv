// agc_loop energy meter: classifies every accepted sample (blanked, idle under hold
// or disable, counted), sums I^2 + Q^2 of the counted ones exactly over the window
// on the shared multiplier, counts clipped samples, reports an event in frame cycle
// 4, and restarts on a gain change or a load (specification, "Energy meter and level").

module agc_meter
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG    = AGC_CFG_DEFAULT,
    parameter type      SMP_T  = agc_smp_t,
    parameter type      MREQ_T = agc_mul_req_t,
    parameter type      MRSP_T = agc_mul_rsp_t,
    parameter type      MEAS_T = agc_meas_t
) (
    input  logic  clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  SMP_T  smp_i,
    input  logic  enable_i,
    input  logic  hold_i,
    input  logic  restart_i,
    output MREQ_T mul_req_o,
    input  MRSP_T mul_rsp_i,
    output MEAS_T meas_o
);

  localparam logic [CNT_W-1:0] CNT_LAST = CNT_W'((1 << CFG.win_log2) - 1);
  localparam logic [CNT_W-1:0] CNT_ONE = CNT_W'(1);
  localparam logic [CLIP_CNT_W-1:0] CLIP_MAX = CLIP_CNT_W'(CFG.clip_max);
  localparam logic [CLIP_CNT_W-1:0] CLIP_ONE = CLIP_CNT_W'(1);
  localparam logic [BLANK_W-1:0] BLANK_LEN = BLANK_W'(CFG.blank_len);
  localparam logic [BLANK_W-1:0] BLANK_ONE = BLANK_W'(1);
  // Pipeline stages of a counted sample: stage_q[s] is high in its frame cycle s.
  localparam int unsigned STAGE_N = CYC_MEAS;

  logic      [   BLANK_W-1:0] blank_q;
  logic                       gate_lost_q;
  logic      [     CNT_W-1:0] cnt_q;
  logic      [CLIP_CNT_W-1:0] clip_cnt_q;
  logic      [     STAGE_N:1] stage_q;
  logic                       first_q;
  logic                       win_end_q;
  logic                       clip_over_q;
  MREQ_T                      req_q;
  logic      [  ENERGY_W-1:0] energy_q;

  agc_kind_e                  kind;
  logic                       counted;
  logic                       first;
  logic                       win_end;
  logic                       clip_over;
  logic      [  ENERGY_W-1:0] square;

  // Classification in frame cycle 0: blanking first, then hold or disable seen in
  // any clock of this sample's frame, else the sample is measured.
  always_comb begin
    if (blank_q != '0) begin
      kind = KIND_BLANK;
    end else if (gate_lost_q || !enable_i || hold_i) begin
      kind = KIND_IDLE;
    end else begin
      kind = KIND_COUNT;
    end
  end

  assign counted   = smp_i.valid && (kind == KIND_COUNT);
  assign first     = (cnt_q == '0);
  assign win_end   = (cnt_q == CNT_LAST);
  assign clip_over = smp_i.full_scale && (clip_cnt_q == CLIP_MAX);
  // A square is never negative and below 2^23: its low bits, zero-extended.
  assign square    = ENERGY_W'(mul_rsp_i.prod[SQ_W-1:0]);

  // Blanking and the gate-lost flag: control state, reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_q     <= '0;
      gate_lost_q <= 1'b0;
    end else begin
      if (restart_i) begin
        blank_q <= BLANK_LEN;
      end else if (smp_i.valid && (kind == KIND_BLANK)) begin
        blank_q <= blank_q - BLANK_ONE;
      end
      if (smp_i.valid) begin
        gate_lost_q <= 1'b0;
      end else if (!enable_i || hold_i) begin
        gate_lost_q <= 1'b1;
      end
    end
  end

  // Window and clip counts. The clip count saturates at clip_max + 1, so the
  // immediate step fires at most once per window.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q      <= '0;
      clip_cnt_q <= '0;
    end else if (restart_i || (smp_i.valid && !counted)) begin
      cnt_q      <= '0;
      clip_cnt_q <= '0;
    end else if (counted) begin
      if (win_end) begin
        cnt_q      <= '0;
        clip_cnt_q <= '0;
      end else begin
        cnt_q <= cnt_q + CNT_ONE;
        if (smp_i.full_scale && (clip_cnt_q <= CLIP_MAX)) begin
          clip_cnt_q <= clip_cnt_q + CLIP_ONE;
        end
      end
    end
  end

  // Frame pipeline of a counted sample and its multiplier requests: {I, I} drives
  // the multiplier in cycle 1, {Q, Q} in cycle 2 (the front end holds the sample).
  // A restart abandons the sample in flight: only a load can find one there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q     <= '0;
      req_q       <= '0;
      first_q     <= 1'b0;
      win_end_q   <= 1'b0;
      clip_over_q <= 1'b0;
    end else if (restart_i) begin
      stage_q <= '0;
      req_q   <= '0;
    end else begin
      stage_q <= {stage_q[STAGE_N-1:1], counted};
      req_q   <= '0;
      if (counted) begin
        req_q.valid <= 1'b1;
        req_q.a     <= smp_i.i;
        req_q.b     <= smp_i.i;
        first_q     <= first;
        win_end_q   <= win_end;
        clip_over_q <= clip_over;
      end else if (stage_q[CYC_MUL_I]) begin
        req_q.valid <= 1'b1;
        req_q.a     <= smp_i.q;
        req_q.b     <= smp_i.q;
      end
    end
  end

  // Energy accumulator: I^2 at the end of cycle 2 (loads on the window's first
  // sample), Q^2 at the end of cycle 3. Always written before it is read.
  always_ff @(posedge clk) begin
    if (stage_q[CYC_MUL_Q] && first_q) begin
      energy_q <= square;
    end else if (stage_q[CYC_MUL_Q] || stage_q[CYC_MUL_Q+1]) begin
      energy_q <= energy_q + square;
    end
  end

  assign mul_req_o = req_q;

  always_comb begin
    meas_o           = '0;
    meas_o.valid     = stage_q[CYC_MEAS] && (win_end_q || clip_over_q);
    meas_o.win_end   = win_end_q;
    meas_o.clip_over = clip_over_q;
    meas_o.energy    = energy_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  a_req_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_req_o.valid |-> stage_q[CYC_MUL_I] || stage_q[CYC_MUL_Q])
  else $error("agc_meter: multiplier request outside frame cycles 1 and 2");
  a_rsp_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_q[CYC_MUL_Q] || stage_q[CYC_MUL_Q+1]) |-> mul_rsp_i.valid)
  else $error("agc_meter: missing product in an accumulate cycle");
  a_one_sample_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) smp_i.valid |-> stage_q == '0)
  else $error("agc_meter: a sample accepted while another is in the pipeline");
  // A restart leaves nothing of the abandoned sample: no request, no stage, no event.
  a_restart_abandons :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_i |=> stage_q == '0 && !mul_req_o.valid && !meas_o.valid)
  else $error("agc_meter: a sample survived a restart");
  a_restart_blanks :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_i |=> blank_q == BLANK_LEN && cnt_q == '0 && clip_cnt_q == '0)
  else $error("agc_meter: restart did not load blanking or clear the window");
  a_no_count_while_blank :
  assert property (@(posedge clk) disable iff (!rst_n) blank_q != '0 |-> !counted)
  else $error("agc_meter: sample measured during blanking");
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_q <= CNT_LAST)
  else $error("agc_meter: window count out of range");
  a_clip_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clip_cnt_q <= CLIP_MAX + CLIP_ONE)
  else $error("agc_meter: clip count out of range");
  a_blank_bound :
  assert property (@(posedge clk) disable iff (!rst_n) blank_q <= BLANK_LEN)
  else $error("agc_meter: blanking counter out of range");
  // A window of N samples holds at most N * 2^23.
  localparam logic [ENERGY_W-1:0] ENERGY_MAX = ENERGY_W'(1) << (SQ_W + CFG.win_log2);
  a_energy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) meas_o.valid |-> meas_o.energy <= ENERGY_MAX)
  else $error("agc_meter: energy above its bound");
`endif

endmodule

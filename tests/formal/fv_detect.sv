// Proof harness of vs_detect: legal states, the outputs that belong to states and
// the restart commands (specification, "Detection", "Sample frame and slot table"),
// for SymbiYosys. Samples, results and CORDIC answers come as the front end, the
// scheduler with the correlator, and the CORDIC guarantee them (each proved on its
// unit); every value they carry is unconstrained.

module fv_detect
  import vs_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      arm_i,
    input logic         [       7:0] thresh_i,
    input logic                      smp_valid_i,
    input logic                      clip_i,
    input logic                      overrun_i,
    input vs_corr_res_t              res_data_i,     // values of a result (valid, idx, fine unused)
    input logic         [COUT_W-1:0] cordic_x_i,
    input logic         [COUT_W-1:0] cordic_y_i,
    input logic         [ ANG_W-1:0] cordic_angle_i
);

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  localparam int unsigned GAP_W = 9;
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(CFG.clks_per_sample);
  localparam int unsigned LAST_CYCLE = SLOT_RESULT;
  localparam int unsigned LATENCY = CORDIC_ITERS;
  localparam logic [IDX_W-1:0] IDX_HALF = IDX_W'(1 << (IDX_W - 1));

  vs_smp_t                    smp;
  vs_corr_res_t               res;
  logic                       cordic_ready;
  vs_cordic_rsp_t             cordic_rsp;
  logic                       run;
  vs_restart_t                restart;
  logic           [THK_W-1:0] thk;
  vs_cordic_req_t             cordic_req;
  vs_hdr_t                    hdr;
  logic                       det;
  logic                       sym_start;
  logic signed    [CFO_W-1:0] cfo;
  logic                       cfo_valid;
  logic                       frozen;
  vs_state_e                  state;

  vs_detect #(
      .CFG      (CFG),
      .SMP_T    (vs_smp_t),
      .RES_T    (vs_corr_res_t),
      .RESTART_T(vs_restart_t),
      .CREQ_T   (vs_cordic_req_t),
      .CRSP_T   (vs_cordic_rsp_t),
      .HDR_T    (vs_hdr_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm_i         (arm_i),
      .thresh_i      (thresh_i),
      .smp_i         (smp),
      .clip_i        (clip_i),
      .overrun_i     (overrun_i),
      .res_i         (res),
      .cordic_ready_i(cordic_ready),
      .cordic_rsp_i  (cordic_rsp),
      .run_o         (run),
      .restart_o     (restart),
      .thk_o         (thk),
      .cordic_req_o  (cordic_req),
      .hdr_o         (hdr),
      .det_o         (det),
      .sym_start_o   (sym_start),
      .cfo_o         (cfo),
      .cfo_valid_o   (cfo_valid),
      .frozen_o      (frozen),
      .state_o       (state)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- front end
  // Strobes at least clks_per_sample apart except across an arm pulse; index 0
  // after arm, one more per accepted sample; a one-clock arm pulse.
  logic             arm_q;
  logic [GAP_W-1:0] gap_q;
  logic             fresh_q;
  logic [IDX_W-1:0] next_idx_q;
  logic             accept_any;
  logic             accept_run;

  assign accept_any = smp_valid_i && !arm_i;
  assign accept_run = accept_any && run;

  always_comb begin
    smp       = '0;
    smp.valid = smp_valid_i;
    smp.idx   = next_idx_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q      <= 1'b0;
      gap_q      <= GAP_FULL;
      fresh_q    <= 1'b1;
      next_idx_q <= '0;
    end else begin
      arm_q <= arm_i;
      if (smp_valid_i) gap_q <= GAP_W'(1);
      else if (gap_q != GAP_FULL) gap_q <= gap_q + 1'b1;
      if (arm_i) fresh_q <= 1'b1;
      else if (smp_valid_i) fresh_q <= 1'b0;
      if (arm_i) next_idx_q <= '0;
      else if (accept_any) next_idx_q <= next_idx_q + 1'b1;
    end
  end

  m_arm_one_clock :
  assume property (@(posedge clk) !(arm_q && arm_i));
  m_strobe_spacing :
  assume property (@(posedge clk) !(smp_valid_i && !fresh_q && (gap_q < GAP_FULL)));

  // ---------------------------------------------------------------- scheduler
  // A result in cycle 18 of every running frame, with its index and the
  // configuration the restart commands gave it (section "Restart").
  logic                pend_q;
  logic                pend_fine_q;
  logic [   IDX_W-1:0] pend_idx_q;
  logic                cfg_fine_q;
  logic                first_q;  // no sample accepted since arm
  logic                restart_hit;
  logic                frame_fine;
  logic [LAST_CYCLE:1] cyc_q;
  logic [   IDX_W-1:0] f_idx_q;
  logic                f_fine_q;
  logic [   IDX_W-1:0] end_idx_q;
  logic                end_fine_q;

  assign restart_hit = !first_q && pend_q && (pend_idx_q == next_idx_q);
  assign frame_fine  = first_q ? 1'b0 : (restart_hit ? pend_fine_q : cfg_fine_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= 1'b0;
      pend_fine_q <= 1'b0;
      pend_idx_q  <= '0;
      cfg_fine_q  <= 1'b0;
      first_q     <= 1'b1;
      cyc_q       <= '0;
    end else if (arm_i) begin
      pend_q     <= 1'b0;
      cfg_fine_q <= 1'b0;
      first_q    <= 1'b1;
      cyc_q      <= '0;
    end else begin
      cyc_q <= {cyc_q[LAST_CYCLE-1:1], accept_run};
      if (restart.valid) begin
        pend_q      <= 1'b1;
        pend_fine_q <= restart.fine;
        pend_idx_q  <= restart.at_idx;
      end else if (accept_any && restart_hit) begin
        pend_q <= 1'b0;
      end
      if (accept_any) begin
        cfg_fine_q <= frame_fine;
        first_q    <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_run) begin
      f_idx_q  <= next_idx_q;
      f_fine_q <= frame_fine;
    end
    if (cyc_q[16]) begin
      end_idx_q  <= f_idx_q;
      end_fine_q <= f_fine_q;
    end
  end

  always_comb begin
    res       = res_data_i;
    res.valid = cyc_q[LAST_CYCLE];
    res.idx   = end_idx_q;
    res.fine  = end_fine_q;
  end

  // ---------------------------------------------------------------- CORDIC
  // Ready when idle or answering, never in the flush (arm) clock; an answer with
  // the request's mode 16 clocks after acceptance unless flushed.
  logic [LATENCY-1:0] due_q;
  vs_cordic_mode_e    mode_q;

  assign cordic_ready = !(|due_q[LATENCY-2:0]) && !arm_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) due_q <= '0;
    else if (arm_i) due_q <= '0;
    else due_q <= {due_q[LATENCY-2:0], cordic_req.valid && cordic_ready};
  end

  always_ff @(posedge clk) begin
    if (cordic_req.valid && cordic_ready) mode_q <= cordic_req.mode;
  end

  always_comb begin
    cordic_rsp       = '0;
    cordic_rsp.valid = due_q[LATENCY-1] && !arm_i;
    cordic_rsp.mode  = mode_q;
    cordic_rsp.x     = cordic_x_i;
    cordic_rsp.y     = cordic_y_i;
    cordic_rsp.angle = cordic_angle_i;
  end

  // ---------------------------------------------------------------- properties
  logic             restart_prev_q;
  logic [IDX_W-1:0] last_idx_q;
  logic [IDX_W-1:0] last_idx;
  logic [IDX_W-1:0] lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_prev_q <= 1'b0;
      last_idx_q     <= '0;
    end else begin
      restart_prev_q <= restart.valid;
      if (smp_valid_i) last_idx_q <= next_idx_q;
    end
  end

  assign last_idx = smp_valid_i ? next_idx_q : last_idx_q;
  assign lead     = restart.at_idx - last_idx;

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(state) <= 3'(ST_FROZEN));
  a_det_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      !det || (state == ST_FINE) || (state == ST_ESTIMATE) || (state == ST_POST) || (state == ST_FROZEN));
  a_cfo_valid_states :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfo_valid || (state == ST_POST) || (state == ST_FROZEN));
  a_frozen_state :
  assert property (@(posedge clk) disable iff (!rst_n) frozen == (state == ST_FROZEN));
  a_restart_one_clock :
  assert property (@(posedge clk) disable iff (!rst_n) !(restart.valid && restart_prev_q));
  a_restart_future :
  assert property (@(posedge clk) disable iff (!rst_n)
      !restart.valid || ((lead != '0) && (lead < IDX_HALF)));
  // The CORDIC is asked only when it is ready.
  a_cordic_req_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !(cordic_req.valid && !arm_i && !cordic_ready));

endmodule

// Proof harness of vs_slot_sched: the slot table of the specification ("Sample
// frame and slot table") kept as an independent frame tracker on the ports: RAM
// slots, readout grants, multiplier requests with their operands and accumulate
// commands, frame end; for SymbiYosys. The sample strobe obeys the front end's
// spacing (proved on vs_front); restart commands obey the detector's contract.

module fv_slot_sched
  import vs_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    arm_i,
    input logic                    run_i,
    input vs_smp_t                 smp_i,
    input vs_restart_t             restart_i,
    input logic        [THK_W-1:0] thk_i,
    input logic signed [ACC_W-1:0] r_acc_i,
    input vs_ram_rsp_t             ram_rsp_i,
    input vs_rd_req_t              rd_req_i
);

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  localparam int unsigned LAST_CYCLE = SLOT_RESULT;  // frame cycles 1 .. 18 tracked
  localparam int unsigned GAP_W = 9;
  localparam logic [GAP_W-1:0] GAP_FULL = GAP_W'(CFG.clks_per_sample);
  // Samples since arm and since t0 saturate beyond the longest lag plus window.
  localparam int unsigned CNT_W = $clog2(CFG.fine_lag + CFG.fine_win + 1);
  localparam logic [CNT_W-1:0] CNT_SAT = '1;

  vs_ram_req_t   ram_req;
  vs_mul_req_t   mul_req;
  logic          rd_ready;
  vs_rd_rsp_t    rd_rsp;
  vs_frame_end_t frame_end;

  vs_slot_sched #(
      .CFG      (CFG),
      .SMP_T    (vs_smp_t),
      .RAM_REQ_T(vs_ram_req_t),
      .RAM_RSP_T(vs_ram_rsp_t),
      .MUL_REQ_T(vs_mul_req_t),
      .RD_REQ_T (vs_rd_req_t),
      .RD_RSP_T (vs_rd_rsp_t),
      .RESTART_T(vs_restart_t),
      .FEND_T   (vs_frame_end_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .arm_i      (arm_i),
      .run_i      (run_i),
      .smp_i      (smp_i),
      .restart_i  (restart_i),
      .thk_i      (thk_i),
      .r_acc_i    (r_acc_i),
      .ram_req_o  (ram_req),
      .ram_rsp_i  (ram_rsp_i),
      .mul_req_o  (mul_req),
      .rd_req_i   (rd_req_i),
      .rd_ready_o (rd_ready),
      .rd_rsp_o   (rd_rsp),
      .frame_end_o(frame_end)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- environment
  // Arm pulse one clock long; strobes at least clks_per_sample apart except across
  // an arm pulse (the front end's guarantee); restart commands only after a sample
  // of the capture (they answer results), at most one pending, and its index never
  // that of the sample in its own clock (the detector's contract).
  logic             arm_q;
  logic [GAP_W-1:0] gap_q;
  logic             fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q   <= 1'b0;
      gap_q   <= GAP_FULL;
      fresh_q <= 1'b1;
    end else begin
      arm_q <= arm_i;
      if (smp_i.valid) gap_q <= GAP_W'(1);
      else if (gap_q != GAP_FULL) gap_q <= gap_q + 1'b1;
      if (arm_i) fresh_q <= 1'b1;
      else if (smp_i.valid) fresh_q <= 1'b0;
    end
  end

  m_arm_one_clock :
  assume property (@(posedge clk) !(arm_q && arm_i));
  m_strobe_spacing :
  assume property (@(posedge clk) !(smp_i.valid && !fresh_q && (gap_q < GAP_FULL)));

  // ---------------------------------------------------------------- reference
  // Configuration and pending restart, as the specification's section "Restart"
  // defines them: the arm pulse restarts coarse at the next sample; a command
  // restarts at its index.
  logic             accept_any;  // an accepted sample of this capture
  logic             accept_run;  // ... whose frame runs
  logic             pend_q;
  logic             pend_fine_q;
  logic [IDX_W-1:0] pend_idx_q;
  logic             cfg_fine_q;
  logic [CNT_W-1:0] since_arm_q;  // samples accepted since arm (saturating)
  logic [CNT_W-1:0] since_t0_q;  // samples accepted since t0 (saturating)
  logic             restart;
  logic             frame_fine;
  logic [CNT_W-1:0] frame_since_t0;

  assign accept_any = smp_i.valid && !arm_i;
  assign accept_run = accept_any && run_i;
  assign restart = (since_arm_q == '0) || (pend_q && (pend_idx_q == smp_i.idx));
  assign frame_fine = restart ? ((since_arm_q != '0) && pend_fine_q) : cfg_fine_q;
  assign frame_since_t0 = restart ? '0 : since_t0_q;

  m_restart_after_sample :
  assume property (@(posedge clk) !(restart_i.valid && (since_arm_q == '0)));
  m_restart_one_pending :
  assume property (@(posedge clk) !(restart_i.valid && !arm_i && pend_q));
  m_restart_ahead :
  assume property (@(posedge clk) !(restart_i.valid && smp_i.valid && (restart_i.at_idx == smp_i.idx)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q      <= 1'b0;
      pend_fine_q <= 1'b0;
      pend_idx_q  <= '0;
      cfg_fine_q  <= 1'b0;
      since_arm_q <= '0;
      since_t0_q  <= '0;
    end else if (arm_i) begin
      pend_q      <= 1'b0;
      cfg_fine_q  <= 1'b0;
      since_arm_q <= '0;
      since_t0_q  <= '0;
    end else begin
      if (restart_i.valid) begin
        pend_q      <= 1'b1;
        pend_fine_q <= restart_i.fine;
        pend_idx_q  <= restart_i.at_idx;
      end else if (accept_any && restart && (since_arm_q != '0)) begin
        pend_q <= 1'b0;
      end
      if (accept_any) begin
        cfg_fine_q  <= frame_fine;
        since_arm_q <= (since_arm_q == CNT_SAT) ? since_arm_q : since_arm_q + 1'b1;
        since_t0_q  <= (frame_since_t0 == CNT_SAT) ? frame_since_t0 : frame_since_t0 + 1'b1;
      end
    end
  end

  // Frame tracker: cyc_q[c] is set while a running frame is in frame cycle c.
  logic [LAST_CYCLE:1] cyc_q;
  logic [LAST_CYCLE:0] cyc;  // with cycle 0, the frame presented now

  assign cyc = {cyc_q, accept_run};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cyc_q <= '0;
    else if (arm_i) cyc_q <= '0;
    else cyc_q <= cyc[LAST_CYCLE-1:0];
  end

  // The frame's context and operands, captured as the table says.
  logic        [   IDX_W-1:0] f_idx_q;
  logic                       f_fine_q;
  logic                       f_restart_q;
  logic                       f_mask_a_q;  // x[n-L] older than the arm point
  logic                       f_mask_c_q;  // x[n-W-L] older than the arm point
  logic                       f_leave_p_q;  // n - W >= t0
  logic                       f_leave_r_q;  // n - WR >= t0
  logic signed [SAMPLE_W-1:0] s_i_q;
  logic signed [SAMPLE_W-1:0] s_q_q;
  logic        [  WORD_W-1:0] a_word_q;
  logic        [  WORD_W-1:0] b_word_q;
  logic        [  WORD_W-1:0] c_word_q;

  function automatic int unsigned lag_of(logic fine);
    return fine ? CFG.fine_lag : CFG.short_len;
  endfunction
  function automatic int unsigned win_of(logic fine);
    return fine ? CFG.fine_win : CFG.short_len;
  endfunction
  function automatic int unsigned wr_of(logic fine);
    return fine ? CFG.fine_win : 2 * CFG.short_len;
  endfunction

  always_ff @(posedge clk) begin
    if (accept_run) begin
      f_idx_q     <= smp_i.idx;
      f_fine_q    <= frame_fine;
      f_restart_q <= restart;
      f_mask_a_q  <= 32'(since_arm_q) < lag_of(frame_fine);
      f_mask_c_q  <= 32'(since_arm_q) < lag_of(frame_fine) + win_of(frame_fine);
      f_leave_p_q <= 32'(frame_since_t0) >= win_of(frame_fine);
      f_leave_r_q <= 32'(frame_since_t0) >= wr_of(frame_fine);
      s_i_q       <= smp_i.i;
      s_q_q       <= smp_i.q;
    end
    // Read data come back in the clock after their RAM slot.
    if (cyc_q[2]) a_word_q <= ram_rsp_i.rdata;
    if (cyc_q[3]) b_word_q <= ram_rsp_i.rdata;
    if (cyc_q[4]) c_word_q <= ram_rsp_i.rdata;
  end

  // ---------------------------------------------------------------- RAM port
  logic              grant;
  logic              grant_q;
  logic [ADDR_W-1:0] grant_addr_q;
  logic              grant_d2_q;  // granted two clocks ago, no arm since
  logic [ADDR_W-1:0] f_addr;

  assign grant  = rd_req_i.valid && rd_ready;
  assign f_addr = f_idx_q[ADDR_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q    <= 1'b0;
      grant_d2_q <= 1'b0;
    end else begin
      grant_q    <= grant && !arm_i;
      grant_d2_q <= grant_q && !arm_i;
    end
  end

  always_ff @(posedge clk) begin
    grant_addr_q <= rd_req_i.addr;
  end

  // One RAM access per clock: table slots of frames in flight and readout reads
  // never meet, and the port carries exactly them.
  a_one_ram_access :
  assert property (@(posedge clk) disable iff (!rst_n) $countones({cyc_q[4:1], grant_q}) <= 1);
  a_ram_only_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n) ram_req.valid == ((|cyc_q[4:1]) || grant_q));
  a_ram_read_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cyc_q[1] || (!ram_req.write && (ram_req.addr == f_addr - ADDR_W'(lag_of(
      f_fine_q
  )))));
  a_ram_read_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cyc_q[2] || (!ram_req.write && (ram_req.addr == f_addr - ADDR_W'(win_of(
      f_fine_q
  )))));
  a_ram_read_c :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cyc_q[3] || (!ram_req.write && (ram_req.addr ==
      f_addr - ADDR_W'(lag_of(
      f_fine_q
  ) + win_of(
      f_fine_q
  )))));
  a_ram_write_s :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cyc_q[4] || (ram_req.write && (ram_req.addr == f_addr) && (ram_req.wdata == {s_q_q, s_i_q})));
  // Readout grants only in free slots: ready exactly when the next clock has no
  // table RAM slot (and not in the arm clock); the read is the next access and its
  // data come back one clock later.
  a_ready_in_free_slots :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ready == (!arm_i && !(|cyc[3:0])));
  a_grant_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !grant_q || (!ram_req.write && (ram_req.addr == grant_addr_q)));
  a_grant_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_rsp.valid == grant_d2_q) && (!rd_rsp.valid || (rd_rsp.data == ram_rsp_i.rdata)));

  // ---------------------------------------------------------------- multiplier port
  // The table's multiplier column: operands, accumulator, sign, load rule and
  // leaving-term condition of every slot, from the specification.
  typedef enum logic [1:0] {
    LD_NO,
    LD_RESTART,
    LD_ALWAYS
  } ld_e;
  typedef struct packed {
    vs_acc_sel_e sel;
    logic        negate;
    ld_e         load;
    logic        leave_p;
    logic        leave_r;
  } slot_t;

  function automatic slot_t slot_of(int unsigned m);
    case (m)
      2: return '{ACC_R, 1'b0, LD_RESTART, 1'b0, 1'b0};
      3: return '{ACC_R, 1'b0, LD_NO, 1'b0, 1'b0};
      4: return '{ACC_PRE, 1'b0, LD_RESTART, 1'b0, 1'b0};
      5: return '{ACC_PRE, 1'b0, LD_NO, 1'b0, 1'b0};
      6: return '{ACC_PIM, 1'b0, LD_RESTART, 1'b0, 1'b0};
      7: return '{ACC_PIM, 1'b1, LD_NO, 1'b0, 1'b0};
      8: return '{ACC_R, 1'b1, LD_NO, 1'b0, 1'b1};
      9: return '{ACC_R, 1'b1, LD_NO, 1'b0, 1'b1};
      10: return '{ACC_PRE, 1'b1, LD_NO, 1'b1, 1'b0};
      11: return '{ACC_PRE, 1'b1, LD_NO, 1'b1, 1'b0};
      12: return '{ACC_PIM, 1'b1, LD_NO, 1'b1, 1'b0};
      13: return '{ACC_PIM, 1'b0, LD_NO, 1'b1, 1'b0};
      14: return '{ACC_TH, 1'b0, LD_ALWAYS, 1'b0, 1'b0};
      default: return '{ACC_TH, 1'b0, LD_NO, 1'b0, 1'b0};
    endcase
  endfunction

  typedef logic signed [SAMPLE_W-1:0] opd_t;

  // Operands of slot m, selected in the clock before it (m - 1).
  logic [RSC_W-1:0] r_scaled;
  opd_t op_a_i;
  opd_t op_a_q;
  opd_t op_b_i;
  opd_t op_b_q;
  opd_t op_c_i;
  opd_t op_c_q;
  opd_t op_e_i;
  opd_t op_e_q;
  opd_t op_thk;
  opd_t op_rc2;
  opd_t op_rc1;
  opd_t op_rc0;

  assign r_scaled = f_fine_q ? RSC_W'($unsigned(r_acc_i) >> FINE_SHIFT) : r_acc_i[RSC_W-1:0];
  assign op_a_i   = f_mask_a_q ? '0 : opd_t'(a_word_q[SAMPLE_W-1:0]);
  assign op_a_q   = f_mask_a_q ? '0 : opd_t'(a_word_q[WORD_W-1:SAMPLE_W]);
  assign op_b_i   = opd_t'(b_word_q[SAMPLE_W-1:0]);
  assign op_b_q   = opd_t'(b_word_q[WORD_W-1:SAMPLE_W]);
  assign op_c_i   = f_mask_c_q ? '0 : opd_t'(c_word_q[SAMPLE_W-1:0]);
  assign op_c_q   = f_mask_c_q ? '0 : opd_t'(c_word_q[WORD_W-1:SAMPLE_W]);
  assign op_e_i   = f_fine_q ? op_b_i : op_c_i;
  assign op_e_q   = f_fine_q ? op_b_q : op_c_q;
  assign op_thk   = opd_t'({1'b0, thk_i});
  assign op_rc2   = opd_t'(r_scaled[RSC_W-1:22]);
  assign op_rc1   = opd_t'(r_scaled[21:11]);
  assign op_rc0   = opd_t'(r_scaled[10:0]);

  function automatic logic [2*SAMPLE_W-1:0] opds_of(int unsigned m);
    case (m)
      2: return {s_i_q, s_i_q};
      3: return {s_q_q, s_q_q};
      4: return {s_i_q, op_a_i};
      5: return {s_q_q, op_a_q};
      6: return {s_q_q, op_a_i};
      7: return {s_i_q, op_a_q};
      8: return {op_e_i, op_e_i};
      9: return {op_e_q, op_e_q};
      10: return {op_b_i, op_c_i};
      11: return {op_b_q, op_c_q};
      12: return {op_b_q, op_c_i};
      13: return {op_b_i, op_c_q};
      14: return {op_thk, op_rc2};
      15: return {op_thk, op_rc1};
      default: return {op_thk, op_rc0};
    endcase
  endfunction

  // Expected request of the next clock, formed from the frame in cycle m - 1.
  logic                         exp_valid_d;
  vs_acc_cmd_t                  exp_tag_d;
  logic        [2*SAMPLE_W-1:0] exp_opds_d;
  logic                         exp_valid_q;
  vs_acc_cmd_t                  exp_tag_q;
  logic        [2*SAMPLE_W-1:0] exp_opds_q;

  always_comb begin
    slot_t slot;
    exp_valid_d = 1'b0;
    exp_tag_d   = '0;
    exp_opds_d  = '0;
    for (int unsigned m = 2; m <= 16; m++) begin
      if (cyc_q[m-1]) begin
        slot             = slot_of(m);
        exp_valid_d      = 1'b1;
        exp_opds_d       = opds_of(m);
        exp_tag_d.sel    = slot.sel;
        exp_tag_d.negate = slot.negate;
        exp_tag_d.load   = (slot.load == LD_ALWAYS) || ((slot.load == LD_RESTART) && f_restart_q);
        exp_tag_d.valid  = !(slot.leave_p && !f_leave_p_q) && !(slot.leave_r && !f_leave_r_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) exp_valid_q <= 1'b0;
    else exp_valid_q <= exp_valid_d && !arm_i;
  end

  always_ff @(posedge clk) begin
    exp_tag_q  <= exp_tag_d;
    exp_opds_q <= exp_opds_d;
  end

  // Products only in their table slots, each with its accumulate command; the
  // operands of every product that is accumulated are the table's.
  a_one_product :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(cyc_q[16:2]) <= 1);
  a_mul_only_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n) mul_req.valid == exp_valid_q);
  a_mul_command :
  assert property (@(posedge clk) disable iff (!rst_n)
      !mul_req.valid || (mul_req.tag == exp_tag_q));
  a_mul_operands :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(mul_req.valid && mul_req.tag.valid) || ({mul_req.a, mul_req.b} == exp_opds_q)
      || ({mul_req.b, mul_req.a} == exp_opds_q));

  // ---------------------------------------------------------------- frame end
  // The next frame may start in cycle 16: keep the index and configuration apart.
  logic [IDX_W-1:0] end_idx_q;
  logic             end_fine_q;

  always_ff @(posedge clk) begin
    if (cyc_q[16]) begin
      end_idx_q  <= f_idx_q;
      end_fine_q <= f_fine_q;
    end
  end

  a_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frame_end.valid == cyc_q[LAST_CYCLE])
      && (!frame_end.valid || ((frame_end.idx == end_idx_q) && (frame_end.fine == end_fine_q))));

  // ---------------------------------------------------------------- strengthening
  // Invariants on the unit's own state that make the properties inductive: its
  // frame pipeline, configuration, pending restart and fill counters agree with
  // the reference, and a frame in flight has the strobe spacing behind it.
  a_inv_stage :
  assert property (@(posedge clk) disable iff (!rst_n) dut.stage_q == cyc_q[LAST_CYCLE-1:1]);
  a_inv_config :
  assert property (@(posedge clk) disable iff (!rst_n) dut.cfg_fine_q == cfg_fine_q);
  a_inv_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (dut.pending_valid_q == pend_q)
      && (!pend_q || ((dut.pending_idx_q == pend_idx_q) && (dut.pending_fine_q == pend_fine_q))));
  a_inv_pending_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !(pend_q && (since_arm_q == '0)));
  a_inv_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dut.since_arm_q == since_arm_q) && (dut.since_t0_q == since_t0_q));
  for (genvar c = 1; c <= 16; c++) begin : g_spacing
    a_inv_spacing :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cyc_q[c] || (!fresh_q && (32'(gap_q) == c)));
  end

endmodule

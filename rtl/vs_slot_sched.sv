// vs_slot_sched: the 16-slot scheduler. Each running sample frame issues the three
// delayed ring reads and the sample write, captures the operands, and drives the
// shared multiplier with the products and accumulate tags of the slot table; free
// RAM clocks serve the readout (specification, "Sample frame and slot table").

module vs_slot_sched
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG = VS_CFG_DEFAULT,
    parameter type SMP_T = vs_smp_t,
    parameter type RAM_REQ_T = vs_ram_req_t,
    parameter type RAM_RSP_T = vs_ram_rsp_t,
    parameter type MUL_REQ_T = vs_mul_req_t,
    parameter type RD_REQ_T = vs_rd_req_t,
    parameter type RD_RSP_T = vs_rd_rsp_t,
    parameter type RESTART_T = vs_restart_t,
    parameter type FEND_T = vs_frame_end_t
) (
    input  logic                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                    arm_i,
    input  logic                    run_i,
    input  SMP_T                    smp_i,
    input  RESTART_T                restart_i,
    input  logic        [THK_W-1:0] thk_i,
    input  logic signed [ACC_W-1:0] r_acc_i,
    output RAM_REQ_T                ram_req_o,
    input  RAM_RSP_T                ram_rsp_i,
    output MUL_REQ_T                mul_req_o,
    input  RD_REQ_T                 rd_req_i,
    output logic                    rd_ready_o,
    output RD_RSP_T                 rd_rsp_o,
    output FEND_T                   frame_end_o
);

  // ---------------------------------------------------------------- slot table
  // RAM slots (frame cycle in which the request register drives the ring).
  localparam int unsigned SLOT_RD_A = 1;
  localparam int unsigned SLOT_RD_B = 2;
  localparam int unsigned SLOT_RD_C = 3;
  localparam int unsigned SLOT_WR = 4;
  // Multiplier slots (frame cycle in which the request register drives vs_mul).
  localparam int unsigned MUL_FIRST = 2;
  localparam int unsigned MUL_R_LEAVE = 8;  // E.I*E.I, then E.Q*E.Q in slot 9
  localparam int unsigned MUL_LAST = 16;
  // Frame cycles tracked by the stage shift register: 1 .. 17; the frame end flop
  // loads in 17 and is valid in cycle 18.
  localparam int unsigned LAST_STAGE = SLOT_RESULT - 1;
  // The frame context is read up to the operand selection of the last multiplier
  // slot; a new frame may overwrite it from cycle 16 on.
  localparam int unsigned CTX_LAST_READ = MUL_LAST - 1;

  // Saturating fill counters: they only need to tell whether a count has reached
  // the largest lag plus window, or energy window, of either configuration.
  localparam int unsigned COARSE_LW = CFG.short_len + CFG.short_len;
  localparam int unsigned FINE_LW = CFG.fine_lag + CFG.fine_win;
  localparam int unsigned LW_MAX = (COARSE_LW > FINE_LW) ? COARSE_LW : FINE_LW;
  localparam int unsigned COARSE_WR_LEN = wr_coarse(CFG);
  localparam int unsigned FINE_WR_LEN = wr_fine(CFG);
  localparam int unsigned WR_MAX = (COARSE_WR_LEN > FINE_WR_LEN) ? COARSE_WR_LEN : FINE_WR_LEN;
  localparam int unsigned FILL_MAX = (LW_MAX > WR_MAX) ? LW_MAX : WR_MAX;
  localparam int unsigned FILL_W = $clog2(FILL_MAX + 1);
  localparam logic [FILL_W-1:0] COARSE_LAG = FILL_W'(CFG.short_len);
  localparam logic [FILL_W-1:0] COARSE_WIN = FILL_W'(CFG.short_len);
  localparam logic [FILL_W-1:0] COARSE_WR = FILL_W'(COARSE_WR_LEN);
  localparam logic [FILL_W-1:0] FINE_LAG = FILL_W'(CFG.fine_lag);
  localparam logic [FILL_W-1:0] FINE_WIN = FILL_W'(CFG.fine_win);
  localparam logic [FILL_W-1:0] FINE_WR = FILL_W'(FINE_WR_LEN);
  localparam logic [FILL_W-1:0] FILL_SAT = '1;

  // Ring address offsets of the lagged operands (mod depth); a ring of fewer than
  // 2^ADDR_W samples (a power of two) sees only its own address bits.
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'(CFG.depth - 1);
  localparam logic [ADDR_W-1:0] COARSE_LAG_ADDR = ADDR_W'(CFG.short_len);
  localparam logic [ADDR_W-1:0] COARSE_WIN_ADDR = ADDR_W'(CFG.short_len);
  localparam logic [ADDR_W-1:0] COARSE_LW_ADDR = ADDR_W'(COARSE_LW);
  localparam logic [ADDR_W-1:0] FINE_LAG_ADDR = ADDR_W'(CFG.fine_lag);
  localparam logic [ADDR_W-1:0] FINE_WIN_ADDR = ADDR_W'(CFG.fine_win);
  localparam logic [ADDR_W-1:0] FINE_LW_ADDR = ADDR_W'(FINE_LW);

  // Multiplier operand sources.
  typedef enum logic [3:0] {
    OPD_S_I = 4'd0,
    OPD_S_Q = 4'd1,
    OPD_A_I = 4'd2,
    OPD_A_Q = 4'd3,
    OPD_B_I = 4'd4,
    OPD_B_Q = 4'd5,
    OPD_C_I = 4'd6,
    OPD_C_Q = 4'd7,
    OPD_THK = 4'd8,
    OPD_RC2 = 4'd9,
    OPD_RC1 = 4'd10,
    OPD_RC0 = 4'd11,
    OPD_E_I = 4'd12,
    OPD_E_Q = 4'd13
  } opd_e;

  // When a product replaces its accumulator instead of adding to it.
  typedef enum logic [1:0] {
    LOAD_NEVER   = 2'd0,
    LOAD_RESTART = 2'd1,
    LOAD_ALWAYS  = 2'd2
  } load_e;

  // Which window a product leaves: P's (accumulated only if n - W >= t0) or R's
  // (only if n - WR >= t0).
  typedef enum logic [1:0] {
    LEAVE_NONE = 2'd0,
    LEAVE_P    = 2'd1,
    LEAVE_R    = 2'd2
  } leave_e;

  typedef struct packed {
    opd_e        opd_a;
    opd_e        opd_b;
    vs_acc_sel_e sel;
    logic        negate;
    load_e       load;
    leave_e      leave;
  } mul_slot_t;

  // The multiplier column of the slot table, indexed by multiplier slot.
  localparam mul_slot_t MUL_TABLE[MUL_FIRST:MUL_LAST] = '{
      '{OPD_S_I, OPD_S_I, ACC_R, 1'b0, LOAD_RESTART, LEAVE_NONE},  //  2: R   += S.I*S.I
      '{OPD_S_Q, OPD_S_Q, ACC_R, 1'b0, LOAD_NEVER, LEAVE_NONE},  //  3: R   += S.Q*S.Q
      '{OPD_S_I, OPD_A_I, ACC_PRE, 1'b0, LOAD_RESTART, LEAVE_NONE},  //  4: Pre += S.I*A.I
      '{OPD_S_Q, OPD_A_Q, ACC_PRE, 1'b0, LOAD_NEVER, LEAVE_NONE},  //  5: Pre += S.Q*A.Q
      '{OPD_S_Q, OPD_A_I, ACC_PIM, 1'b0, LOAD_RESTART, LEAVE_NONE},  //  6: Pim += S.Q*A.I
      '{OPD_S_I, OPD_A_Q, ACC_PIM, 1'b1, LOAD_NEVER, LEAVE_NONE},  //  7: Pim -= S.I*A.Q
      '{OPD_E_I, OPD_E_I, ACC_R, 1'b1, LOAD_NEVER, LEAVE_R},  //  8: R   -= E.I*E.I
      '{OPD_E_Q, OPD_E_Q, ACC_R, 1'b1, LOAD_NEVER, LEAVE_R},  //  9: R   -= E.Q*E.Q
      '{OPD_B_I, OPD_C_I, ACC_PRE, 1'b1, LOAD_NEVER, LEAVE_P},  // 10: Pre -= B.I*C.I
      '{OPD_B_Q, OPD_C_Q, ACC_PRE, 1'b1, LOAD_NEVER, LEAVE_P},  // 11: Pre -= B.Q*C.Q
      '{OPD_B_Q, OPD_C_I, ACC_PIM, 1'b1, LOAD_NEVER, LEAVE_P},  // 12: Pim -= B.Q*C.I
      '{OPD_B_I, OPD_C_Q, ACC_PIM, 1'b0, LOAD_NEVER, LEAVE_P},  // 13: Pim += B.I*C.Q
      '{OPD_THK, OPD_RC2, ACC_TH, 1'b0, LOAD_ALWAYS, LEAVE_NONE},  // 14: TH   = thK*Rc2
      '{OPD_THK, OPD_RC1, ACC_TH, 1'b0, LOAD_NEVER, LEAVE_NONE},  // 15: TH   = TH<<11 + thK*Rc1
      '{OPD_THK, OPD_RC0, ACC_TH, 1'b0, LOAD_NEVER, LEAVE_NONE}  // 16: TH   = TH<<11 + thK*Rc0
  };

  // What the RAM request of a clock was, to route its read data one clock later.
  typedef enum logic [2:0] {
    DEST_NONE = 3'd0,
    DEST_A    = 3'd1,
    DEST_B    = 3'd2,
    DEST_C    = 3'd3,
    DEST_RD   = 3'd4
  } ram_dest_e;

  // The operands a multiplier slot may select, masks applied.
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] s_i;
    logic signed [SAMPLE_W-1:0] s_q;
    logic signed [SAMPLE_W-1:0] a_i;
    logic signed [SAMPLE_W-1:0] a_q;
    logic signed [SAMPLE_W-1:0] b_i;
    logic signed [SAMPLE_W-1:0] b_q;
    logic signed [SAMPLE_W-1:0] c_i;
    logic signed [SAMPLE_W-1:0] c_q;
    logic signed [SAMPLE_W-1:0] e_i;
    logic signed [SAMPLE_W-1:0] e_q;
    logic signed [SAMPLE_W-1:0] thk;
    logic signed [SAMPLE_W-1:0] rc2;
    logic signed [SAMPLE_W-1:0] rc1;
    logic signed [SAMPLE_W-1:0] rc0;
  } opd_set_t;

  function automatic logic signed [SAMPLE_W-1:0] pick_operand(opd_e src, opd_set_t ops);
    logic signed [SAMPLE_W-1:0] value;
    case (src)
      OPD_S_I: value = ops.s_i;
      OPD_S_Q: value = ops.s_q;
      OPD_A_I: value = ops.a_i;
      OPD_A_Q: value = ops.a_q;
      OPD_B_I: value = ops.b_i;
      OPD_B_Q: value = ops.b_q;
      OPD_C_I: value = ops.c_i;
      OPD_C_Q: value = ops.c_q;
      OPD_E_I: value = ops.e_i;
      OPD_E_Q: value = ops.e_q;
      OPD_THK: value = ops.thk;
      OPD_RC2: value = ops.rc2;
      OPD_RC1: value = ops.rc1;
      OPD_RC0: value = ops.rc0;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic logic [FILL_W-1:0] sat_inc(logic [FILL_W-1:0] count);
    return (count == FILL_SAT) ? count : count + 1'b1;
  endfunction

  // ---------------------------------------------------------------- state
  // Frame pipeline: stage_q[c] is set while a running frame is in frame cycle c.
  logic        [LAST_STAGE:1] stage_q;

  // Configuration, pending restart and fill counters.
  logic                       cfg_fine_q;
  logic                       pending_valid_q;
  logic                       pending_fine_q;
  logic        [   IDX_W-1:0] pending_idx_q;
  logic        [  FILL_W-1:0] since_arm_q;
  logic        [  FILL_W-1:0] since_t0_q;

  // Context of the frame in cycles 1 .. 15.
  logic        [   IDX_W-1:0] ctx_idx_q;
  logic                       ctx_fine_q;
  logic                       ctx_load_q;
  logic                       ctx_mask_a_q;
  logic                       ctx_mask_c_q;
  logic                       ctx_leave_q;  // P's leaving terms: n - W >= t0
  logic                       ctx_leave_r_q;  // R's leaving term: n - WR >= t0

  // Operand registers.
  logic signed [SAMPLE_W-1:0] s_i_q;
  logic signed [SAMPLE_W-1:0] s_q_q;
  logic        [  WORD_W-1:0] a_word_q;
  logic        [  WORD_W-1:0] b_word_q;
  logic        [  WORD_W-1:0] c_word_q;

  // RAM request register and the routing of its read data.
  logic                       ram_valid_q;
  logic                       ram_write_q;
  logic        [  ADDR_W-1:0] ram_addr_q;
  logic        [  WORD_W-1:0] ram_wdata_q;
  ram_dest_e                  ram_dest_q;
  ram_dest_e                  rsp_dest_q;

  // Multiplier request register.
  logic                       mul_valid_q;
  logic signed [SAMPLE_W-1:0] mul_a_q;
  logic signed [SAMPLE_W-1:0] mul_b_q;
  vs_acc_cmd_t                mul_tag_q;

  // Frame end strobe.
  logic                       fend_valid_q;
  logic        [   IDX_W-1:0] fend_idx_q;
  logic                       fend_fine_q;

  // ---------------------------------------------------------------- acceptance
  logic                       accept_any;  // an accepted sample (counted, indexed)
  logic                       accept_now;  // an accepted sample whose frame runs
  logic                       first_since_arm;
  logic                       pending_hit;
  logic                       restart_now;
  logic                       frame_fine;
  logic        [  FILL_W-1:0] frame_since_t0;
  logic        [  FILL_W-1:0] frame_lag;
  logic        [  FILL_W-1:0] frame_win;
  logic        [  FILL_W-1:0] frame_lag_win;
  logic        [  FILL_W-1:0] frame_wr;
  logic        [  ADDR_W-1:0] frame_lag_addr;

  // A strobe in the arm-pulse clock belongs to the capture the arm cancels.
  assign accept_any = smp_i.valid && !arm_i;
  assign accept_now = accept_any && run_i;
  // The first sample after the arm pulse restarts the sums at t0 = 0, coarse.
  assign first_since_arm = (since_arm_q == '0);
  assign pending_hit = pending_valid_q && (pending_idx_q == smp_i.idx);
  assign restart_now = first_since_arm || pending_hit;
  assign frame_fine = restart_now ? (pending_fine_q && !first_since_arm) : cfg_fine_q;
  assign frame_since_t0 = restart_now ? '0 : since_t0_q;
  assign frame_lag = frame_fine ? FINE_LAG : COARSE_LAG;
  assign frame_win = frame_fine ? FINE_WIN : COARSE_WIN;
  assign frame_lag_win = frame_lag + frame_win;
  assign frame_wr = frame_fine ? FINE_WR : COARSE_WR;
  assign frame_lag_addr = frame_fine ? FINE_LAG_ADDR : COARSE_LAG_ADDR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= '0;
    end else if (arm_i) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[LAST_STAGE-1:1], accept_now};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_fine_q  <= 1'b0;
      since_arm_q <= '0;
      since_t0_q  <= '0;
    end else if (arm_i) begin
      cfg_fine_q  <= 1'b0;
      since_arm_q <= '0;
      since_t0_q  <= '0;
    end else if (accept_any) begin
      cfg_fine_q  <= frame_fine;
      since_arm_q <= sat_inc(since_arm_q);
      since_t0_q  <= sat_inc(frame_since_t0);
    end
  end

  // One pending restart. The detector sends the next command only after this one
  // has applied (its next decision is on result t0 or later); see the assertions.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
      pending_fine_q  <= 1'b0;
      pending_idx_q   <= '0;
    end else if (arm_i) begin
      pending_valid_q <= 1'b0;
      pending_fine_q  <= 1'b0;
      pending_idx_q   <= '0;
    end else if (restart_i.valid) begin
      pending_valid_q <= 1'b1;
      pending_fine_q  <= restart_i.fine;
      pending_idx_q   <= restart_i.at_idx;
    end else if (accept_any && pending_hit) begin
      pending_valid_q <= 1'b0;
    end
  end

  // Frame context, written at the end of cycle 0 of a running frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_fine_q <= 1'b0;
      ctx_load_q <= 1'b0;
      ctx_mask_a_q <= 1'b0;
      ctx_mask_c_q <= 1'b0;
      ctx_leave_q <= 1'b0;
      ctx_leave_r_q <= 1'b0;
    end else if (accept_now) begin
      ctx_fine_q <= frame_fine;
      ctx_load_q <= restart_now;
      ctx_mask_a_q <= (since_arm_q < frame_lag);
      ctx_mask_c_q <= (since_arm_q < frame_lag_win);
      ctx_leave_q <= (frame_since_t0 >= frame_win);
      ctx_leave_r_q <= (frame_since_t0 >= frame_wr);
    end
  end

  always_ff @(posedge clk) begin
    if (accept_now) begin
      ctx_idx_q <= smp_i.idx;
      s_i_q     <= smp_i.i;
      s_q_q     <= smp_i.q;
    end
  end

  // ---------------------------------------------------------------- RAM port
  logic                   rd_grant;
  logic                   ram_load;
  logic                   ram_write_d;
  logic      [ADDR_W-1:0] ram_addr_d;
  ram_dest_e              ram_dest_d;
  logic      [ADDR_W-1:0] ctx_addr;
  logic                   table_slot_next;

  assign ctx_addr = ctx_idx_q[ADDR_W-1:0] & ADDR_MASK;
  // Frames now in cycles 0 .. 3 own the RAM in the next clock (slots 1 .. 4).
  assign table_slot_next = accept_now || (|stage_q[SLOT_WR-1:SLOT_RD_A]);
  assign rd_ready_o = !arm_i && !table_slot_next;
  assign rd_grant = rd_req_i.valid && rd_ready_o;

  always_comb begin
    ram_load    = 1'b1;
    ram_write_d = 1'b0;
    ram_dest_d  = DEST_NONE;
    ram_addr_d  = ctx_addr;
    if (accept_now) begin
      ram_dest_d = DEST_A;
      ram_addr_d = (smp_i.idx[ADDR_W-1:0] - frame_lag_addr) & ADDR_MASK;
    end else if (stage_q[SLOT_RD_B-1]) begin
      ram_dest_d = DEST_B;
      ram_addr_d = (ctx_addr - (ctx_fine_q ? FINE_WIN_ADDR : COARSE_WIN_ADDR)) & ADDR_MASK;
    end else if (stage_q[SLOT_RD_C-1]) begin
      ram_dest_d = DEST_C;
      ram_addr_d = (ctx_addr - (ctx_fine_q ? FINE_LW_ADDR : COARSE_LW_ADDR)) & ADDR_MASK;
    end else if (stage_q[SLOT_WR-1]) begin
      ram_write_d = 1'b1;
    end else if (rd_grant) begin
      ram_dest_d = DEST_RD;
      ram_addr_d = rd_req_i.addr;
    end else begin
      ram_load = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_valid_q <= 1'b0;
      ram_write_q <= 1'b0;
      ram_dest_q  <= DEST_NONE;
      rsp_dest_q  <= DEST_NONE;
    end else if (arm_i) begin
      ram_valid_q <= 1'b0;
      ram_write_q <= 1'b0;
      ram_dest_q  <= DEST_NONE;
      rsp_dest_q  <= DEST_NONE;
    end else begin
      ram_valid_q <= ram_load;
      ram_write_q <= ram_write_d;
      ram_dest_q  <= ram_dest_d;
      rsp_dest_q  <= ram_dest_q;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_load) begin
      ram_addr_q <= ram_addr_d;
    end
    if (stage_q[SLOT_WR-1]) begin
      ram_wdata_q <= {s_q_q, s_i_q};
    end
  end

  always_comb begin
    ram_req_o       = '0;
    ram_req_o.valid = ram_valid_q;
    ram_req_o.write = ram_write_q;
    ram_req_o.addr  = ram_addr_q;
    ram_req_o.wdata = ram_wdata_q;
  end

  // Read data go straight from the ring (through its lane mux) into the operand
  // registers; the readout captures its own data.
  always_ff @(posedge clk) begin
    if (rsp_dest_q == DEST_A) begin
      a_word_q <= ram_rsp_i.rdata;
    end
    if (rsp_dest_q == DEST_B) begin
      b_word_q <= ram_rsp_i.rdata;
    end
    if (rsp_dest_q == DEST_C) begin
      c_word_q <= ram_rsp_i.rdata;
    end
  end

  always_comb begin
    rd_rsp_o       = '0;
    rd_rsp_o.valid = (rsp_dest_q == DEST_RD);
    rd_rsp_o.data  = ram_rsp_i.rdata;
  end

  // ---------------------------------------------------------------- multiplier port
  logic                    slot_any;
  mul_slot_t               slot_entry;
  logic        [RSC_W-1:0] r_scaled;
  opd_set_t                operands;
  vs_acc_cmd_t             tag_d;

  // Operands are selected in the clock before their multiplier slot.
  always_comb begin
    slot_any   = 1'b0;
    slot_entry = MUL_TABLE[MUL_FIRST];
    for (int unsigned m = MUL_FIRST; m <= MUL_LAST; m++) begin
      if (stage_q[m-1]) begin
        slot_any   = 1'b1;
        slot_entry = MUL_TABLE[m];
      end
    end
  end

  // R(n) is in the accumulator from cycle 11 to 19; its chunks are read in 13 .. 15.
  assign r_scaled = ctx_fine_q ? r_acc_i[FINE_SHIFT+:RSC_W] : r_acc_i[RSC_W-1:0];

  // A lagged operand older than the arm point multiplies as zero.
  localparam logic signed [SAMPLE_W-1:0] OPD_ZERO = '0;

  always_comb begin
    operands.s_i = s_i_q;
    operands.s_q = s_q_q;
    operands.a_i = ctx_mask_a_q ? OPD_ZERO : $signed(a_word_q[SAMPLE_W-1:0]);
    operands.a_q = ctx_mask_a_q ? OPD_ZERO : $signed(a_word_q[WORD_W-1:SAMPLE_W]);
    operands.b_i = $signed(b_word_q[SAMPLE_W-1:0]);
    operands.b_q = $signed(b_word_q[WORD_W-1:SAMPLE_W]);
    operands.c_i = ctx_mask_c_q ? OPD_ZERO : $signed(c_word_q[SAMPLE_W-1:0]);
    operands.c_q = ctx_mask_c_q ? OPD_ZERO : $signed(c_word_q[WORD_W-1:SAMPLE_W]);
    // R's leaving sample x[n-WR]: C (x[n-W-L]) coarse, B (x[n-W]) fine. Its term is
    // only accumulated once n - WR >= t0 >= 0, where neither is masked.
    operands.e_i = ctx_fine_q ? operands.b_i : operands.c_i;
    operands.e_q = ctx_fine_q ? operands.b_q : operands.c_q;
    operands.thk = $signed(SAMPLE_W'(thk_i));
    operands.rc2 = $signed(SAMPLE_W'(r_scaled[RSC_W-1:2*CHUNK_W]));
    operands.rc1 = $signed(SAMPLE_W'(r_scaled[CHUNK_W+:CHUNK_W]));
    operands.rc0 = $signed(SAMPLE_W'(r_scaled[0+:CHUNK_W]));
  end

  always_comb begin
    tag_d = '0;
    case (slot_entry.leave)
      LEAVE_P: tag_d.valid = ctx_leave_q;
      LEAVE_R: tag_d.valid = ctx_leave_r_q;
      LEAVE_NONE: tag_d.valid = 1'b1;
      default: tag_d.valid = 1'b1;
    endcase
    tag_d.sel = slot_entry.sel;
    tag_d.negate = slot_entry.negate;
    tag_d.load   = (slot_entry.load == LOAD_ALWAYS) || ((slot_entry.load == LOAD_RESTART) && ctx_load_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_q <= 1'b0;
      mul_tag_q   <= '0;
    end else if (arm_i || !slot_any) begin
      mul_valid_q <= 1'b0;
      mul_tag_q   <= '0;
    end else begin
      mul_valid_q <= 1'b1;
      mul_tag_q   <= tag_d;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_any) begin
      mul_a_q <= pick_operand(slot_entry.opd_a, operands);
      mul_b_q <= pick_operand(slot_entry.opd_b, operands);
    end
  end

  always_comb begin
    mul_req_o       = '0;
    mul_req_o.valid = mul_valid_q;
    mul_req_o.a     = mul_a_q;
    mul_req_o.b     = mul_b_q;
    mul_req_o.tag   = mul_tag_q;
  end

  // ---------------------------------------------------------------- frame end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fend_valid_q <= 1'b0;
    end else if (arm_i) begin
      fend_valid_q <= 1'b0;
    end else begin
      fend_valid_q <= stage_q[LAST_STAGE];
    end
  end

  // The context is still the frame's own in cycle 16 (a new frame overwrites it at
  // the end of that clock at the earliest).
  always_ff @(posedge clk) begin
    if (stage_q[CTX_LAST_READ+1]) begin
      fend_idx_q  <= ctx_idx_q;
      fend_fine_q <= ctx_fine_q;
    end
  end

  always_comb begin
    frame_end_o       = '0;
    frame_end_o.valid = fend_valid_q;
    frame_end_o.idx   = fend_idx_q;
    frame_end_o.fine  = fend_fine_q;
  end

  // ---- assertions
`ifndef SYNTHESIS
  // The ring holds every lagged sample, a power of two at most 2^ADDR_W deep; R's
  // leaving sample is C (x[n-2L]) coarse and B (x[n-W]) fine, with no read of its own.
  if ((CFG.depth & (CFG.depth - 1)) != 0 || CFG.depth > (1 << ADDR_W) || CFG.depth < LW_MAX
      || COARSE_WR_LEN != COARSE_LW || FINE_WR_LEN != CFG.fine_win) begin : g_cfg_check
    $error("vs_slot_sched: ring depth or energy windows do not fit the slot table");
  end

  logic [IDX_W-1:0] last_idx_q;  // index of the last accepted sample
  logic             any_since_arm_q;  // a sample was accepted since the arm pulse
  logic [IDX_W-1:0] restart_ahead;  // restart index after the last accepted sample
  logic [IDX_W-1:0] pending_ahead;  // pending restart index after the accepted one
  localparam logic [IDX_W-1:0] IDX_HALF = IDX_W'(1 << (IDX_W - 1));

  assign restart_ahead = restart_i.at_idx - last_idx_q;
  assign pending_ahead = pending_idx_q - smp_i.idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_idx_q      <= '0;
      any_since_arm_q <= 1'b0;
    end else if (arm_i) begin
      any_since_arm_q <= 1'b0;
    end else if (accept_any) begin
      last_idx_q      <= smp_i.idx;
      any_since_arm_q <= 1'b1;
    end
  end

  // One source loads the RAM request register per clock: one RAM access per clock.
  a_one_ram_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {accept_now, stage_q[SLOT_RD_B-1], stage_q[SLOT_RD_C-1], stage_q[SLOT_WR-1], rd_grant}
  ))
  else $error("vs_slot_sched: two sources for one RAM access");

  // A readout grant never meets a table RAM slot, and its read is the next access.
  a_grant_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> !table_slot_next)
  else $error("vs_slot_sched: readout grant against a table RAM slot");

  a_grant_drives_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_grant |=> ram_req_o.valid && !ram_req_o.write && (ram_dest_q == DEST_RD))
  else $error("vs_slot_sched: granted readout read not driven on the ring");

  a_grant_answers :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant ##1 !arm_i |=> rd_rsp_o.valid)
  else $error("vs_slot_sched: readout response not two clocks after the grant");

  a_ram_answers :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_dest_q != DEST_NONE) |-> ram_rsp_i.valid)
  else $error("vs_slot_sched: ring gave no response to a read");

  // The previous running frame has left its cycles 1 .. 15 when the next one is
  // accepted, so no slot is asked for twice (one sample per 16 clocks at most).
  a_frame_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) accept_now |-> !(|stage_q[CTX_LAST_READ:1]))
  else $error("vs_slot_sched: frame accepted before the previous one freed its slots");

  // Multiplier requests and their accumulate commands only in their table slots.
  a_mul_only_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_req_o.valid == (|stage_q[MUL_LAST:MUL_FIRST]))
  else $error("vs_slot_sched: multiplier request outside the table slots");

  for (genvar m = MUL_FIRST; m <= MUL_LAST; m++) begin : g_slot_check
    a_mul_slot_tag :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_q[m] |-> mul_req_o.valid && (mul_req_o.tag.sel == MUL_TABLE[m].sel)
                       && (mul_req_o.tag.negate == MUL_TABLE[m].negate)
                       && (mul_req_o.tag.valid || (MUL_TABLE[m].leave != LEAVE_NONE))
                       && (!mul_req_o.tag.load || (MUL_TABLE[m].load != LOAD_NEVER)))
    else $error("vs_slot_sched: accumulate command does not match slot %0d", m);

    // A leaving product enters its sum exactly when its window's condition holds:
    // slots 8 and 9 leave R (n - WR >= t0), 10 to 13 leave P (n - W >= t0).
    if (MUL_TABLE[m].leave != LEAVE_NONE) begin : g_leave
      a_mul_slot_leave :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage_q[m] |-> mul_req_o.tag.valid
                         == ((MUL_TABLE[m].leave == LEAVE_R) ? ctx_leave_r_q : ctx_leave_q))
      else $error("vs_slot_sched: leaving product of slot %0d against its window", m);
    end
  end

  // R's leaving operand is x[n-WR]: C in the coarse configuration, B in the fine one.
  a_e_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      (stage_q[MUL_R_LEAVE-1] || stage_q[MUL_R_LEAVE]) |->
      (operands.e_i == (ctx_fine_q ? operands.b_i : operands.c_i))
      && (operands.e_q == (ctx_fine_q ? operands.b_q : operands.c_q)))
  else $error("vs_slot_sched: R's leaving operand is not x[n-WR]");

  // R's window is never shorter than P's, and the same in the fine configuration:
  // R leaves only when P does.
  a_leave_r_within_p :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|stage_q[CTX_LAST_READ:1]) |-> (!ctx_leave_r_q || ctx_leave_q)
      && (!ctx_fine_q || (ctx_leave_r_q == ctx_leave_q)))
  else $error("vs_slot_sched: R leaves without P, or the fine windows differ");

  // The leave conditions against a wide count of samples since t0, kept here apart
  // from the saturating fill counter: n - W >= t0 for P, n - WR >= t0 for R. A
  // leaving sample is then written since arm, so it is never masked.
  localparam int unsigned CHK_W = 32;
  logic [CHK_W-1:0] chk_since_t0_q;
  logic [CHK_W-1:0] chk_since_arm_q;
  logic [CHK_W-1:0] chk_frame_t0;
  logic [CHK_W-1:0] chk_win;
  logic [CHK_W-1:0] chk_wr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_since_t0_q  <= '0;
      chk_since_arm_q <= '0;
    end else if (arm_i) begin
      chk_since_t0_q  <= '0;
      chk_since_arm_q <= '0;
    end else if (accept_any) begin
      chk_since_t0_q  <= chk_frame_t0 + 1'b1;
      chk_since_arm_q <= chk_since_arm_q + 1'b1;
    end
  end

  assign chk_frame_t0 = restart_now ? '0 : chk_since_t0_q;
  assign chk_win = CHK_W'(frame_fine ? CFG.fine_win : CFG.short_len);
  assign chk_wr = CHK_W'(frame_fine ? FINE_WR_LEN : COARSE_WR_LEN);

  a_leave_p_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_now |-> ((frame_since_t0 >= frame_win) == (chk_frame_t0 >= chk_win))
      && (!(chk_frame_t0 >= chk_win) || (chk_since_arm_q >= chk_win)))
  else $error("vs_slot_sched: P's leave condition is not n - W >= t0");

  a_leave_r_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_now |-> ((frame_since_t0 >= frame_wr) == (chk_frame_t0 >= chk_wr))
      && (!(chk_frame_t0 >= chk_wr) || (chk_since_arm_q >= chk_wr)))
  else $error("vs_slot_sched: R's leave condition is not n - WR >= t0");

  // A pending restart lies in the future: after the last accepted sample, and not
  // yet passed by a later one; at most one is pending.
  a_restart_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) restart_i.valid && !arm_i |-> !pending_valid_q)
  else $error("vs_slot_sched: restart command while one is pending");

  a_restart_in_future :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_i.valid && !arm_i && any_since_arm_q |->
      (restart_ahead != '0) && (restart_ahead < IDX_HALF)
      && !(accept_any && (restart_i.at_idx == smp_i.idx)))
  else $error("vs_slot_sched: restart index not in the future");

  a_restart_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_valid_q && accept_any |->
      (pending_ahead < IDX_HALF))
  else $error("vs_slot_sched: accepted sample passed the pending restart index");

  // The chunks of R_scaled carry all of R: R is non-negative and R_scaled fits
  // its 31 bits while they are read (cycles 13 .. 15).
  logic [ACC_W-1:0] r_scaled_full;  // R_scaled before the cut to RSC_W bits

  assign r_scaled_full = ctx_fine_q ? ($unsigned(r_acc_i) >> FINE_SHIFT) : $unsigned(r_acc_i);

  a_chunks_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|stage_q[MUL_LAST-1:MUL_LAST-3]) |-> !r_acc_i[ACC_W-1] && ((r_scaled_full >> RSC_W) == '0))
  else $error("vs_slot_sched: R does not fit the threshold chunks");

  // frame_end only for running frames, with their index, in cycle 18: an
  // 18-clock history of the acceptances, kept here independently of stage_q.
  logic [SLOT_RESULT-1:0] accept_hist_q;
  logic [      IDX_W-1:0] idx_hist_q    [SLOT_RESULT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_hist_q <= '0;
    end else begin
      accept_hist_q <= {accept_hist_q[SLOT_RESULT-2:0], accept_now};
    end
  end

  always_ff @(posedge clk) begin
    idx_hist_q[0] <= smp_i.idx;
    for (int unsigned k = 1; k < SLOT_RESULT; k++) begin
      idx_hist_q[k] <= idx_hist_q[k-1];
    end
  end

  a_frame_end_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_end_o.valid |-> accept_hist_q[SLOT_RESULT-1]
                            && (frame_end_o.idx == idx_hist_q[SLOT_RESULT-1]))
  else $error("vs_slot_sched: frame end without a running frame 18 clocks before");
`endif

endmodule

// Transform engine control: ownership of the two window buffers, the load in
// natural order, the stage and butterfly sequence with its bank requests, the
// block floating point decision and exponent, the bit-reversed unload onto
// the output stream, and the abandon of every buffer not unloading
// (specification, fft_framer, "Units and ports", the transform engine,
// "Schedule" and "Bit-true arithmetic").

module ff_fft_ctrl
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG        = FF_CFG_DEFAULT,
    parameter type     LD_T       = ff_ld_t,
    parameter type     FOUT_T     = ff_fout_t,
    parameter type     BANK_REQ_T = ff_bank_req_t,
    parameter type     BANK_RSP_T = ff_bank_rsp_t
) (
    input  logic                       clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                       rst_n,
    // verilator lint_on SYNCASYNCNET
    input  LD_T                        ld_i,
    input  logic                       abandon_i,
    output logic                       ld_ready_o,
    output FOUT_T                      fout_o,
    input  logic                       fout_ready_i,
    output logic                       idle_o,
    output logic      [           1:0] abandon_bufs_o,  // buffers emptied by this abandon
    output BANK_REQ_T [           3:0] bank_req_o,      // 2 * buffer + bank
    // verilator lint_off UNUSEDSIGNAL
    // The valid bits of the bank answers are not needed: the schedule is fixed.
    input  BANK_RSP_T [           3:0] bank_rsp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                       bf_start_o,      // butterfly reads now (c0)
    output logic                       bf_swap_o,       // its operand a is in bank 1
    output logic                       bf_buf_o,        // buffer of the transform
    output logic      [           1:0] bf_shift_o,      // shift of the current stage
    output logic      [   BANK_AW-1:0] bf_idx_o,        // twiddle index e (c0)
    input  logic                       bf_wr_valid_i,
    input  logic      [BUF_WORD_W-1:0] bf_sum_i,
    input  logic      [BUF_WORD_W-1:0] bf_diff_i,
    input  logic      [           1:0] bf_cls_i
);

  localparam int unsigned NUM_BUFS = 2;
  localparam int unsigned NUM_BANKS = 2 * NUM_BUFS;
  localparam int unsigned STAGE_W = $clog2(FFT_LOG2);
  localparam int unsigned TICK_W = $clog2(STAGE_CLKS);
  localparam int unsigned J_W = BANK_AW;  // butterfly index, 0 .. 255
  localparam int unsigned UL_CNT_W = BIN_W + 1;
  // Output FIFO: the unload read is formed a clock ahead, its data is
  // captured the clock after the read and enters the FIFO one clock later;
  // four entries keep one bin a clock with the three reads in flight counted.
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PW = $clog2(FIFO_DEPTH);
  localparam int unsigned FIFO_CW = FIFO_PW + 1;
  localparam int unsigned UL_LAT = 3;

  localparam logic [TICK_W-1:0] TICK_ONE = TICK_W'(1);
  localparam logic [TICK_W-1:0] TICK_WR_FIRST = TICK_W'(BFLY_WR);
  localparam logic [TICK_W-1:0] TICK_RD_LAST = TICK_W'(BFLY_PERIOD * (FFT_N / 2 - 1));
  localparam logic [TICK_W-1:0] TICK_LAST = TICK_W'(STAGE_CLKS - 1);
  localparam logic [STAGE_W-1:0] STAGE_ONE = STAGE_W'(1);
  localparam logic [STAGE_W-1:0] STAGE_LAST = STAGE_W'(FFT_LOG2 - 1);
  localparam logic [BIN_W-1:0] BIN_LAST = BIN_W'(CFG.fft_len - 1);
  localparam logic [BIN_W-1:0] BIN_ONE = BIN_W'(1);
  localparam logic [BIN_W-1:0] H_FIRST = BIN_W'(FFT_N / 2);
  localparam logic [UL_CNT_W-1:0] UL_DONE = UL_CNT_W'(CFG.fft_len);
  localparam logic [UL_CNT_W-1:0] UL_ONE = UL_CNT_W'(1);
  localparam logic [FIFO_CW-1:0] FIFO_FULL = FIFO_CW'(FIFO_DEPTH);
  localparam logic [FIFO_CW-1:0] FIFO_ONE = FIFO_CW'(1);
  localparam logic [FIFO_PW-1:0] PTR_ONE = FIFO_PW'(1);
  localparam logic [1:0] CLS_NONE = 2'd0;
  localparam logic [1:0] CLS_ONE = 2'd1;
  localparam logic [1:0] CLS_TWO = 2'd2;

  // Phase of a window buffer; a buffer is in exactly one at a time.
  typedef enum logic [2:0] {
    BUF_EMPTY  = 3'd0,
    BUF_LOAD   = 3'd1,
    BUF_FULL   = 3'd2,
    BUF_XFORM  = 3'd3,
    BUF_DONE   = 3'd4,
    BUF_UNLOAD = 3'd5
  } buf_state_e;

  typedef struct packed {
    logic signed [DATA_W-1:0] q;
    logic signed [DATA_W-1:0] i;
  } cplx_t;

  // ---- state (reset)
  buf_state_e [  NUM_BUFS-1:0]                 buf_state_q;
  ff_meta_t   [  NUM_BUFS-1:0]                 buf_meta_q;
  logic       [  NUM_BUFS-1:0][           1:0] buf_sh0_q;  // class of the loaded values
  logic       [  NUM_BUFS-1:0][     EXP_W-1:0] buf_exp_q;
  logic                                        ld_sel_q;
  logic       [     BIN_W-1:0]                 ld_cnt_q;
  logic       [           1:0]                 ld_cls_q;
  logic                                        ld_inv_q;
  logic                                        ld_ready_q;
  logic                                        idle_q;
  logic                                        xf_sel_q;
  logic                                        xf_active_q;
  logic       [   STAGE_W-1:0]                 xf_stage_q;
  logic       [    TICK_W-1:0]                 xf_tick_q;
  logic       [           1:0]                 xf_shift_q;
  logic       [           1:0]                 xf_cls_q;
  logic       [     EXP_W-1:0]                 xf_exp_q;
  logic                                        bf_start_q;
  logic                                        ul_sel_q;
  logic       [  UL_CNT_W-1:0]                 ul_cnt_q;
  logic       [    UL_LAT-1:0]                 ul_pipe_q;  // unload read in c0, c1, c2
  logic       [   FIFO_PW-1:0]                 fifo_rd_q;
  logic       [   FIFO_PW-1:0]                 fifo_wr_q;
  logic       [   FIFO_CW-1:0]                 fifo_cnt_q;
  logic       [     BIN_W-1:0]                 out_bin_q;
  BANK_REQ_T  [ NUM_BANKS-1:0]                 bank_req_q;

  // ---- datapath (written before read, no reset)
  logic                                        bf_swap_q;
  logic       [   BANK_AW-1:0]                 bf_idx_q;
  logic       [           1:0]                 ul_bank_q;  // bank of the unload read in c0, c1
  logic       [BUF_WORD_W-1:0]                 ul_cap_q;
  logic       [FIFO_DEPTH-1:0][BUF_WORD_W-1:0] fifo_q;

  // ---- next state
  buf_state_e [  NUM_BUFS-1:0]                 buf_state_d;
  logic                                        ld_sel_d;
  logic                                        ab_sel;  // buffer after the one unloading
  logic       [           1:0]                 ab_bufs;
  BANK_REQ_T  [ NUM_BANKS-1:0]                 bank_req_d;
  logic       [ NUM_BANKS-1:0][           2:0] bank_src;  // load, transform, unload

  // transform
  logic                                        xf_start;
  logic                                        xf_run;
  logic       [   STAGE_W-1:0]                 xf_stage;
  logic       [    TICK_W-1:0]                 xf_tick;
  logic                                        xf_rd;
  logic                                        xf_wr;
  logic                                        xf_stage_end;
  logic                                        xf_last;
  logic       [    TICK_W-1:0]                 wr_tick;
  logic       [       J_W-1:0]                 bf_j;
  logic       [     BIN_W-1:0]                 bf_h;
  logic       [     BIN_W-1:0]                 bf_p;
  logic       [     BIN_W-1:0]                 bf_a;
  logic       [   BANK_AW-1:0]                 bf_b_row;
  logic       [       J_W-1:0]                 bf_e;
  logic                                        bf_pa;
  logic       [           1:0]                 stage_cls;
  // load
  logic                                        ld_take;
  logic                                        ld_inv;
  logic       [     BIN_W-1:0]                 ld_n;
  cplx_t                                       ld_word;
  logic       [           1:0]                 ld_cls;
  // unload
  logic                                        ul_go;
  logic                                        ul_rd;
  logic       [     BIN_W-1:0]                 ul_x;
  logic                                        ul_bank;
  logic       [   FIFO_CW-1:0]                 ul_inflight;
  logic                                        pop;
  logic                                        push;
  logic                                        pop_last;
  cplx_t                                       head;
  ff_meta_t                                    out_meta;

  function automatic logic [1:0] comp_cls(logic signed [DATA_W-1:0] value);
    if (value[DATA_W-1] != value[DATA_W-2]) begin
      return CLS_TWO;
    end
    if (value[DATA_W-2] != value[DATA_W-3]) begin
      return CLS_ONE;
    end
    return CLS_NONE;
  endfunction

  function automatic logic [1:0] cls_max(logic [1:0] lhs, logic [1:0] rhs);
    return (lhs > rhs) ? lhs : rhs;
  endfunction

  // ================================================================ transform
  // The counters name the clock whose bank request is formed now: tick k of
  // stage s is clock T_s + k - 1, so the request flops carry the schedule of
  // the specification. A transform starts in the clock it is found ready.
  // An abandon stops the transform: no bank access of it is formed in that clock.
  assign xf_start = !abandon_i && !xf_active_q && (buf_state_q[xf_sel_q] == BUF_FULL);
  assign xf_run = !abandon_i && (xf_active_q || xf_start);
  assign xf_stage = xf_active_q ? xf_stage_q : '0;
  assign xf_tick = xf_active_q ? xf_tick_q : '0;
  assign xf_rd = xf_run && !xf_tick[0] && (xf_tick <= TICK_RD_LAST);
  assign xf_wr = xf_run && xf_tick[0] && (xf_tick >= TICK_WR_FIRST);
  assign xf_stage_end = xf_run && (xf_tick == TICK_LAST);
  assign xf_last = xf_stage_end && (xf_stage == STAGE_LAST);
  assign wr_tick = xf_tick - TICK_WR_FIRST;
  // Read of butterfly j in tick 2j, its write in tick 2j + BFLY_WR.
  assign bf_j = xf_rd ? J_W'(xf_tick >> 1) : J_W'(wr_tick >> 1);

  // a = 2h g + p, b = a + h (so row(b) = row(a) | h >> 1), e = p << s, with h = 256 >> s, g = j >> (8 - s),
  // p = j mod h: j with a zero bit inserted above p.
  assign bf_h = H_FIRST >> xf_stage;
  assign bf_p = BIN_W'(bf_j) & (bf_h - BIN_ONE);
  assign bf_a = ((BIN_W'(bf_j) & ~(bf_h - BIN_ONE)) << 1) | bf_p;
  assign bf_b_row = bf_a[BIN_W-1:1] | bf_h[BIN_W-1:1];
  assign bf_e = J_W'(bf_p << xf_stage);
  assign bf_pa = ff_bank(bf_a);
  assign stage_cls = cls_max(xf_cls_q, bf_cls_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xf_sel_q    <= 1'b0;
      xf_active_q <= 1'b0;
      xf_stage_q  <= '0;
      xf_tick_q   <= '0;
      xf_shift_q  <= '0;
      xf_cls_q    <= '0;
      xf_exp_q    <= '0;
      bf_start_q  <= 1'b0;
    end else if (abandon_i) begin
      xf_sel_q    <= ab_sel;
      xf_active_q <= 1'b0;
      xf_stage_q  <= '0;
      xf_tick_q   <= '0;
      bf_start_q  <= 1'b0;
    end else begin
      bf_start_q <= xf_rd;
      if (xf_start) begin
        xf_shift_q <= buf_sh0_q[xf_sel_q];
        xf_exp_q   <= EXP_W'(buf_sh0_q[xf_sel_q]);
        xf_cls_q   <= CLS_NONE;
      end
      if (xf_run) begin
        xf_active_q <= !xf_last;
        xf_tick_q   <= xf_stage_end ? '0 : xf_tick + TICK_ONE;
        xf_stage_q  <= xf_stage_end ? xf_stage + STAGE_ONE : xf_stage;
      end
      if (xf_wr) begin
        xf_cls_q <= stage_cls;
      end
      // The class of all 512 results of stage s is the shift of stage s + 1.
      if (xf_stage_end && !xf_last) begin
        xf_shift_q <= stage_cls;
        xf_exp_q   <= xf_exp_q + EXP_W'(stage_cls);
        xf_cls_q   <= CLS_NONE;
      end
      if (xf_last) begin
        xf_sel_q <= !xf_sel_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (xf_rd) begin
      bf_swap_q <= bf_pa;
      bf_idx_q  <= bf_e;
    end
  end

  assign bf_start_o = bf_start_q;
  assign bf_swap_o = bf_swap_q;
  assign bf_buf_o = xf_sel_q;
  assign bf_shift_o = xf_shift_q;
  assign bf_idx_o = bf_idx_q;

  // ================================================================ load
  // Value n goes to address n in natural order, I and Q swapped for the
  // inverse; its bank write is in the next clock.
  // In the abandon clock the value on ld_i belongs to the abandoned load.
  assign ld_take = ld_i.valid && !abandon_i &&
                   (ld_i.first ? (buf_state_q[ld_sel_q] == BUF_EMPTY) :
                                 (buf_state_q[ld_sel_q] == BUF_LOAD));
  assign ld_inv = ld_i.first ? ld_i.meta.inverse : ld_inv_q;
  assign ld_n = ld_i.first ? '0 : ld_cnt_q;
  assign ld_word.i = ld_inv ? ld_i.q : ld_i.i;
  assign ld_word.q = ld_inv ? ld_i.i : ld_i.q;
  assign ld_cls = cls_max(
      ld_i.first ? CLS_NONE : ld_cls_q, cls_max(comp_cls(ld_i.i), comp_cls(ld_i.q))
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_sel_q <= 1'b0;
      ld_cnt_q <= '0;
      ld_cls_q <= '0;
      ld_inv_q <= 1'b0;
    end else begin
      ld_sel_q <= ld_sel_d;
      if (ld_take) begin
        ld_cnt_q <= ld_n + BIN_ONE;
        ld_cls_q <= ld_cls;
        ld_inv_q <= ld_inv;
      end
    end
  end

  // ================================================================ unload
  // Bin k is read at x = bitrev9(k). The read is formed only if the FIFO has
  // room for it and for the reads still in flight.
  // A window that has not begun to unload is abandoned; one unloading goes on.
  assign ul_go = ((buf_state_q[ul_sel_q] == BUF_DONE) && !abandon_i) ||
                 (buf_state_q[ul_sel_q] == BUF_UNLOAD);
  assign ul_x = ff_bitrev(ul_cnt_q[BIN_W-1:0]);
  assign ul_bank = ff_bank(ul_x);
  assign ul_inflight = FIFO_CW'(ul_pipe_q[0]) + FIFO_CW'(ul_pipe_q[1]) + FIFO_CW'(ul_pipe_q[2]);
  assign pop = (fifo_cnt_q != '0) && fout_ready_i;
  assign pop_last = pop && (out_bin_q == BIN_LAST);
  assign push = ul_pipe_q[UL_LAT-1];
  assign ul_rd = ul_go && (ul_cnt_q != UL_DONE) &&
                 (fifo_cnt_q + ul_inflight + FIFO_ONE <= FIFO_FULL + (pop ? FIFO_ONE : '0));
  assign head = fifo_q[fifo_rd_q];
  assign out_meta = buf_meta_q[ul_sel_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_sel_q   <= 1'b0;
      ul_cnt_q   <= '0;
      ul_pipe_q  <= '0;
      fifo_rd_q  <= '0;
      fifo_wr_q  <= '0;
      fifo_cnt_q <= '0;
      out_bin_q  <= '0;
    end else begin
      ul_pipe_q <= {ul_pipe_q[UL_LAT-2:0], ul_rd};
      if (ul_rd) begin
        ul_cnt_q <= ul_cnt_q + UL_ONE;
      end
      if (push) begin
        fifo_wr_q <= fifo_wr_q + PTR_ONE;
      end
      if (pop) begin
        fifo_rd_q <= fifo_rd_q + PTR_ONE;
        out_bin_q <= pop_last ? '0 : out_bin_q + BIN_ONE;
      end
      fifo_cnt_q <= fifo_cnt_q + (push ? FIFO_ONE : '0) - (pop ? FIFO_ONE : '0);
      if (pop_last) begin
        ul_sel_q <= !ul_sel_q;
        ul_cnt_q <= '0;
      end
    end
  end

  // Capture of the macro output through the one buffer-and-bank mux.
  always_ff @(posedge clk) begin
    if (ul_rd) begin
      ul_bank_q[0] <= ul_bank;
    end
    ul_bank_q[1] <= ul_bank_q[0];
    ul_cap_q     <= bank_rsp_i[{ul_sel_q, ul_bank_q[1]}].rdata;
    if (push) begin
      fifo_q[fifo_wr_q] <= ul_cap_q;
    end
  end

  always_comb begin
    fout_o          = '0;
    fout_o.valid    = fifo_cnt_q != '0;
    fout_o.i        = out_meta.inverse ? head.q : head.i;
    fout_o.q        = out_meta.inverse ? head.i : head.q;
    fout_o.bin      = out_bin_q;
    fout_o.last     = out_bin_q == BIN_LAST;
    fout_o.exponent = buf_exp_q[ul_sel_q];
    fout_o.meta     = out_meta;
  end

  // ================================================================ buffers
  // After an abandon the next load and transform use the buffer after the
  // one unloading, or the unload pointer's buffer when none is unloading.
  assign ab_sel   = (buf_state_q[ul_sel_q] == BUF_UNLOAD) ? !ul_sel_q : ul_sel_q;
  assign ld_sel_d = abandon_i ? ab_sel : ((ld_take && ld_i.last) ? !ld_sel_q : ld_sel_q);

  always_comb begin
    ab_bufs = '0;
    for (int buf_idx = 0; buf_idx < int'(NUM_BUFS); buf_idx++) begin
      if (buf_state_q[buf_idx] inside {BUF_FULL, BUF_XFORM, BUF_DONE}) begin
        ab_bufs = ab_bufs + 2'd1;
      end
    end
  end

  assign abandon_bufs_o = abandon_i ? ab_bufs : '0;

  always_comb begin
    buf_state_d = buf_state_q;
    if (ld_take && ld_i.first) begin
      buf_state_d[ld_sel_q] = BUF_LOAD;
    end
    if (ld_take && ld_i.last) begin
      buf_state_d[ld_sel_q] = BUF_FULL;
    end
    if (xf_start) begin
      buf_state_d[xf_sel_q] = BUF_XFORM;
    end
    if (xf_last) begin
      buf_state_d[xf_sel_q] = BUF_DONE;
    end
    if (ul_rd) begin
      buf_state_d[ul_sel_q] = BUF_UNLOAD;
    end
    if (pop_last) begin
      buf_state_d[ul_sel_q] = BUF_EMPTY;
    end
    // Abandon: every buffer that has not begun to unload is emptied at once.
    if (abandon_i) begin
      for (int buf_idx = 0; buf_idx < int'(NUM_BUFS); buf_idx++) begin
        if (buf_state_q[buf_idx] != BUF_UNLOAD) begin
          buf_state_d[buf_idx] = BUF_EMPTY;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int buf_idx = 0; buf_idx < int'(NUM_BUFS); buf_idx++) begin
        buf_state_q[buf_idx] <= BUF_EMPTY;
      end
      buf_meta_q <= '0;
      buf_sh0_q  <= '0;
      buf_exp_q  <= '0;
      ld_ready_q <= 1'b1;
      idle_q     <= 1'b1;
    end else begin
      buf_state_q <= buf_state_d;
      if (ld_take && ld_i.first) begin
        buf_meta_q[ld_sel_q] <= ld_i.meta;
      end
      if (ld_take && ld_i.last) begin
        buf_sh0_q[ld_sel_q] <= ld_cls;
      end
      if (xf_last) begin
        buf_exp_q[xf_sel_q] <= xf_exp_q;
      end
      ld_ready_q <= buf_state_d[ld_sel_d] == BUF_EMPTY;
      idle_q     <= (buf_state_d[0] == BUF_EMPTY) && (buf_state_d[1] == BUF_EMPTY);
    end
  end

  assign ld_ready_o = ld_ready_q;
  assign idle_o     = idle_q;

  // ================================================================ bank requests
  // One request flop per bank: each clock at most one phase of its buffer
  // forms its access for the next clock.
  always_comb begin
    for (int bank = 0; bank < int'(NUM_BANKS); bank++) begin
      bank_req_d[bank] = '0;
      bank_src[bank]   = '0;
    end
    if (ld_take) begin
      bank_req_d[{ld_sel_q, ff_bank(ld_n)}].valid = 1'b1;
      bank_req_d[{ld_sel_q, ff_bank(ld_n)}].write = 1'b1;
      bank_req_d[{ld_sel_q, ff_bank(ld_n)}].addr  = ld_n[BIN_W-1:1];
      bank_req_d[{ld_sel_q, ff_bank(ld_n)}].wdata = ld_word;
      bank_src[{ld_sel_q, ff_bank(ld_n)}][0]      = 1'b1;
    end
    if (xf_rd || xf_wr) begin
      bank_req_d[{xf_sel_q, bf_pa}].valid  = 1'b1;
      bank_req_d[{xf_sel_q, bf_pa}].write  = xf_wr;
      bank_req_d[{xf_sel_q, bf_pa}].addr   = bf_a[BIN_W-1:1];
      bank_req_d[{xf_sel_q, bf_pa}].wdata  = xf_wr ? bf_sum_i : '0;
      bank_req_d[{xf_sel_q, !bf_pa}].valid = 1'b1;
      bank_req_d[{xf_sel_q, !bf_pa}].write = xf_wr;
      bank_req_d[{xf_sel_q, !bf_pa}].addr  = bf_b_row;
      bank_req_d[{xf_sel_q, !bf_pa}].wdata = xf_wr ? bf_diff_i : '0;
      bank_src[{xf_sel_q, bf_pa}][1]       = 1'b1;
      bank_src[{xf_sel_q, !bf_pa}][1]      = 1'b1;
    end
    if (ul_rd) begin
      bank_req_d[{ul_sel_q, ul_bank}].valid = 1'b1;
      bank_req_d[{ul_sel_q, ul_bank}].write = 1'b0;
      bank_req_d[{ul_sel_q, ul_bank}].addr  = ul_x[BIN_W-1:1];
      bank_src[{ul_sel_q, ul_bank}][2]      = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_req_q <= '0;
    end else begin
      bank_req_q <= bank_req_d;
    end
  end

  assign bank_req_o = bank_req_q;

  // ---- assertions
`ifndef SYNTHESIS
  logic [TICK_W+STAGE_W:0] chk_xf_clks_q;  // clocks since the transform started
  logic [   BFLY_WR-1:0] chk_abandon_q;  // abandons in the last BFLY_WR clocks

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_abandon_q <= '0;
    end else begin
      chk_abandon_q <= {chk_abandon_q[BFLY_WR-2:0], abandon_i};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_xf_clks_q <= '0;
    end else if (xf_start) begin
      chk_xf_clks_q <= (TICK_W + STAGE_W + 1)'(1);
    end else if (xf_active_q) begin
      chk_xf_clks_q <= chk_xf_clks_q + 1'b1;
    end
  end

  // No bank port asked twice in a clock, and no buffer in two phases.
  for (genvar bank = 0; bank < int'(NUM_BANKS); bank++) begin : g_bank_chk
    a_bank_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(bank_src[bank]) <= 1);
  end
  a_buffer_one_phase_ld_xf :
  assert property (@(posedge clk) disable iff (!rst_n) ld_take && xf_run |-> ld_sel_q != xf_sel_q);
  a_buffer_one_phase_ld_ul :
  assert property (@(posedge clk) disable iff (!rst_n) ld_take && ul_go |-> ld_sel_q != ul_sel_q);
  a_buffer_one_phase_xf_ul :
  assert property (@(posedge clk) disable iff (!rst_n) xf_run && ul_go |-> xf_sel_q != ul_sel_q);
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      buf_state_q[0] inside {BUF_EMPTY, BUF_LOAD, BUF_FULL, BUF_XFORM, BUF_DONE, BUF_UNLOAD} &&
      buf_state_q[1] inside {BUF_EMPTY, BUF_LOAD, BUF_FULL, BUF_XFORM, BUF_DONE, BUF_UNLOAD});
  // Reads in even, writes in odd clocks of a stage; a write follows its read
  // by BFLY_WR clocks, with the butterfly datapath's results.
  a_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) xf_rd |-> !xf_tick[0]);
  a_write_odd :
  assert property (@(posedge clk) disable iff (!rst_n) xf_wr |-> xf_tick[0]);
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) xf_wr |-> $past(xf_rd, BFLY_WR));
  // Butterflies in flight when an abandon stops the transform finish in the
  // datapath; their results are not written.
  a_write_has_results :
  assert property (@(posedge clk) disable iff (!rst_n) xf_wr |-> bf_wr_valid_i);
  a_results_are_written :
  assert property (@(posedge clk) disable iff (!rst_n) bf_wr_valid_i |->
      xf_wr || abandon_i || (chk_abandon_q != '0));
  a_transform_length :
  assert property (@(posedge clk) disable iff (!rst_n) xf_last |->
      32'(chk_xf_clks_q) == XFORM_CLKS - 1);
  a_shift_legal :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(xf_shift_q) <= SHIFT_MAX);
  a_exponent_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(xf_exp_q) <= FFT_LOG2 * SHIFT_MAX);
  // Load handshake: values only from first to last, first only while ready,
  // 512 values, ready falls after first.
  a_load_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ld_i.valid && !abandon_i |-> ld_take);
  a_first_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ld_i.valid && ld_i.first && !abandon_i |->
      ld_ready_q);
  a_ready_falls_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) ld_take && ld_i.first |=> !ld_ready_q);
  a_last_is_512th :
  assert property (@(posedge clk) disable iff (!rst_n) ld_take |-> ld_i.last == (ld_n == BIN_LAST));
  a_load_marks_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_i.first || ld_i.last) |-> ld_i.valid);
  // Output stream: held while not taken; FIFO within its depth.
  a_fout_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fout_o.valid && !fout_ready_i |=>
      fout_o.valid && $stable(
      fout_o
  ));
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_cnt_q + ul_inflight <= FIFO_FULL);
  a_pop_in_unload :
  assert property (@(posedge clk) disable iff (!rst_n) fout_o.valid |->
      buf_state_q[ul_sel_q] == BUF_UNLOAD);
  a_idle_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({idle_q, ld_ready_q}));
  // No partial window: a buffer in UNLOAD stays there until its bin 511 is
  // taken, abandon or not.
  for (genvar buf_idx = 0; buf_idx < int'(NUM_BUFS); buf_idx++) begin : g_buf_chk
    a_unload_whole :
    assert property (@(posedge clk) disable iff (!rst_n)
        buf_state_q[buf_idx] == BUF_UNLOAD && !(pop_last && ul_sel_q == 1'(unsigned'(buf_idx))) |=>
        buf_state_q[buf_idx] == BUF_UNLOAD);
    // The abandon rule: every buffer not unloading is empty after the abandon.
    a_abandon_empties :
    assert property (@(posedge clk) disable iff (!rst_n) abandon_i |=>
        buf_state_q[buf_idx] inside {BUF_EMPTY, BUF_UNLOAD});
  end
  a_abandon_stops_transform :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i |=> !xf_active_q && ld_ready_q);
  a_abandon_no_new_work :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i |->
      !ld_take && !xf_run && !(ul_rd && buf_state_q[ul_sel_q] == BUF_DONE));
  a_abandon_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(abandon_bufs_o) <= ABANDON_MAX);
  a_one_unloading :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(buf_state_q[0] == BUF_UNLOAD && buf_state_q[1] == BUF_UNLOAD));
  a_unload_at_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) buf_state_q[!ul_sel_q] != BUF_UNLOAD);
  // Counterparts of the engine's proof (fft_framer, "Proofs", ff_engine): ready
  // exactly while the load pointer's buffer is EMPTY and held until first; FULL
  // after last; bins in order; the pointers after an abandon; its exact count.
  logic [BIN_W-1:0] chk_next_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_bin_q <= '0;
    end else if (pop) begin
      chk_next_bin_q <= pop_last ? '0 : out_bin_q + BIN_ONE;
    end
  end

  a_ready_is_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_ready_q == (buf_state_q[ld_sel_q] == BUF_EMPTY));
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) ld_ready_q && !(ld_take && ld_i.first) |=>
      ld_ready_q);
  a_full_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) ld_take && ld_i.last |=>
      buf_state_q[!ld_sel_q] == BUF_FULL);
  a_fout_bins_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) fout_o.valid |-> fout_o.bin == chk_next_bin_q);
  a_abandon_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i |=> ld_sel_q == xf_sel_q &&
      ((buf_state_q[0] == BUF_UNLOAD) ? ld_sel_q : (buf_state_q[1] == BUF_UNLOAD) ? !ld_sel_q :
      ld_sel_q == ul_sel_q));
  a_abandon_bufs_exact :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i |-> 32'(abandon_bufs_o) ==
      32'(buf_state_q[0] inside {BUF_FULL, BUF_XFORM, BUF_DONE}) +
      32'(buf_state_q[1] inside {BUF_FULL, BUF_XFORM, BUF_DONE}));
  // A bank's request is formed only by its owner, the phase of its own buffer.
  for (genvar bank = 0; bank < int'(NUM_BANKS); bank++) begin : g_owner_chk
    a_bank_request_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_req_d[bank].valid == (bank_src[bank] != '0) &&
        (!bank_src[bank][0] || 1'(unsigned'(bank) >> 1) == ld_sel_q) &&
        (!bank_src[bank][1] || 1'(unsigned'(bank) >> 1) == xf_sel_q) &&
        (!bank_src[bank][2] || 1'(unsigned'(bank) >> 1) == ul_sel_q));
  end
`endif

endmodule

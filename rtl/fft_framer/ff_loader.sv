// fft_framer loader: owns the ring port; writes every accepted sample in its
// cycle 1, reads the commanded window word by word in the other clocks, unpacks
// two samples a word and sends them in order, each with its derotation phase;
// an abandon stops the window (specification, fft_framer, "Schedule", ring
// port, and "Units and ports").

module ff_loader
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG        = FF_CFG_DEFAULT,
    parameter type     SMP_T      = ff_smp_t,
    parameter type     WIN_T      = ff_win_t,
    parameter type     RING_REQ_T = ff_ring_req_t,
    parameter type     RING_RSP_T = ff_ring_rsp_t,
    parameter type     ROT_T      = ff_rot_t
) (
    input  logic                  clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                  rst_n,
    // verilator lint_on SYNCASYNCNET
    input  SMP_T                  smp_i,
    input  WIN_T                  win_i,
    input  logic                  abandon_i,
    output RING_REQ_T             ring_req_o,
    input  RING_RSP_T             ring_rsp_i,
    output ROT_T                  rot_o,
    output logic                  busy_o,
    output logic      [IDX_W-1:0] wr_idx_o,
    output logic      [RING_AW:0] fill_o
);

  // A four-sample FIFO between the ring and the derotator: a read is formed
  // only when no read drives the ring in this clock (one read every two
  // clocks), so the only read outstanding is the one answering now, and the
  // room check needs no in-flight count.
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PW = $clog2(FIFO_DEPTH);
  localparam int unsigned CNT_FIFO_W = FIFO_PW + 1;
  localparam int unsigned LEFT_W = $clog2(CFG.fft_len + 1);
  localparam logic [LEFT_W-1:0] WIN_LEN = LEFT_W'(CFG.fft_len);
  localparam logic [LEFT_W-1:0] LEFT_ONE = LEFT_W'(1);
  localparam logic [RING_AW:0] FILL_FULL = (RING_AW + 1)'(CFG.ring_depth);
  localparam logic [RING_AW:0] FILL_ONE = (RING_AW + 1)'(1);
  localparam logic [CNT_FIFO_W-1:0] FIFO_FULL = CNT_FIFO_W'(FIFO_DEPTH);
  localparam logic [CNT_FIFO_W-1:0] CNT_ONE = CNT_FIFO_W'(1);
  localparam logic [CNT_FIFO_W-1:0] CNT_TWO = CNT_FIFO_W'(2);
  localparam logic [FIFO_PW-1:0] PTR_ONE = FIFO_PW'(1);

  // Which lanes a read brings: its first lane and one or two samples.
  typedef struct packed {
    logic first_lane;
    logic two;
  } rd_tag_t;

  RING_REQ_T                                    req_q;
  rd_tag_t                                      req_tag_q;
  rd_tag_t                                      rsp_tag_q;
  logic                                         rsp_live_q;  // the answer now belongs to the window
  logic                                         active_q;
  logic        [     IDX_W-1:0]                 rd_idx_q;
  logic        [    LEFT_W-1:0]                 rd_left_q;
  logic        [    LEFT_W-1:0]                 emit_left_q;
  logic        [     IDX_W-1:0]                 wr_pend_idx_q;
  logic        [     IDX_W-1:0]                 wr_idx_q;
  logic        [     RING_AW:0]                 fill_q;
  logic        [      PH_W-1:0]                 ph_q;
  logic signed [     CFO_W-1:0]                 cfo_q;
  ff_meta_t                                     meta_q;
  logic        [FIFO_DEPTH-1:0][SMP_WORD_W-1:0] fifo_q;
  logic        [   FIFO_PW-1:0]                 fifo_rd_q;
  logic        [   FIFO_PW-1:0]                 fifo_wr_q;
  logic        [CNT_FIFO_W-1:0]                 fifo_cnt_q;
  ROT_T                                         rot_q;

  logic                                         req_is_read;
  logic                                         req_is_write;
  logic                                         push_valid;
  logic        [CNT_FIFO_W-1:0]                 push_n;
  logic        [SMP_WORD_W-1:0]                 push_first;
  logic        [SMP_WORD_W-1:0]                 push_second;
  logic                                         pop;
  logic        [CNT_FIFO_W-1:0]                 fifo_cnt_next;
  rd_tag_t                                      new_tag;
  logic        [CNT_FIFO_W-1:0]                 new_n;
  logic                                         form_read;
  logic        [SMP_WORD_W-1:0]                 head;
  logic        [SMP_WORD_W-1:0]                 lane0;
  logic        [SMP_WORD_W-1:0]                 lane1;
  logic                                         first_pop;
  logic                                         last_pop;

  assign req_is_read = req_q.valid && !req_q.write;
  assign req_is_write = req_q.valid && req_q.write;

  // ---- FIFO push from the ring answer, pop toward the derotator
  assign lane0 = ring_rsp_i.rdata[SMP_WORD_W-1:0];
  assign lane1 = ring_rsp_i.rdata[2*SMP_WORD_W-1:SMP_WORD_W];
  // The answer to a read that was on the port in the abandon clock is dropped.
  assign push_valid = ring_rsp_i.valid && rsp_live_q;
  assign push_n = rsp_tag_q.two ? CNT_TWO : CNT_ONE;
  assign push_first = rsp_tag_q.first_lane ? lane1 : lane0;
  assign push_second = lane1;
  assign pop = active_q && (fifo_cnt_q != '0) && !abandon_i;
  assign head = fifo_q[fifo_rd_q];
  assign fifo_cnt_next = fifo_cnt_q + (push_valid ? push_n : '0) - (pop ? CNT_ONE : '0);
  assign first_pop = pop && (emit_left_q == WIN_LEN);
  assign last_pop = pop && (emit_left_q == LEFT_ONE);

  // ---- next read: the word of rd_idx, one lane if the window starts odd or
  // only one sample is left
  assign new_tag.first_lane = rd_idx_q[0];
  assign new_tag.two = !rd_idx_q[0] && (rd_left_q != LEFT_ONE);
  assign new_n = new_tag.two ? CNT_TWO : CNT_ONE;
  // The sample write always wins the port.
  assign form_read = active_q && !abandon_i && !smp_i.valid && !req_is_read &&
                     (rd_left_q != '0) && (fifo_cnt_next + new_n <= FIFO_FULL);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q         <= '0;
      req_tag_q     <= '0;
      rsp_tag_q     <= '0;
      rsp_live_q    <= 1'b0;
      wr_pend_idx_q <= '0;
      wr_idx_q      <= '0;
      fill_q        <= '0;
    end else begin
      if (smp_i.valid) begin
        req_q.valid   <= 1'b1;
        req_q.write   <= 1'b1;
        req_q.addr    <= smp_i.idx[RING_AW-1:0];
        req_q.wdata   <= {smp_i.q, smp_i.i};
        wr_pend_idx_q <= smp_i.idx;
      end else if (form_read) begin
        req_q.valid <= 1'b1;
        req_q.write <= 1'b0;
        req_q.addr  <= rd_idx_q[RING_AW-1:0];
        req_q.wdata <= '0;
        req_tag_q   <= new_tag;
      end else begin
        req_q <= '0;
      end
      if (req_is_read) begin
        rsp_tag_q <= req_tag_q;
      end
      rsp_live_q <= req_is_read && !abandon_i;
      // The write completes at the end of its clock.
      if (req_is_write) begin
        wr_idx_q <= wr_pend_idx_q;
        if (fill_q != FILL_FULL) begin
          fill_q <= fill_q + FILL_ONE;
        end
      end
    end
  end

  // ---- window progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      rd_idx_q    <= '0;
      rd_left_q   <= '0;
      emit_left_q <= '0;
      fifo_rd_q   <= '0;
      fifo_wr_q   <= '0;
      fifo_cnt_q  <= '0;
      ph_q        <= '0;
      cfo_q       <= '0;
      meta_q      <= '0;
    end else if (abandon_i) begin
      // The window is abandoned: nothing of it is read or sent any more.
      active_q   <= 1'b0;
      rd_left_q  <= '0;
      fifo_rd_q  <= '0;
      fifo_wr_q  <= '0;
      fifo_cnt_q <= '0;
    end else begin
      if (win_i.valid) begin
        active_q    <= 1'b1;
        rd_idx_q    <= win_i.start;
        rd_left_q   <= WIN_LEN;
        emit_left_q <= WIN_LEN;
        ph_q        <= win_i.phase;
        cfo_q       <= win_i.cfo;
        meta_q      <= win_i.meta;
      end else begin
        if (form_read) begin
          rd_idx_q  <= rd_idx_q + IDX_W'(new_n);
          rd_left_q <= rd_left_q - LEFT_W'(new_n);
        end
        if (pop) begin
          emit_left_q <= emit_left_q - LEFT_ONE;
          // phi(d + 1) = phi(d) - cfo, mod 2^25
          ph_q        <= ph_q - $unsigned(PH_W'(cfo_q));
        end
        if (last_pop) begin
          active_q <= 1'b0;
        end
      end
      if (push_valid) begin
        fifo_wr_q <= fifo_wr_q + FIFO_PW'(push_n);
      end
      if (pop) begin
        fifo_rd_q <= fifo_rd_q + PTR_ONE;
      end
      fifo_cnt_q <= fifo_cnt_next;
    end
  end

  // FIFO storage: datapath, always written before read.
  always_ff @(posedge clk) begin
    if (push_valid) begin
      fifo_q[fifo_wr_q] <= push_first;
      if (rsp_tag_q.two) begin
        fifo_q[fifo_wr_q+PTR_ONE] <= push_second;
      end
    end
  end

  // ---- sample to the derotator (registered)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_q <= '0;
    end else begin
      rot_q.valid <= pop;
      rot_q.first <= first_pop;
      rot_q.last  <= last_pop;
      if (pop) begin
        rot_q.i     <= $signed(head[SAMPLE_W-1:0]);
        rot_q.q     <= $signed(head[SMP_WORD_W-1:SAMPLE_W]);
        rot_q.phase <= ph_q;
        rot_q.meta  <= meta_q;
      end
    end
  end

  assign ring_req_o = req_q;
  assign rot_o      = rot_q;
  assign busy_o     = active_q;
  assign wr_idx_o   = wr_idx_q;
  assign fill_o     = fill_q;

  // ---- assertions
`ifndef SYNTHESIS
  logic [LEFT_W:0] chk_reads_q;  // ring reads of the current window

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_reads_q <= '0;
    end else if (win_i.valid) begin
      chk_reads_q <= '0;
    end else if (req_is_read) begin
      chk_reads_q <= chk_reads_q + 1'b1;
    end
  end

  a_write_in_cycle_1 :
  assert property (@(posedge clk) disable iff (!rst_n) smp_i.valid |=> req_is_write);
  a_no_read_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) req_is_read |=> !req_is_read);
  a_win_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) win_i.valid |-> !active_q);
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_cnt_q <= FIFO_FULL);
  a_fifo_empty_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !active_q |-> fifo_cnt_q == '0);
  a_reads_per_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_reads_q <= (LEFT_W + 1)'(CFG.fft_len / 2 + 1));
  a_first_last_once :
  assert property (@(posedge clk) disable iff (!rst_n) rot_o.valid && rot_o.first |-> !rot_o.last);
  // The abandon rule: no window command in the abandon clock; from the next
  // clock the loader is idle, its FIFO empty, nothing sent and no read on the
  // port, and the answer of the last read is not pushed.
  a_no_win_on_abandon :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i |-> !win_i.valid);
  a_abandon_stops :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i |=>
      !active_q && fifo_cnt_q == '0 && !rot_o.valid && !req_is_read);
  a_abandoned_answer_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i && req_is_read |=> !push_valid);
  a_answer_only_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> active_q);
  // Counterparts of the loader's part of the framer's proof (fft_framer, "Proofs",
  // ff_framer): a write only for a presented sample, at its address; reads that walk
  // the window from its first sample; the samples to the derotator counted from
  // first to last, each with its phase; the written index.
  logic [IDX_W-1:0] chk_rd_next_q;
  logic [LEFT_W:0] chk_sent_q;
  logic [PH_W-1:0] chk_phase_q;
  logic signed [CFO_W-1:0] chk_cfo_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_rd_next_q <= '0;
      chk_sent_q    <= '0;
      chk_phase_q   <= '0;
      chk_cfo_q     <= '0;
    end else if (win_i.valid) begin
      chk_rd_next_q <= win_i.start;
      chk_sent_q    <= '0;
      chk_phase_q   <= win_i.phase;
      chk_cfo_q     <= win_i.cfo;
    end else begin
      if (req_is_read) chk_rd_next_q <= chk_rd_next_q + (req_tag_q.two ? 16'd2 : 16'd1);
      if (rot_o.valid) begin
        chk_sent_q  <= rot_o.last ? '0 : chk_sent_q + 1'b1;
        chk_phase_q <= chk_phase_q - $unsigned(PH_W'(chk_cfo_q));
      end
    end
  end

  a_write_only_sample :
  assert property (@(posedge clk) disable iff (!rst_n) req_is_write |-> $past(smp_i.valid));
  a_write_address :
  assert property (@(posedge clk) disable iff (!rst_n) smp_i.valid |=> req_q.addr == $past(
      smp_i.idx[RING_AW-1:0]
  ));
  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) req_is_read |->
      req_q.addr == chk_rd_next_q[RING_AW-1:0]);
  a_rot_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) rot_o.valid |->
      rot_o.first == (chk_sent_q == '0) && rot_o.last == (32'(chk_sent_q) == CFG.fft_len - 1) &&
      rot_o.phase == chk_phase_q);
  a_written_index :
  assert property (@(posedge clk) disable iff (!rst_n) req_is_write |=> wr_idx_o == $past(
      wr_pend_idx_q
  ));
`endif

endmodule

// Proof harness of ff_fft_ctrl: bank ownership, buffer phases, the load and unload
// handshakes, whole windows and the abandon rule of the transform engine
// (specification, fft_framer, "Units and ports" and "Schedule"), for SymbiYosys.

module fv_ff_engine
  import ff_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input ff_ld_t                        ld_i,
    input logic                          abandon_i,
    input logic                          fout_ready_i,
    input ff_bank_rsp_t [           3:0] bank_rsp_i,
    input logic                          bf_wr_valid_i,
    input logic         [BUF_WORD_W-1:0] bf_sum_i,
    input logic         [BUF_WORD_W-1:0] bf_diff_i,
    input logic         [           1:0] bf_cls_i
);

  localparam int unsigned NUM_BUFS = 2;
  localparam logic [2:0] EMPTY = 3'd0;
  localparam logic [2:0] LOAD = 3'd1;
  localparam logic [2:0] FULL = 3'd2;
  localparam logic [2:0] XFORM = 3'd3;
  localparam logic [2:0] DONE = 3'd4;
  localparam logic [2:0] UNLOAD = 3'd5;
  localparam logic [BIN_W-1:0] BIN_LAST = BIN_W'(FFT_N - 1);

  logic                       ld_ready;
  ff_fout_t                   fout;
  logic                       idle;
  logic         [        1:0] abandon_bufs;
  ff_bank_req_t [        3:0] bank_req;
  logic                       bf_start;
  logic                       bf_swap;
  logic                       bf_buf;
  logic         [        1:0] bf_shift;
  logic         [BANK_AW-1:0] bf_idx;

  ff_fft_ctrl #(
      .CFG       (FF_CFG_DEFAULT),
      .LD_T      (ff_ld_t),
      .FOUT_T    (ff_fout_t),
      .BANK_REQ_T(ff_bank_req_t),
      .BANK_RSP_T(ff_bank_rsp_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_i          (ld_i),
      .abandon_i     (abandon_i),
      .ld_ready_o    (ld_ready),
      .fout_o        (fout),
      .fout_ready_i  (fout_ready_i),
      .idle_o        (idle),
      .abandon_bufs_o(abandon_bufs),
      .bank_req_o    (bank_req),
      .bank_rsp_i    (bank_rsp_i),
      .bf_start_o    (bf_start),
      .bf_swap_o     (bf_swap),
      .bf_buf_o      (bf_buf),
      .bf_shift_o    (bf_shift),
      .bf_idx_o      (bf_idx),
      .bf_wr_valid_i (bf_wr_valid_i),
      .bf_sum_i      (bf_sum_i),
      .bf_diff_i     (bf_diff_i),
      .bf_cls_i      (bf_cls_i)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- environment
  // The load port as the framer and the derotator drive it: a window starts (first)
  // only while ld_ready_o is high, then exactly 512 values in order with gaps, last on
  // the 512th; an abandon ends the load, and nothing of it comes after the abandon
  // clock (proofs ff_framer, ff_derot). In the abandon clock ld_i is free.
  logic             env_loading_q;
  logic [BIN_W-1:0] env_cnt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_loading_q <= 1'b0;
      env_cnt_q     <= '0;
    end else if (abandon_i) begin
      env_loading_q <= 1'b0;
      env_cnt_q     <= '0;
    end else if (ld_i.valid) begin
      env_loading_q <= !ld_i.last;
      env_cnt_q     <= ld_i.last ? '0 : env_cnt_q + 1'b1;
    end
  end

  always_comb begin
    if (!abandon_i) begin
      assume (ld_i.valid || (!ld_i.first && !ld_i.last));
      if (ld_i.valid && !env_loading_q) assume (ld_i.first && !ld_i.last && ld_ready);
      if (ld_i.valid && env_loading_q)
        assume (!ld_i.first && (ld_i.last == (env_cnt_q == BIN_LAST)));
    end
    // The butterfly's class of a result is 0, 1 or 2 (ff_fft_bfly's comp_cls).
    assume (bf_cls_i <= 2'd2);
  end

  // ---------------------------------------------------------------- reference
  logic [2:0] state0;
  logic [2:0] state1;
  logic take;
  logic held_q;  // a value was on fout_o and not taken in the last clock
  ff_fout_t fout_q;
  logic [BIN_W-1:0] next_bin_q;  // bin the stream owes next
  logic [ff_pkg::EXP_W+$bits(ff_meta_t)-1:0] win_tag_q;  // exponent and meta of bin 0
  logic abandon_q;
  logic [2:0] state0_q;
  logic [2:0] state1_q;
  logic pop_last_q;
  logic ul_sel_q;
  logic ready_q;
  logic first_q;  // a first value was taken in the last clock
  logic last_q;  // a last value was taken in the last clock
  logic last_sel_q;
  logic [1:0] busy_bufs;

  assign state0 = 3'(dut.buf_state_q[0]);
  assign state1 = 3'(dut.buf_state_q[1]);
  assign take = fout.valid && fout_ready_i;
  assign busy_bufs = 2'((state0 == FULL) || (state0 == XFORM) || (state0 == DONE)) +
      2'((state1 == FULL) || (state1 == XFORM) || (state1 == DONE));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      next_bin_q <= '0;
      win_tag_q  <= '0;
      abandon_q  <= 1'b0;
      state0_q   <= EMPTY;
      state1_q   <= EMPTY;
      pop_last_q <= 1'b0;
      ul_sel_q   <= 1'b0;
      ready_q    <= 1'b0;
      first_q    <= 1'b0;
      last_q     <= 1'b0;
      last_sel_q <= 1'b0;
    end else begin
      held_q     <= fout.valid && !fout_ready_i;
      abandon_q  <= abandon_i;
      state0_q   <= state0;
      state1_q   <= state1;
      pop_last_q <= take && fout.last;
      ul_sel_q   <= dut.ul_sel_q;
      ready_q    <= ld_ready;
      first_q    <= dut.ld_take && ld_i.first;
      last_q     <= dut.ld_take && ld_i.last;
      last_sel_q <= dut.ld_sel_q;
      if (take) begin
        next_bin_q <= fout.last ? '0 : fout.bin + 1'b1;
        if (fout.bin == '0) win_tag_q <= {fout.exponent, fout.meta};
      end
    end
  end

  always_ff @(posedge clk) fout_q <= fout;

  // Owners of the four banks (2 * buffer + bank) this clock, and last clock's.
  logic [3:0] own_ld;
  logic [3:0] own_xf;
  logic [3:0] own_ul;
  logic [3:0] own_ld_q;
  logic [3:0] own_xf_q;
  logic [3:0] own_ul_q;
  logic       xf_wr_q;
  logic [3:0] req_ok;

  always_comb begin
    for (int bank = 0; bank < 4; bank++) begin
      own_ld[bank] = dut.ld_take && (2'(bank) == {dut.ld_sel_q, ^dut.ld_n});
      own_xf[bank] = (dut.xf_rd || dut.xf_wr) && (bank[1] == dut.xf_sel_q);
      own_ul[bank] = dut.ul_rd && (2'(bank) == {dut.ul_sel_q, dut.ul_bank});
      req_ok[bank] = (bank_req[bank].valid == (own_ld_q[bank] || own_xf_q[bank] || own_ul_q[bank])) &&
          (!own_ld_q[bank] || bank_req[bank].write) && (!own_ul_q[bank] || !bank_req[bank].write) &&
          (!own_xf_q[bank] || (bank_req[bank].write == xf_wr_q));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_ld_q <= '0;
      own_xf_q <= '0;
      own_ul_q <= '0;
      xf_wr_q  <= 1'b0;
    end else begin
      own_ld_q <= own_ld;
      own_xf_q <= own_xf;
      own_ul_q <= own_ul;
      xf_wr_q  <= dut.xf_wr;
    end
  end

  // ---------------------------------------------------------------- properties
  // One owner per bank port: each clock at most one phase claims a bank (the load
  // the bank of its value's address in the load pointer's buffer, the transform both
  // banks of the transform pointer's buffer, the unload the bank of its bin in the
  // unload pointer's buffer), and a bank's request in the next clock is exactly its
  // owner's: a write for the load, a read for the unload, the transform's read or
  // write.
  a_bank_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      {own_ld[0], own_xf[0], own_ul[0]}
  ) <= 1) && ($countones(
      {own_ld[1], own_xf[1], own_ul[1]}
  ) <= 1) && ($countones(
      {own_ld[2], own_xf[2], own_ul[2]}
  ) <= 1) && ($countones(
      {own_ld[3], own_xf[3], own_ul[3]}
  ) <= 1));
  a_bank_request :
  assert property (@(posedge clk) disable iff (!rst_n) req_ok[0] && req_ok[1] && req_ok[2] && req_ok[3]);
  // Each buffer in exactly one phase, and each sequence only on a buffer in its own
  // phase: the load on EMPTY (first) or LOAD, the transform on FULL (start) or XFORM,
  // the unload on DONE (first read) or UNLOAD.
  a_phase_legal :
  assert property (@(posedge clk) disable iff (!rst_n) (state0 <= UNLOAD) && (state1 <= UNLOAD));
  a_load_own_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !dut.ld_take ||
      (3'(dut.buf_state_q[dut.ld_sel_q]) == (ld_i.first ? EMPTY : LOAD)));
  a_xform_own_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !dut.xf_run ||
      (3'(dut.buf_state_q[dut.xf_sel_q]) == (dut.xf_active_q ? XFORM : FULL)));
  a_unload_own_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !dut.ul_rd ||
      (3'(dut.buf_state_q[dut.ul_sel_q]) == DONE) || (3'(dut.buf_state_q[dut.ul_sel_q]) == UNLOAD));
  // Load handshake: every value with valid is taken (no back pressure), ld_ready_o
  // is high exactly when the load pointer's buffer is free and falls after first,
  // and the buffer is FULL after its 512th value.
  a_load_taken :
  assert property (@(posedge clk) disable iff (!rst_n) !(ld_i.valid && !abandon_i) || dut.ld_take);
  a_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      ld_ready == (3'(dut.buf_state_q[dut.ld_sel_q]) == EMPTY));
  // Once high, ld_ready_o stays high until a first value is taken: the framer's
  // window command finds the engine ready when its first value arrives.
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(ready_q && !first_q) || ld_ready);
  a_ready_falls_after_first :
  assert property (@(posedge clk) disable iff (!rst_n) !first_q || !ld_ready);
  a_full_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !last_q || (3'(dut.buf_state_q[last_sel_q]) == FULL));
  // Unload handshake: a value not taken is held; bins in order 0 .. 511, last on bin
  // 511; exponent and meta constant through a window.
  a_fout_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !held_q || (fout.valid && (fout == fout_q)));
  a_fout_bin_order :
  assert property (@(posedge clk) disable iff (!rst_n) !fout.valid || (fout.bin == next_bin_q));
  a_fout_last :
  assert property (@(posedge clk) disable iff (!rst_n) !fout.valid || (fout.last == (fout.bin == BIN_LAST)));
  a_fout_window_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fout.valid || (fout.bin == '0) || ({fout.exponent, fout.meta} == win_tag_q));
  // No partial window: a buffer in UNLOAD stays there until its bin 511 is taken,
  // abandon or not; values leave only from it.
  a_unload_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((state0_q == UNLOAD) && !(pop_last_q && !ul_sel_q)) || (state0 == UNLOAD));
  a_unload_whole_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((state1_q == UNLOAD) && !(pop_last_q && ul_sel_q)) || (state1 == UNLOAD));
  a_out_from_unload :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fout.valid || (3'(dut.buf_state_q[dut.ul_sel_q]) == UNLOAD));
  // The abandon rule: in the abandon clock no value is taken, no bank access of the
  // transform or the load is formed and no unload starts; from the next clock every
  // buffer not unloading is EMPTY, the transform is stopped and ld_ready_o is high;
  // the load and transform pointers then name the buffer that is not unloading
  // (the unload pointer's if none is); abandon_bufs_o counts the buffers in FULL,
  // XFORM or DONE.
  a_abandon_no_work :
  assert property (@(posedge clk) disable iff (!rst_n) !abandon_i || ((own_ld == '0) &&
      (own_xf == '0) && (!dut.ul_rd || (3'(dut.buf_state_q[dut.ul_sel_q]) == UNLOAD))));
  a_abandon_empties :
  assert property (@(posedge clk) disable iff (!rst_n) !abandon_q ||
      (((state0 == EMPTY) || (state0 == UNLOAD)) && ((state1 == EMPTY) || (state1 == UNLOAD)) &&
      !dut.xf_active_q && ld_ready));
  a_abandon_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) !abandon_q ||
      ((dut.ld_sel_q == dut.xf_sel_q) &&
      ((state0 == UNLOAD) ? dut.ld_sel_q : ((state1 == UNLOAD) ? !dut.ld_sel_q :
      (dut.ld_sel_q == dut.ul_sel_q)))));
  a_abandon_count :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_bufs == (abandon_i ? busy_bufs : 2'd0));

  // ---------------------------------------------------------------- strengthening
  // The engine's counters and pointers against its buffer phases and the load port.
  logic [2:0] ld_state;
  logic [2:0] xf_state;
  logic [2:0] ul_state;
  logic [2:0] other_xf;

  assign ld_state = 3'(dut.buf_state_q[dut.ld_sel_q]);
  assign xf_state = 3'(dut.buf_state_q[dut.xf_sel_q]);
  assign ul_state = 3'(dut.buf_state_q[dut.ul_sel_q]);
  assign other_xf = 3'(dut.buf_state_q[!dut.xf_sel_q]);

  a_inv_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      (env_loading_q == (ld_state == LOAD)) &&
      (env_loading_q ? (dut.ld_cnt_q == env_cnt_q) && (env_cnt_q != '0) : (env_cnt_q == '0)) &&
      (3'(dut.buf_state_q[!dut.ld_sel_q]) != LOAD) && (dut.idle_q == ((state0 == EMPTY) && (state1 == EMPTY))));
  a_inv_xform :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dut.xf_active_q == (xf_state == XFORM)) && (other_xf != XFORM) &&
      (!dut.xf_active_q || ((dut.xf_stage_q <= 4'(FFT_LOG2 - 1)) &&
      (32'(dut.xf_tick_q) <= STAGE_CLKS - 1))) &&
      (32'(dut.xf_shift_q) <= SHIFT_MAX) && (32'(dut.xf_cls_q) <= SHIFT_MAX) &&
      (32'(dut.ld_cls_q) <= SHIFT_MAX) && (32'(dut.buf_sh0_q[0]) <= SHIFT_MAX) &&
      (32'(dut.buf_sh0_q[1]) <= SHIFT_MAX));
  a_inv_unload :
  assert property (@(posedge clk) disable iff (!rst_n)
      (3'(dut.buf_state_q[!dut.ul_sel_q]) != UNLOAD) &&
      ((ul_state == UNLOAD) ? ((10'(dut.ul_cnt_q) == 10'(dut.out_bin_q) + 10'(dut.fifo_cnt_q) +
      10'(dut.ul_inflight)) && (dut.out_bin_q == next_bin_q) && (32'(dut.ul_cnt_q) <= FFT_N) &&
      (4'(dut.fifo_cnt_q) + 4'(dut.ul_inflight) <= 4'd4)) :
      ((dut.ul_cnt_q == '0) && (dut.out_bin_q == '0) && (dut.fifo_cnt_q == '0) &&
      (dut.ul_pipe_q == '0) && (next_bin_q == '0))) &&
      (dut.fifo_wr_q == dut.fifo_rd_q + 2'(dut.fifo_cnt_q)));
  a_inv_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((ul_state == UNLOAD) && (dut.out_bin_q != '0)) ||
      (win_tag_q == {dut.buf_exp_q[dut.ul_sel_q], dut.buf_meta_q[dut.ul_sel_q]}));

endmodule

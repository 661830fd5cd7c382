// chan_est reference load port: one bin and one complex reference value per
// transfer, or a clear; the table sweep, the squares on the quality unit's
// multipliers, the divider, the table write and the table status (specification,
// chan_est, "Schedule", load port, and "Bit-true arithmetic", table status).

module ce_load
  import ce_pkg::*;
#(
    parameter type RAM_REQ_T = ce_ram_req_t,
    parameter type RAM_RSP_T = ce_ram_rsp_t,
    parameter type SQ_REQ_T  = ce_sq_req_t,
    parameter type SQ_RSP_T  = ce_sq_rsp_t,
    parameter type TBL_T     = ce_tbl_t
) (
    input  logic                     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                     ld_valid_i,
    output logic                     ld_ready_o,
    input  logic                     ld_clear_i,
    input  logic        [ BIN_W-1:0] ld_bin_i,
    input  logic signed [ REF_W-1:0] ld_i_i,
    input  logic signed [ REF_W-1:0] ld_q_i,
    output logic                     ld_busy_o,
    output logic                     tbl_complete_o,
    output logic        [NBIN_W-1:0] tbl_count_o,
    output RAM_REQ_T                 ld_req_o,        // the pending RAM request
    input  logic                     ld_gnt_i,        // placed in the request register
    input  RAM_RSP_T                 rsp_i,
    output SQ_REQ_T                  sq_req_o,        // the pending squares
    input  logic                     sq_gnt_i,
    input  SQ_RSP_T                  sq_rsp_i,
    output TBL_T                     tbl_o,
    input  logic                     in_frame_i,
    output logic                     ldframe_o
);

  localparam logic [NBIN_W-1:0] COUNT_FULL = NBIN_W'(FFT_N);
  localparam logic [RAM_AW-1:0] SWEEP_LAST = RAM_AW'(FFT_N - 1);
  localparam logic [RF_W-1:0] F_EMPTY = RF_W'(FMIN_INIT);
  localparam ce_ent_t ENT_UNLOADED = '{f: RF_W'(RF_UNLOADED), qq: '0, qi: '0};
  localparam ce_ent_t ENT_ZERO = '{f: '0, qq: '0, qi: '0};

  ce_ld_state_e              state_q;
  logic                      ready_q;
  logic                      busy_q;
  logic                      ldframe_q;
  logic         [RAM_AW-1:0] sweep_ptr_q;
  logic         [NBIN_W-1:0] count_q;
  logic                      complete_q;
  logic         [  RF_W-1:0] fmin_q;
  logic                      rd_pend_q;  // the old entry's read not yet granted
  logic                      sq_pend_q;  // the squares not yet granted
  logic                      old_got_q;  // the old entry captured
  logic                      sq_got_q;  // the squares captured

  // Datapath of the transfer in progress (written at the transfer, no reset).
  logic         [ BIN_W-1:0] bin_q;
  logic signed  [ REF_W-1:0] a_q;
  logic signed  [ REF_W-1:0] b_q;
  logic                      zero_q;
  logic         [ NSQ_W-1:0] n_q;
  ce_ent_t                   ent_q;
  ce_ent_t                   ent_old_q;  // the bin's entry before the write
  logic                      old_unloaded;

  logic                      take;
  logic                      old_now;
  logic                      sq_now;
  logic                      old_have;
  logic                      sq_have;
  logic                      div_start;
  logic                      div_done;
  logic signed  [  RQ_W-1:0] div_qi;
  logic signed  [  RQ_W-1:0] div_qq;
  logic         [  RF_W-1:0] div_f;
  logic                      div_busy;
  ce_ent_t                   ent_rd;
  ce_ent_t                   ent_wr;
  logic                      write_pend;
  logic                      write_done;
  logic         [NBIN_W-1:0] count_next;

  assign take = ld_valid_i && ready_q;

  // The old entry and the squares are captured in the clock they arrive.
  assign ent_rd = ce_ent_t'(rsp_i.rdata[RAM_W-1:HALF_W]);
  assign old_now = (state_q == CE_LD_ISSUE || state_q == CE_LD_WAIT) && !rd_pend_q && !old_got_q &&
      rsp_i.valid && rsp_i.owner == CE_OWNER_LOADER;
  assign sq_now = (state_q == CE_LD_ISSUE || state_q == CE_LD_WAIT) && !sq_pend_q && !sq_got_q &&
      sq_rsp_i.valid;
  assign old_have = old_got_q || old_now;
  assign sq_have = sq_got_q || sq_now;

  assign div_start = (state_q == CE_LD_NORM);

  ce_div u_div (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(div_start),
      .n_i    (n_q),
      .a_i    (a_q),
      .b_i    (b_q),
      .done_o (div_done),
      .qi_o   (div_qi),
      .qq_o   (div_qq),
      .f_o    (div_f),
      .busy_o (div_busy)
  );

  // The write is pending from the divider's done clock on (WRITE for the rest).
  assign write_pend = (state_q == CE_LD_WRITE) || (state_q == CE_LD_DIV && div_done);
  assign ent_wr = (state_q == CE_LD_WRITE) ? ent_q : '{f: div_f, qq: div_qq, qi: div_qi};
  assign write_done = write_pend && ld_gnt_i;
  // Unloaded: zero quotients with a non-zero exponent (the sweep's code).
  assign old_unloaded = (ent_old_q.qi == '0) && (ent_old_q.qq == '0) && (ent_old_q.f != '0);
  assign count_next = count_q + NBIN_W'(old_unloaded);

  always_comb begin
    ld_req_o       = '0;
    ld_req_o.owner = CE_OWNER_LOADER;
    ld_req_o.half  = CE_HALF_TABLE;
    if (state_q == CE_LD_SWEEP) begin
      ld_req_o.valid = 1'b1;
      ld_req_o.write = 1'b1;
      ld_req_o.addr  = sweep_ptr_q;
      ld_req_o.wdata = ENT_UNLOADED;
    end else if (state_q == CE_LD_ISSUE && rd_pend_q) begin
      ld_req_o.valid = 1'b1;
      ld_req_o.addr  = bin_q;
    end else if (write_pend) begin
      ld_req_o.valid = 1'b1;
      ld_req_o.write = 1'b1;
      ld_req_o.addr  = bin_q;
      ld_req_o.wdata = ent_wr;
    end
  end

  always_comb begin
    sq_req_o       = '0;
    sq_req_o.valid = (state_q == CE_LD_ISSUE) && sq_pend_q;
    sq_req_o.a     = a_q;
    sq_req_o.b     = b_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= CE_LD_SWEEP;
      ready_q     <= 1'b0;
      busy_q      <= 1'b1;
      ldframe_q   <= 1'b0;
      sweep_ptr_q <= '0;
      count_q     <= '0;
      complete_q  <= 1'b0;
      fmin_q      <= F_EMPTY;
      rd_pend_q   <= 1'b0;
      sq_pend_q   <= 1'b0;
      old_got_q   <= 1'b0;
      sq_got_q    <= 1'b0;
    end else begin
      ldframe_q <= take && in_frame_i;
      case (state_q)
        CE_LD_SWEEP: begin
          if (ld_gnt_i) begin
            sweep_ptr_q <= sweep_ptr_q + 1'b1;
            if (sweep_ptr_q == SWEEP_LAST) begin
              state_q <= CE_LD_IDLE;
              ready_q <= 1'b1;
              busy_q  <= 1'b0;
            end
          end
        end
        CE_LD_IDLE: begin
          if (take) begin
            ready_q <= 1'b0;
            busy_q  <= 1'b1;
            if (ld_clear_i) begin
              state_q     <= CE_LD_SWEEP;
              sweep_ptr_q <= '0;
              count_q     <= '0;
              complete_q  <= 1'b0;
              fmin_q      <= F_EMPTY;
            end else begin
              state_q   <= CE_LD_ISSUE;
              rd_pend_q <= 1'b1;
              sq_pend_q <= (ld_i_i != '0) || (ld_q_i != '0);
              old_got_q <= 1'b0;
              sq_got_q  <= (ld_i_i == '0) && (ld_q_i == '0);
            end
          end
        end
        CE_LD_ISSUE, CE_LD_WAIT: begin
          if (ld_gnt_i && rd_pend_q) begin
            rd_pend_q <= 1'b0;
          end
          if (sq_gnt_i && sq_pend_q) begin
            sq_pend_q <= 1'b0;
          end
          if (old_now) begin
            old_got_q <= 1'b1;
          end
          if (sq_now) begin
            sq_got_q <= 1'b1;
          end
          if (state_q == CE_LD_ISSUE) begin
            if ((!rd_pend_q || ld_gnt_i) && (!sq_pend_q || sq_gnt_i)) begin
              state_q <= CE_LD_WAIT;
            end
          end else if (old_have && sq_have) begin
            state_q <= zero_q ? CE_LD_WRITE : CE_LD_NORM;
          end
        end
        CE_LD_NORM: begin
          state_q <= CE_LD_DIV;
        end
        CE_LD_DIV: begin
          if (div_done) begin
            state_q <= CE_LD_WRITE;
          end
        end
        CE_LD_WRITE: begin
        end
        default: begin
          state_q <= CE_LD_IDLE;
        end
      endcase
      // The write (from WRITE or from the divider's done clock) ends the transfer.
      if (write_done) begin
        state_q    <= CE_LD_IDLE;
        ready_q    <= 1'b1;
        busy_q     <= 1'b0;
        count_q    <= count_next;
        complete_q <= (count_next == COUNT_FULL);
        if ((ent_wr.qi != '0 || ent_wr.qq != '0) && ent_wr.f < fmin_q) begin
          fmin_q <= ent_wr.f;
        end
      end
    end
  end

  // The macro's word goes into ent_old_q with no logic (its clock-to-out leaves
  // no room for the decode in the same clock).
  always_ff @(posedge clk) begin
    if (old_now) begin
      ent_old_q <= ent_rd;
    end
    if (take && !ld_clear_i) begin
      bin_q  <= ld_bin_i;
      a_q    <= ld_i_i;
      b_q    <= ld_q_i;
      zero_q <= (ld_i_i == '0) && (ld_q_i == '0);
    end
    if (sq_now) begin
      n_q <= sq_rsp_i.a2 + sq_rsp_i.b2;
    end
    if (state_q == CE_LD_WAIT && old_have && sq_have && zero_q) begin
      ent_q <= ENT_ZERO;
    end else if (state_q == CE_LD_DIV && div_done) begin
      ent_q <= '{f: div_f, qq: div_qq, qi: div_qi};
    end
  end

  always_comb begin
    tbl_o            = '0;
    tbl_o.complete   = complete_q;
    tbl_o.count      = count_q;
    tbl_o.fmin       = fmin_q;
    tbl_o.sweeping   = (state_q == CE_LD_SWEEP);
    tbl_o.sweep_ptr  = sweep_ptr_q;
    // An estimate opening in this clock reads the sweep state after it.
    tbl_o.clear_take = take && ld_clear_i;
  end

  assign ld_ready_o     = ready_q;
  assign ld_busy_o      = busy_q;
  assign tbl_complete_o = complete_q;
  assign tbl_count_o    = count_q;
  assign ldframe_o      = ldframe_q;

  // ---- assertions
`ifndef SYNTHESIS
  a_ready_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ready_q == (state_q == CE_LD_IDLE))
  else $error("ce_load: ready outside IDLE");
  a_busy_inverse :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q == !ready_q);
  a_hold_rule :
  assert property (@(posedge clk) disable iff (!rst_n) ld_valid_i && !ld_ready_o |=>
      ld_valid_i && $stable(
      {ld_clear_i, ld_bin_i, ld_i_i, ld_q_i}
  ))
  else $error("ce_load: the host did not hold a transfer that was not taken");
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_FULL);
  a_complete_is_full :
  assert property (@(posedge clk) disable iff (!rst_n) complete_q == (count_q == COUNT_FULL));
  // A transfer holds the port for at least its schedule's clocks.
  logic [5:0] chk_clks_q;
  logic       chk_zero_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_clks_q <= '0;
      chk_zero_q <= 1'b0;
    end else if (take) begin
      chk_clks_q <= 6'd1;
      chk_zero_q <= ld_clear_i || ((ld_i_i == '0) && (ld_q_i == '0));
    end else if (!ready_q && chk_clks_q != '1) begin
      chk_clks_q <= chk_clks_q + 1'b1;
    end
  end
  a_transfer_clocks :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ready_q
  ) && chk_clks_q != '0 |-> 32'(chk_clks_q) >= (chk_zero_q ? LD_ZERO_CLKS : LD_CLKS))
  else $error("ce_load: a transfer finished before its schedule allows");
  // A zero entry never reaches the divider; a non-zero one always does.
  a_divider_start :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !zero_q && n_q != '0 &&
      n_q == unsigned'(32'(a_q) * 32'(a_q) + 32'(b_q) * 32'(b_q)))
  else $error("ce_load: divider started on a zero entry or a wrong square sum");
  a_divider_idle_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      div_busy |-> state_q == CE_LD_DIV || state_q == CE_LD_WRITE)
  else $error("ce_load: divider busy outside the division");
  a_grant_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ld_gnt_i |-> ld_req_o.valid);
  a_squares_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sq_gnt_i |-> sq_req_o.valid);
  // Mask consistency of what is written: zero and unloaded codes carry q = 0.
  a_entry_code :
  assert property (@(posedge clk) disable iff (!rst_n) write_done && state_q != CE_LD_SWEEP |->
      ((ent_wr.qi == '0 && ent_wr.qq == '0) == zero_q) && (!zero_q || ent_wr.f == '0))
  else $error("ce_load: entry code does not match the loaded value");
`endif

endmodule

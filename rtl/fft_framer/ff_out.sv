// fft_framer output stage: a two-entry skid buffer between the engine's unload
// stream and the ports (every output from a flop, ready registered toward the
// engine), the sticky error flags and their saturating counts, the abandoned
// windows among them (specification, fft_framer, "Interface" and "Framing").

module ff_out
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG    = FF_CFG_DEFAULT,
    parameter type     FOUT_T = ff_fout_t
) (
    input  logic                     clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                     rst_n,
    // verilator lint_on SYNCASYNCNET
    input  FOUT_T                    fout_i,
    output logic                     fout_ready_o,
    output logic                     out_valid_o,
    input  logic                     out_ready_i,
    output logic signed [DATA_W-1:0] out_i_o,
    output logic signed [DATA_W-1:0] out_q_o,
    output logic        [ BIN_W-1:0] out_bin_o,
    output logic                     out_last_o,
    output logic                     out_kind_o,
    output logic        [ IDX_W-1:0] out_index_o,
    output logic        [ EXP_W-1:0] out_exp_o,
    output logic                     out_inverse_o,
    input  logic                     early_i,
    input  logic                     restart_i,
    input  logic                     drop_i,
    input  logic                     nocfo_i,
    input  logic                     abandon_load_i,
    input  logic        [       1:0] abandon_bufs_i,
    input  logic                     clr_i,
    output logic                     overrun_o,
    output logic                     restart_o,
    output logic                     drop_o,
    output logic                     nocfo_o,
    output logic                     abandon_o,
    output logic        [ CNT_W-1:0] overrun_cnt_o,
    output logic        [ CNT_W-1:0] restart_cnt_o,
    output logic        [ CNT_W-1:0] drop_cnt_o,
    output logic        [ CNT_W-1:0] abandon_cnt_o,
    input  logic                     framer_busy_i,
    input  logic                     engine_idle_i,
    output logic                     busy_o
);

  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [CNT_W-1:0] CNT_ONE = CNT_W'(1);

  FOUT_T             head_q;
  FOUT_T             skid_q;
  logic              skid_valid_q;
  logic              take_head;
  logic              accept;
  logic              overrun_q;
  logic              restart_q;
  logic              drop_q;
  logic              nocfo_q;
  logic  [CNT_W-1:0] overrun_cnt_q;
  logic  [CNT_W-1:0] restart_cnt_q;
  logic  [CNT_W-1:0] drop_cnt_q;
  logic              abandon_q;
  logic  [CNT_W-1:0] abandon_cnt_q;
  logic  [      1:0] abandon_n;  // windows abandoned in this clock, 0 .. ABANDON_MAX
  logic              busy_q;

  // The engine sees a registered ready: high while the skid entry is free.
  assign fout_ready_o = !skid_valid_q;
  assign accept = fout_i.valid && !skid_valid_q;
  assign take_head = !head_q.valid || out_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= '0;
      skid_valid_q <= 1'b0;
    end else begin
      if (take_head) begin
        if (skid_valid_q) begin
          head_q       <= skid_q;
          skid_valid_q <= 1'b0;
        end else if (accept) begin
          head_q <= fout_i;
        end else begin
          head_q.valid <= 1'b0;
        end
      end else if (accept) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // Skid data: written before it is read (skid_valid_q), no reset.
  always_ff @(posedge clk) begin
    if (accept && !take_head) begin
      skid_q <= fout_i;
    end
  end

  function automatic logic [CNT_W-1:0] count_up(logic [CNT_W-1:0] count, logic clear,
                                                logic event_now);
    logic [CNT_W-1:0] base;
    base = clear ? '0 : count;
    if (event_now && base != CNT_MAX) begin
      return base + CNT_ONE;
    end
    return base;
  endfunction

  // A count that grows by n, saturating: the abandon event counts its windows.
  function automatic logic [CNT_W-1:0] count_add(logic [CNT_W-1:0] count, logic clear,
                                                 logic [1:0] amount);
    logic [CNT_W:0] sum;
    sum = (clear ? '0 : {1'b0, count}) + (CNT_W + 1)'(amount);
    return sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  assign abandon_n = 2'(abandon_load_i) + abandon_bufs_i;

  // Flags and counts: an event in the clock of clr_i is kept.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_q     <= 1'b0;
      restart_q     <= 1'b0;
      drop_q        <= 1'b0;
      nocfo_q       <= 1'b0;
      overrun_cnt_q <= '0;
      restart_cnt_q <= '0;
      drop_cnt_q    <= '0;
      abandon_q     <= 1'b0;
      abandon_cnt_q <= '0;
    end else begin
      overrun_q     <= (overrun_q && !clr_i) || early_i;
      restart_q     <= (restart_q && !clr_i) || restart_i;
      drop_q        <= (drop_q && !clr_i) || drop_i;
      nocfo_q       <= (nocfo_q && !clr_i) || nocfo_i;
      overrun_cnt_q <= count_up(overrun_cnt_q, clr_i, early_i);
      restart_cnt_q <= count_up(restart_cnt_q, clr_i, restart_i);
      drop_cnt_q    <= count_up(drop_cnt_q, clr_i, drop_i);
      abandon_q     <= (abandon_q && !clr_i) || (abandon_n != '0);
      abandon_cnt_q <= count_add(abandon_cnt_q, clr_i, abandon_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= framer_busy_i || !engine_idle_i;
    end
  end

  assign busy_o        = busy_q;
  assign out_valid_o   = head_q.valid;
  assign out_i_o       = head_q.i;
  assign out_q_o       = head_q.q;
  assign out_bin_o     = head_q.bin;
  assign out_last_o    = head_q.last;
  assign out_kind_o    = head_q.meta.kind;
  assign out_index_o   = head_q.meta.index;
  assign out_exp_o     = head_q.exponent;
  assign out_inverse_o = head_q.meta.inverse;
  assign overrun_o     = overrun_q;
  assign restart_o     = restart_q;
  assign drop_o        = drop_q;
  assign nocfo_o       = nocfo_q;
  assign abandon_o     = abandon_q;
  assign overrun_cnt_o = overrun_cnt_q;
  assign restart_cnt_o = restart_cnt_q;
  assign drop_cnt_o    = drop_cnt_q;
  assign abandon_cnt_o = abandon_cnt_q;

  // ---- assertions
`ifndef SYNTHESIS
  localparam int unsigned META_W = 2 + IDX_W + EXP_W;
  logic [ BIN_W-1:0] chk_next_bin_q;
  logic [META_W-1:0] chk_meta_q;  // meta of the window whose bin 0 was taken

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_bin_q <= '0;
      chk_meta_q     <= '0;
    end else if (out_valid_o && out_ready_i) begin
      chk_next_bin_q <= out_last_o ? '0 : out_bin_o + 1'b1;
      if (out_bin_o == '0) begin
        chk_meta_q <= {out_kind_o, out_index_o, out_exp_o, out_inverse_o};
      end
    end
  end

  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && !out_ready_i |=>
      out_valid_o && $stable(
      {out_i_o, out_q_o, out_bin_o, out_last_o, out_kind_o, out_index_o, out_exp_o, out_inverse_o}
  ));
  a_bins_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> out_bin_o == chk_next_bin_q);
  a_last_on_final_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o |-> out_last_o == (32'(out_bin_o) == CFG.fft_len - 1));
  a_window_meta_constant :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && out_bin_o != '0 |->
      {out_kind_o, out_index_o, out_exp_o, out_inverse_o} == chk_meta_q);
  a_counts_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_cnt_q == CNT_MAX && !clr_i |=>
      overrun_cnt_q == CNT_MAX);
  // The abandon rule: at most two windows a pulse, each counted once.
  a_abandon_at_most_two :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(abandon_n) <= ABANDON_MAX);
  a_abandon_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !clr_i && 32'(abandon_cnt_q) + 32'(abandon_n)
      <= 32'(CNT_MAX) |=> abandon_cnt_q == $past(
      abandon_cnt_q + CNT_W'(abandon_n)
  ));
  a_abandon_saturates :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_cnt_q == CNT_MAX && !clr_i |=>
      abandon_cnt_q == CNT_MAX);
  a_abandon_flag :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_n != '0 |=> abandon_o);
  // Counterparts of the output stage's proof (fft_framer, "Proofs", ff_out): every
  // value taken from the engine reaches the ports once and in order (a reference
  // queue of two), the flags and counts of every event, busy_o.
  localparam int unsigned VALUE_W = $bits(FOUT_T) - 1;
  logic [        1:0] chk_cnt_q;
  logic [VALUE_W-1:0] chk_head_q;
  logic [VALUE_W-1:0] chk_next_q;
  logic               chk_take;

  assign chk_take = out_valid_o && out_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cnt_q <= '0;
    end else begin
      chk_cnt_q <= chk_cnt_q + 2'(accept) - 2'(chk_take);
    end
  end

  always_ff @(posedge clk) begin
    if (chk_take) begin
      chk_head_q <= (chk_cnt_q == 2'd2) ? chk_next_q : fout_i[VALUE_W-1:0];
      if (accept) chk_next_q <= fout_i[VALUE_W-1:0];
    end else if (accept) begin
      if (chk_cnt_q == '0) chk_head_q <= fout_i[VALUE_W-1:0];
      else chk_next_q <= fout_i[VALUE_W-1:0];
    end
  end

  a_stream_exact :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o == (chk_cnt_q != '0) &&
      (!out_valid_o || head_q[VALUE_W-1:0] == chk_head_q));
  logic [3:0] chk_flags;
  logic [3:0] chk_events;

  assign chk_flags  = {overrun_q, restart_q, drop_q, nocfo_q};
  assign chk_events = {early_i, restart_i, drop_i, nocfo_i};

  a_flags_rule :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> chk_flags == (($past(
      chk_flags
  ) & {4{!$past(
      clr_i
  )}}) | $past(
      chk_events
  )));
  a_counts_rule :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> overrun_cnt_q == $past(
      count_up(overrun_cnt_q, clr_i, early_i)
  ) && restart_cnt_q == $past(
      count_up(restart_cnt_q, clr_i, restart_i)
  ) && drop_cnt_q == $past(
      count_up(drop_cnt_q, clr_i, drop_i)
  ));
  a_busy_rule :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> busy_o == $past(
      framer_busy_i || !engine_idle_i
  ));
`endif

endmodule

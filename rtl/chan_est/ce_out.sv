// chan_est output stage: a two-entry skid buffer between stage S6 and the ports
// (every output from a flop), the stream's advance, the sticky error flags and
// their saturating counts, and busy_o (specification, chan_est, "Interface",
// "Schedule" and "Windows, frames and errors").

module ce_out
  import ce_pkg::*;
#(
    parameter type OUT_T = ce_out_t,
    parameter type EV_T  = ce_ev_t
) (
    input  logic                        clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                        rst_n,
    // verilator lint_on SYNCASYNCNET
    input  OUT_T                        out_i,
    output logic                        adv_o,
    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output logic signed [   DATA_W-1:0] out_i_o,
    output logic signed [   DATA_W-1:0] out_q_o,
    output logic        [    BIN_W-1:0] out_bin_o,
    output logic                        out_last_o,
    output logic        [   KIND_W-1:0] out_kind_o,
    output logic        [    IDX_W-1:0] out_index_o,
    output logic signed [OUT_EXP_W-1:0] out_exp_o,
    output logic                        out_mask_o,
    input  EV_T                         ev_i,
    input  logic                        ldframe_i,
    input  logic                        clr_i,
    output logic                        noest_o,
    output logic                        single_o,
    output logic                        incomplete_o,
    output logic                        ldframe_o,
    output logic                        missing_o,
    output logic        [    CNT_W-1:0] noest_cnt_o,
    output logic        [    CNT_W-1:0] single_cnt_o,
    output logic        [    CNT_W-1:0] incomplete_cnt_o,
    output logic        [    CNT_W-1:0] ldframe_cnt_o,
    output logic        [    CNT_W-1:0] missing_cnt_o,
    input  logic                        in_busy_i,
    input  logic                        seq_busy_i,
    input  logic                        est_busy_i,
    output logic                        busy_o
);

  localparam int unsigned ADD_W = IDX_W + 2;  // a count plus a missing number
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [ADD_W-1:0] CNT_MAX_EXT = ADD_W'(CNT_MAX);

  OUT_T             head_q;
  OUT_T             skid_q;
  logic             skid_valid_q;
  logic             take_head;
  logic             accept;
  logic             noest_q;
  logic             single_q;
  logic             incomplete_q;
  logic             ldframe_q;
  logic             missing_q;
  logic [CNT_W-1:0] noest_cnt_q;
  logic [CNT_W-1:0] single_cnt_q;
  logic [CNT_W-1:0] incomplete_cnt_q;
  logic [CNT_W-1:0] ldframe_cnt_q;
  logic [CNT_W-1:0] missing_cnt_q;
  logic             busy_q;

  // The pipeline advances while the skid entry is free; S6 then always delivers.
  assign adv_o     = !skid_valid_q;
  assign accept    = out_i.valid && !skid_valid_q;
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
          head_q <= out_i;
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
      skid_q <= out_i;
    end
  end

  // A count adds the event's number, saturating; an event in the clock of clr_i
  // is kept.
  function automatic logic [CNT_W-1:0] count_add(logic [CNT_W-1:0] count, logic clear,
                                                 logic [IDX_W:0] amount);
    logic [ADD_W-1:0] sum;
    sum = (clear ? '0 : ADD_W'(count)) + ADD_W'(amount);
    return (sum > CNT_MAX_EXT) ? CNT_MAX : CNT_W'(sum);
  endfunction

  function automatic logic [IDX_W:0] one_if(logic event_now);
    return event_now ? (IDX_W + 1)'(1) : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noest_q          <= 1'b0;
      single_q         <= 1'b0;
      incomplete_q     <= 1'b0;
      ldframe_q        <= 1'b0;
      missing_q        <= 1'b0;
      noest_cnt_q      <= '0;
      single_cnt_q     <= '0;
      incomplete_cnt_q <= '0;
      ldframe_cnt_q    <= '0;
      missing_cnt_q    <= '0;
    end else begin
      noest_q          <= (noest_q && !clr_i) || ev_i.noest;
      single_q         <= (single_q && !clr_i) || ev_i.single;
      incomplete_q     <= (incomplete_q && !clr_i) || ev_i.incomplete;
      ldframe_q        <= (ldframe_q && !clr_i) || ldframe_i;
      missing_q        <= (missing_q && !clr_i) || (ev_i.missing != '0);
      noest_cnt_q      <= count_add(noest_cnt_q, clr_i, one_if(ev_i.noest));
      single_cnt_q     <= count_add(single_cnt_q, clr_i, one_if(ev_i.single));
      incomplete_cnt_q <= count_add(incomplete_cnt_q, clr_i, one_if(ev_i.incomplete));
      ldframe_cnt_q    <= count_add(ldframe_cnt_q, clr_i, one_if(ldframe_i));
      missing_cnt_q    <= count_add(missing_cnt_q, clr_i, ev_i.missing);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= in_busy_i || seq_busy_i || est_busy_i || head_q.valid || skid_valid_q;
    end
  end

  assign out_valid_o      = head_q.valid;
  assign out_i_o          = head_q.x.i;
  assign out_q_o          = head_q.x.q;
  assign out_bin_o        = head_q.bin;
  assign out_last_o       = head_q.last;
  assign out_kind_o       = head_q.meta.kind;
  assign out_index_o      = head_q.meta.index;
  assign out_exp_o        = head_q.meta.exponent;
  assign out_mask_o       = head_q.mask;
  assign noest_o          = noest_q;
  assign single_o         = single_q;
  assign incomplete_o     = incomplete_q;
  assign ldframe_o        = ldframe_q;
  assign missing_o        = missing_q;
  assign noest_cnt_o      = noest_cnt_q;
  assign single_cnt_o     = single_cnt_q;
  assign incomplete_cnt_o = incomplete_cnt_q;
  assign ldframe_cnt_o    = ldframe_cnt_q;
  assign missing_cnt_o    = missing_cnt_q;
  assign busy_o           = busy_q;

  // ---- assertions
`ifndef SYNTHESIS
  localparam int unsigned META_W = KIND_W + IDX_W + OUT_EXP_W;
  logic [ BIN_W-1:0] chk_next_bin_q;
  logic [META_W-1:0] chk_meta_q;  // meta of the window whose bin 0 was taken

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_next_bin_q <= '0;
      chk_meta_q     <= '0;
    end else if (out_valid_o && out_ready_i) begin
      chk_next_bin_q <= out_last_o ? '0 : out_bin_o + 1'b1;
      if (out_bin_o == '0) begin
        chk_meta_q <= {out_kind_o, out_index_o, out_exp_o};
      end
    end
  end

  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && !out_ready_i |=>
      out_valid_o && $stable(
      {out_i_o, out_q_o, out_bin_o, out_last_o, out_kind_o, out_index_o, out_exp_o, out_mask_o}
  ));
  a_bins_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o |-> out_bin_o == chk_next_bin_q)
  else $error("ce_out: output bins out of order or a window cut");
  a_last_on_final_bin :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o |-> out_last_o == (out_bin_o == BIN_W'(FFT_N - 1)));
  a_window_meta_constant :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid_o && out_bin_o != '0 |->
      {out_kind_o, out_index_o, out_exp_o} == chk_meta_q);
  a_kind_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o |-> out_kind_o == CE_KIND_PAY || out_kind_o == CE_KIND_EST)
  else $error("ce_out: a reference window left the block");
  a_payload_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid_o && out_kind_o == CE_KIND_PAY |-> !out_mask_o);
  a_counts_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) missing_cnt_q == CNT_MAX && !clr_i |=>
      missing_cnt_q == CNT_MAX);
  a_advance_is_skid_free :
  assert property (@(posedge clk) disable iff (!rst_n) adv_o == !skid_valid_q);
`endif

endmodule

// Proof harness of ff_out: the output hold rule, every value of the engine's
// stream at the ports once and in order, whole windows at the ports, the sticky
// flags and saturating counts with the abandon count (specification, fft_framer,
// "Interface" and "Framing"), for SymbiYosys.

module fv_ff_out
  import ff_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input ff_fout_t       fout_i,
    input logic           out_ready_i,
    input logic           early_i,
    input logic           restart_i,
    input logic           drop_i,
    input logic           nocfo_i,
    input logic           abandon_load_i,
    input logic     [1:0] abandon_bufs_i,
    input logic           clr_i,
    input logic           framer_busy_i,
    input logic           engine_idle_i
);

  localparam logic [BIN_W-1:0] BIN_LAST = BIN_W'(FFT_N - 1);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam int unsigned VALUE_W = $bits(ff_fout_t) - 1;  // all but valid

  logic                     fout_ready;
  logic                     out_valid;
  logic signed [DATA_W-1:0] out_i;
  logic signed [DATA_W-1:0] out_q;
  logic        [ BIN_W-1:0] out_bin;
  logic                     out_last;
  logic                     out_kind;
  logic        [ IDX_W-1:0] out_index;
  logic        [ EXP_W-1:0] out_exp;
  logic                     out_inverse;
  logic                     overrun;
  logic                     restart;
  logic                     drop;
  logic                     nocfo;
  logic                     abandon;
  logic        [ CNT_W-1:0] overrun_cnt;
  logic        [ CNT_W-1:0] restart_cnt;
  logic        [ CNT_W-1:0] drop_cnt;
  logic        [ CNT_W-1:0] abandon_cnt;
  logic                     busy;

  ff_out #(
      .CFG   (FF_CFG_DEFAULT),
      .FOUT_T(ff_fout_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .fout_i        (fout_i),
      .fout_ready_o  (fout_ready),
      .out_valid_o   (out_valid),
      .out_ready_i   (out_ready_i),
      .out_i_o       (out_i),
      .out_q_o       (out_q),
      .out_bin_o     (out_bin),
      .out_last_o    (out_last),
      .out_kind_o    (out_kind),
      .out_index_o   (out_index),
      .out_exp_o     (out_exp),
      .out_inverse_o (out_inverse),
      .early_i       (early_i),
      .restart_i     (restart_i),
      .drop_i        (drop_i),
      .nocfo_i       (nocfo_i),
      .abandon_load_i(abandon_load_i),
      .abandon_bufs_i(abandon_bufs_i),
      .clr_i         (clr_i),
      .overrun_o     (overrun),
      .restart_o     (restart),
      .drop_o        (drop),
      .nocfo_o       (nocfo),
      .abandon_o     (abandon),
      .overrun_cnt_o (overrun_cnt),
      .restart_cnt_o (restart_cnt),
      .drop_cnt_o    (drop_cnt),
      .abandon_cnt_o (abandon_cnt),
      .framer_busy_i (framer_busy_i),
      .engine_idle_i (engine_idle_i),
      .busy_o        (busy)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- environment
  // The engine's stream (proof ff_engine): held while not taken, bins in order with
  // last on bin 511, exponent and meta constant through a window. The abandon
  // inputs are free (0 .. 3 windows a clock).
  logic                                  in_held_q;
  ff_fout_t                              in_q;
  logic     [                 BIN_W-1:0] in_bin_q;
  logic     [EXP_W+$bits(ff_meta_t)-1:0] in_tag_q;
  logic                                  in_take;

  assign in_take = fout_i.valid && fout_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_held_q <= 1'b0;
      in_bin_q  <= '0;
      in_tag_q  <= '0;
    end else begin
      in_held_q <= fout_i.valid && !fout_ready;
      if (in_take) begin
        in_bin_q <= fout_i.last ? '0 : fout_i.bin + 1'b1;
        if (fout_i.bin == '0) in_tag_q <= {fout_i.exponent, fout_i.meta};
      end
    end
  end

  always_ff @(posedge clk) in_q <= fout_i;

  always_comb begin
    if (!init_q && in_held_q) assume (fout_i == in_q);
    if (fout_i.valid) begin
      assume (fout_i.bin == in_bin_q);
      assume (fout_i.last == (fout_i.bin == BIN_LAST));
      if (fout_i.bin != '0) assume ({fout_i.exponent, fout_i.meta} == in_tag_q);
    end
  end

  // ---------------------------------------------------------------- reference
  // A queue of the values taken from the engine and not yet taken at the ports.
  logic [                       1:0] ref_cnt_q;
  logic [               VALUE_W-1:0] ref_q0;
  logic [               VALUE_W-1:0] ref_q1;
  logic                              out_take;
  logic [               VALUE_W-1:0] in_value;
  logic [               VALUE_W-1:0] out_value;
  logic                              held_q;
  logic [               VALUE_W-1:0] out_value_q;
  logic [                 BIN_W-1:0] out_bin_q;
  logic [EXP_W+$bits(ff_meta_t)-1:0] out_tag_q;

  assign out_take  = out_valid && out_ready_i;
  assign in_value  = fout_i[VALUE_W-1:0];
  assign out_value = {out_i, out_q, out_bin, out_last, out_exp, out_kind, out_index, out_inverse};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_cnt_q <= '0;
      held_q    <= 1'b0;
      out_bin_q <= '0;
      out_tag_q <= '0;
    end else begin
      ref_cnt_q <= ref_cnt_q + 2'(in_take) - 2'(out_take);
      held_q    <= out_valid && !out_ready_i;
      if (out_take) begin
        out_bin_q <= out_last ? '0 : out_bin + 1'b1;
        if (out_bin == '0) out_tag_q <= {out_exp, out_kind, out_index, out_inverse};
      end
    end
  end

  always_ff @(posedge clk) begin
    out_value_q <= out_value;
    if (out_take) begin
      ref_q0 <= (ref_cnt_q == 2'd2) ? ref_q1 : in_value;
      if (in_take) ref_q1 <= in_value;
    end else if (in_take) begin
      if (ref_cnt_q == '0) ref_q0 <= in_value;
      else ref_q1 <= in_value;
    end
  end

  // Event history for the flags and counts.
  logic             prev_live_q;
  logic             clr_q;
  logic             early_q;
  logic             restart_ev_q;
  logic             drop_ev_q;
  logic             nocfo_ev_q;
  logic [      1:0] n_q;
  logic             busy_in_q;
  logic [CNT_W-1:0] overrun_cnt_q;
  logic [CNT_W-1:0] restart_cnt_q;
  logic [CNT_W-1:0] drop_cnt_q;
  logic [CNT_W-1:0] abandon_cnt_q;
  logic [      4:0] flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_live_q   <= 1'b0;
      clr_q         <= 1'b0;
      early_q       <= 1'b0;
      restart_ev_q  <= 1'b0;
      drop_ev_q     <= 1'b0;
      nocfo_ev_q    <= 1'b0;
      n_q           <= '0;
      busy_in_q     <= 1'b0;
      overrun_cnt_q <= '0;
      restart_cnt_q <= '0;
      drop_cnt_q    <= '0;
      abandon_cnt_q <= '0;
      flags_q       <= '0;
    end else begin
      prev_live_q   <= 1'b1;
      clr_q         <= clr_i;
      early_q       <= early_i;
      restart_ev_q  <= restart_i;
      drop_ev_q     <= drop_i;
      nocfo_ev_q    <= nocfo_i;
      n_q           <= 2'(abandon_load_i) + abandon_bufs_i;
      busy_in_q     <= framer_busy_i || !engine_idle_i;
      overrun_cnt_q <= overrun_cnt;
      restart_cnt_q <= restart_cnt;
      drop_cnt_q    <= drop_cnt;
      abandon_cnt_q <= abandon_cnt;
      flags_q       <= {overrun, restart, drop, nocfo, abandon};
    end
  end

  // A saturating count: cleared by clr_i, an event in the clr_i clock kept.
  function automatic logic [CNT_W-1:0] next_count(logic [CNT_W-1:0] count, logic clear,
                                                  logic [1:0] amount);
    logic [CNT_W+1:0] sum;
    sum = (clear ? '0 : (CNT_W + 2)'(count)) + (CNT_W + 2)'(amount);
    return (sum > (CNT_W + 2)'(CNT_MAX)) ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  // ---------------------------------------------------------------- properties
  // The output hold rule: a value not taken holds every out_*_o.
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !held_q || (out_valid && (out_value == out_value_q)));
  // Every value taken from the engine reaches the ports once and in order, and only
  // those: the queue of the reference is what the ports show.
  a_stream_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid == (ref_cnt_q != '0)) && (!out_valid || (out_value == ref_q0)));
  // Whole windows at the ports: bins 0 .. 511 in order, last on bin 511, kind,
  // index, exponent and inverse constant through a window.
  a_port_bin_order :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || (out_bin == out_bin_q));
  a_port_last :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || (out_last == (out_bin == BIN_LAST)));
  a_port_window_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !out_valid || (out_bin == '0) ||
      ({out_exp, out_kind, out_index, out_inverse} == out_tag_q));
  // The engine sees ready registered: high exactly while the skid entry is free.
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) fout_ready == (ref_cnt_q != 2'd2 || !out_valid));
  // Sticky flags: set by their event, cleared by clr_i, an event in the clr_i clock
  // kept; the abandon flag rises for n > 0 windows.
  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n) !prev_live_q ||
      ({overrun, restart, drop, nocfo, abandon} == ((flags_q & {5{!clr_q}}) |
      {early_q, restart_ev_q, drop_ev_q, nocfo_ev_q, n_q != '0})));
  // Counts: one per event, n per abandon event, saturating at 255; clr_i clears them
  // and keeps an event of its own clock.
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !prev_live_q || ((overrun_cnt == next_count(
      overrun_cnt_q, clr_q, 2'(early_q)
  )) && (restart_cnt == next_count(
      restart_cnt_q, clr_q, 2'(restart_ev_q)
  )) && (drop_cnt == next_count(
      drop_cnt_q, clr_q, 2'(drop_ev_q)
  )) && (abandon_cnt == next_count(
      abandon_cnt_q, clr_q, n_q
  ))));
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !prev_live_q || (busy == busy_in_q));

  // ---------------------------------------------------------------- strengthening
  // The skid buffer against the reference queue.
  a_inv_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_cnt_q <= 2'd2) && (dut.skid_valid_q == (ref_cnt_q == 2'd2)) &&
      (!dut.skid_valid_q || (dut.skid_q.valid && (dut.skid_q[VALUE_W-1:0] == ref_q1))));
  localparam int unsigned TAG_W = EXP_W + $bits(ff_meta_t);

  function automatic logic [BIN_W-1:0] v_bin(logic [VALUE_W-1:0] value);
    return value[VALUE_W-2*DATA_W-1-:BIN_W];
  endfunction

  function automatic logic [BIN_W-1:0] v_next(logic [VALUE_W-1:0] value);
    return value[VALUE_W-2*DATA_W-BIN_W-1] ? '0 : v_bin(value) + 1'b1;
  endfunction

  function automatic logic [TAG_W-1:0] v_tag(logic [VALUE_W-1:0] value);
    return value[TAG_W-1:0];
  endfunction

  logic [VALUE_W-1:0] newest;

  assign newest = (ref_cnt_q == 2'd2) ? ref_q1 : ref_q0;

  a_inv_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((ref_cnt_q == '0) ? ((in_bin_q == out_bin_q) && ((in_bin_q == '0) || (in_tag_q == out_tag_q))) :
      ((v_bin(
      ref_q0
  ) == out_bin_q) && (in_bin_q == v_next(
      newest
  )) && (in_tag_q == v_tag(
      newest
  )) && ((v_bin(
      ref_q0
  ) == '0) || (v_tag(
      ref_q0
  ) == out_tag_q)) && ((ref_cnt_q != 2'd2) || ((v_bin(
      ref_q1
  ) == v_next(
      ref_q0
  )) && ((v_bin(
      ref_q1
  ) == '0) || (v_tag(
      ref_q1
  ) == v_tag(
      ref_q0
  ))))))));
  a_inv_values :
  assert property (@(posedge clk) disable iff (!rst_n) ((ref_cnt_q == '0) || (v_bin(
      ref_q0
  ) != BIN_LAST) || ref_q0[VALUE_W-2*DATA_W-BIN_W-1]) && ((ref_cnt_q != 2'd2) || (v_bin(
      ref_q1
  ) != BIN_LAST) || ref_q1[VALUE_W-2*DATA_W-BIN_W-1]) &&
      ((ref_cnt_q == '0) || (ref_q0[VALUE_W-2*DATA_W-BIN_W-1] == (v_bin(
      ref_q0
  ) == BIN_LAST))) && ((ref_cnt_q != 2'd2) || (ref_q1[VALUE_W-2*DATA_W-BIN_W-1] == (v_bin(
      ref_q1
  ) == BIN_LAST))));

endmodule

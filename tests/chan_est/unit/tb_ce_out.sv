// Unit bench of the output stage ce_out (chan_est specification, "Schedule", Advance,
// and "Windows, frames and errors", Events, flags and counts), against a reference of
// the specification in the bench: the two-entry skid buffer (head and skid entry), adv
// high while the skid entry is empty, S6's value held while adv is low; sticky flags and
// saturating counts one clock after their event, clr_i keeping an event of its own clock;
// busy_o one clock after a busy input or a held value. Random and stalled consumers,
// reset in operation.

module tb_ce_out
  import cem_dpi_pkg::*;
;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;
  localparam int CNT_MAX = 255;

  logic                                    clk;
  logic                                    rst_n;
  ce_pkg::ce_out_t                         out_in;
  logic                                    adv;
  logic                                    out_valid;
  logic                                    out_ready;
  logic signed     [   ce_pkg::DATA_W-1:0] out_i;
  logic signed     [   ce_pkg::DATA_W-1:0] out_q;
  logic            [    ce_pkg::BIN_W-1:0] out_bin;
  logic                                    out_last;
  logic            [   ce_pkg::KIND_W-1:0] out_kind;
  logic            [    ce_pkg::IDX_W-1:0] out_index;
  logic signed     [ce_pkg::OUT_EXP_W-1:0] out_exp;
  logic                                    out_mask;
  ce_pkg::ce_ev_t                          ev;
  logic                                    ldframe;
  logic                                    clr;
  logic            [         CEM_NCNT-1:0] flags;
  logic            [    ce_pkg::CNT_W-1:0] counts    [CEM_NCNT];
  logic                                    in_busy;
  logic                                    seq_busy;
  logic                                    est_busy;
  logic                                    busy;

  ce_out dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_i           (out_in),
      .adv_o           (adv),
      .out_valid_o     (out_valid),
      .out_ready_i     (out_ready),
      .out_i_o         (out_i),
      .out_q_o         (out_q),
      .out_bin_o       (out_bin),
      .out_last_o      (out_last),
      .out_kind_o      (out_kind),
      .out_index_o     (out_index),
      .out_exp_o       (out_exp),
      .out_mask_o      (out_mask),
      .ev_i            (ev),
      .ldframe_i       (ldframe),
      .clr_i           (clr),
      .noest_o         (flags[CEM_CNT_NOEST]),
      .single_o        (flags[CEM_CNT_SINGLE]),
      .incomplete_o    (flags[CEM_CNT_INCOMPLETE]),
      .ldframe_o       (flags[CEM_CNT_LDFRAME]),
      .missing_o       (flags[CEM_CNT_MISSING]),
      .noest_cnt_o     (counts[CEM_CNT_NOEST]),
      .single_cnt_o    (counts[CEM_CNT_SINGLE]),
      .incomplete_cnt_o(counts[CEM_CNT_INCOMPLETE]),
      .ldframe_cnt_o   (counts[CEM_CNT_LDFRAME]),
      .missing_cnt_o   (counts[CEM_CNT_MISSING]),
      .in_busy_i       (in_busy),
      .seq_busy_i      (seq_busy),
      .est_busy_i      (est_busy),
      .busy_o          (busy)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // ---------------------------------------------------------------- reference
  int n_errors = 0;
  longint n_out = 0;
  longint clock_count = 0;
  ce_pkg::ce_out_t ref_head;
  ce_pkg::ce_out_t ref_skid;
  bit ref_flags[CEM_NCNT];
  int ref_counts[CEM_NCNT];
  bit ref_busy;
  ce_pkg::ce_out_t s6;  // the value S6 presents, held while adv is low
  bit s6_moved = 1'b1;
  ce_pkg::ce_meta_t win_meta;
  int seq_bin = 0;
  int ready_pct = 100;
  int stall_left = 0;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  function automatic void ref_reset();
    ref_head = '0;
    ref_skid = '0;
    ref_busy = 1'b0;
    for (int k = 0; k < CEM_NCNT; k++) begin
      ref_flags[k]  = 1'b0;
      ref_counts[k] = 0;
    end
  endfunction

  function automatic void compare();
    if (adv !== !ref_skid.valid)
      fail($sformatf("adv_o %b, skid entry %s", adv, ref_skid.valid ? "full" : "empty"));
    if (out_valid !== ref_head.valid)
      fail($sformatf("out_valid_o %b, due %b", out_valid, ref_head.valid));
    else if (ref_head.valid &&
             (out_i !== ref_head.x.i || out_q !== ref_head.x.q || out_bin !== ref_head.bin ||
              out_last !== ref_head.last || out_kind !== ref_head.meta.kind ||
              out_index !== ref_head.meta.index || out_exp !== ref_head.meta.exponent ||
              out_mask !== ref_head.mask))
      fail($sformatf("output value of bin %0d differs from the head entry", ref_head.bin));
    for (int k = 0; k < CEM_NCNT; k++)
    if (flags[k] !== ref_flags[k] || int'(counts[k]) != ref_counts[k])
      fail($sformatf(
           "event %0d: flag %b count %0d, due %b %0d",
           k,
           flags[k],
           counts[k],
           ref_flags[k],
           ref_counts[k]
           ));
    if (busy !== ref_busy) fail($sformatf("busy_o %b, due %b", busy, ref_busy));
  endfunction

  function automatic ce_pkg::ce_out_t new_value();
    ce_pkg::ce_out_t v;
    v.valid = 1'b1;
    v.x.i   = 16'(cem_rng_u32());
    v.x.q   = 16'(cem_rng_u32());
    v.bin   = 9'(seq_bin);
    v.last  = seq_bin == 511;
    // a window's meta is drawn at its bin 0 and kept; only an estimate has a mask
    if (seq_bin == 0) begin
      win_meta.kind = ce_pkg::ce_kind_e'(cem_rng_range(1, 2));
      win_meta.index = 16'(cem_rng_u32());
      win_meta.exponent = win_meta.kind == ce_pkg::CE_KIND_EST ? 6'(cem_rng_range(-14, 19)) :
          6'(cem_rng_range(0, 18));
    end
    v.meta  = win_meta;
    v.mask  = win_meta.kind == ce_pkg::CE_KIND_EST && cem_rng_range(0, 1) == 1;
    seq_bin = (seq_bin + 1) % 512;
    return v;
  endfunction

  // One clock at the negative edge: compare, then drive this clock's inputs and advance
  // the reference to the next clock.
  task automatic step(input int value_pct, input int event_pct, input bit clr_now);
    bit ready;
    bit taken;
    bit adv_now = !ref_skid.valid;
    int ev_num[CEM_NCNT];
    @(negedge clk);
    compare();
    // S6: a new value (or a bubble) after each clock with adv high, held otherwise
    if (s6_moved) begin
      s6 = cem_rng_range(0, 99) < value_pct ? new_value() : '0;
      s6_moved = 1'b0;
    end
    if (stall_left > 0) begin
      stall_left--;
      ready = 1'b0;
    end else begin
      if (cem_rng_range(0, 999) < 3) stall_left = cem_rng_range(1, 400);
      ready = cem_rng_range(0, 99) < ready_pct;
    end
    out_in = s6;
    out_ready = ready;
    // events
    ev.noest = cem_rng_range(0, 99) < event_pct;
    ev.single = cem_rng_range(0, 99) < event_pct;
    ev.incomplete = cem_rng_range(0, 99) < event_pct;
    ev.missing = cem_rng_range(0, 99) < event_pct ?
        17'(cem_rng_range(0, 3) == 0 ? cem_rng_range(0, 65536) : cem_rng_range(0, 3)) : 17'(0);
    ldframe = cem_rng_range(0, 99) < event_pct;
    clr = clr_now;
    in_busy = cem_rng_range(0, 9) == 0;
    seq_busy = cem_rng_range(0, 9) == 0;
    est_busy = cem_rng_range(0, 9) == 0;
    // reference: the next clock
    ref_busy = in_busy || seq_busy || est_busy || ref_head.valid || ref_skid.valid;
    taken = ref_head.valid && ready;
    if (taken) n_out++;
    if (adv_now) begin
      if (!ref_head.valid || taken) begin
        ref_head = s6;
        ref_skid = '0;
      end else ref_skid = s6;
      s6_moved = 1'b1;
    end else if (taken) begin
      ref_head = ref_skid;
      ref_skid = '0;
    end
    ev_num[CEM_CNT_NOEST] = ev.noest;
    ev_num[CEM_CNT_SINGLE] = ev.single;
    ev_num[CEM_CNT_INCOMPLETE] = ev.incomplete;
    ev_num[CEM_CNT_LDFRAME] = ldframe;
    ev_num[CEM_CNT_MISSING] = int'(ev.missing);
    for (int k = 0; k < CEM_NCNT; k++) begin
      if (clr_now) begin
        ref_flags[k]  = 1'b0;
        ref_counts[k] = 0;
      end
      if (ev_num[k] > 0) begin
        ref_flags[k]  = 1'b1;
        ref_counts[k] = ref_counts[k] + ev_num[k] > CNT_MAX ? CNT_MAX : ref_counts[k] + ev_num[k];
      end
    end
    clock_count++;
  endtask

  initial run();

  task automatic run();
    rst_n = 1'b0;
    out_in = '0;
    out_ready = 1'b0;
    ev = '0;
    ldframe = 1'b0;
    clr = 1'b0;
    in_busy = 1'b0;
    seq_busy = 1'b0;
    est_busy = 1'b0;
    s6 = '0;
    ref_reset();
    begin
      string names[$];
      ce_tb_pkg::read_cases("ce_unit_out", names);
      cem_rng_seed(cem_seed(names[0]));
    end
    repeat (3) @(negedge clk);
    compare();
    rst_n = 1'b1;
    for (int phase = 0; phase < 8; phase++) begin
      ready_pct = phase == 0 ? 100 : (phase == 1 ? 0 : 100 - 12 * phase);
      for (int k = 0; k < 20000; k++)
      step(phase == 3 ? 100 : 70, phase >= 5 ? 30 : 2, cem_rng_range(0, 499) == 0);
      // clr_i in a clock with events
      for (int k = 0; k < 200; k++) step(70, 50, cem_rng_range(0, 3) == 0);
      // reset in operation
      @(negedge clk);
      rst_n = 1'b0;
      ref_reset();
      s6 = '0;
      s6_moved = 1'b1;
      seq_bin = 0;  // after a reset windows start at bin 0
      out_in = '0;
      ev = '0;
      ldframe = 1'b0;
      clr = 1'b0;
      in_busy = 1'b0;
      seq_busy = 1'b0;
      est_busy = 1'b0;
      #1;
      compare();
      @(negedge clk);
      compare();
      rst_n = 1'b1;
      clock_count += 2;
    end
    $display("ce_unit_out: %0d clocks, %0d values taken", clock_count, n_out);
    if (n_out < 30000) fail("too few values through the stage");
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

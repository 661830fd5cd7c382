// chan_est window sequencer: opens each window from its first value, keeps the
// frame state, decides the window's operation and its events, replays a lone
// reference window 0, and owns stage S1: the item and the RAM request register,
// with the port's arbitration between the stream and the loader (specification,
// chan_est, "Windows, frames and errors" and "Schedule").

module ce_seq
  import ce_pkg::*;
#(
    parameter ce_cfg_t CFG       = CE_CFG_DEFAULT,
    parameter type     IN_T      = ce_in_t,
    parameter type     ITEM_T    = ce_item_t,
    parameter type     RAM_REQ_T = ce_ram_req_t,
    parameter type     TBL_T     = ce_tbl_t,
    parameter type     EV_T      = ce_ev_t
) (
    input  logic           clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic           rst_n,
    // verilator lint_on SYNCASYNCNET
    input  IN_T            head_i,         // stage S0
    output logic           pop_o,          // S0's value taken in this clock
    input  logic     [1:0] ref_windows_i,
    input  logic           adv_i,
    // verilator lint_off UNUSEDSIGNAL
    // The table count is for the ports; the sequencer reads the rest of the status.
    input  TBL_T           tbl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  RAM_REQ_T       ld_req_i,       // the loader's pending request
    output logic           ld_gnt_o,
    output RAM_REQ_T       ram_req_o,      // stage S1: the request register
    output ITEM_T          item_o,         // stage S1: the item
    output logic           in_frame_o,
    output EV_T            ev_o,
    output logic           busy_o,
    output logic           store_open_o    // a reference window 0 opens in this clock
);

  // $fatal, not $error: the datapath widths hold only for the legal geometry.
  if (!ce_cfg_legal(CFG)) begin : g_cfg_check
    $fatal(
        1,
        "ce_seq: configuration outside its legal values (fft_len %0d, in_exp_max %0d)",
        FFT_N,
        IN_EXP_MAX
    );
  end

  localparam logic [BIN_W-1:0] BIN_LAST = BIN_W'(FFT_N - 1);
  localparam logic [IDX_W-1:0] IDX_ONE = IDX_W'(1);
  localparam logic [IDX_W-1:0] DELTA_NEW = IDX_W'(NEW_FRAME_DELTA);
  localparam logic [1:0] COPIES_ONE = 2'd1;
  localparam logic [1:0] COPIES_TWO = 2'd2;

  typedef struct packed {
    ce_op_e           op;
    logic             replay;    // estimate from the stored window 0, then the payload
    ce_meta_t         meta;      // of the window's own items (PASS or estimate)
    ce_meta_t         rep_meta;  // of the replay's items
    logic [SH_W-1:0]  sh0;
    logic [SH_W-1:0]  sh1;
    logic [EC_W-1:0]  ec;
    ce_frame_e        frame;
    logic             set_m;
    logic [IDX_W-1:0] m;
    logic             set_e0;
    logic             est;       // an estimate opens (EST2, EST1 or a replay)
    EV_T              ev;
  } decision_t;

  // Control state (reset).
  ce_frame_e              frame_q;
  logic      [ IDX_W-1:0] m_q;
  logic                   open_q;
  logic                   replay_q;
  logic      [ BIN_W-1:0] rep_k_q;
  logic                   est_pass_q;
  logic                   pass_sweeping_q;  // the sweep state the open estimate reads
  logic      [RAM_AW-1:0] pass_sweep_ptr_q;
  EV_T                    ev_q;
  RAM_REQ_T               req_q;
  ITEM_T                  item_q;

  // Window parameters, written at the opening and read only while it is open
  // (no reset).
  logic      [  EC_W-1:0] e0_q;
  ce_op_e                 win_op_q;
  ce_meta_t               win_meta_q;
  logic      [  SH_W-1:0] win_sh0_q;
  logic      [  SH_W-1:0] win_sh1_q;
  logic      [  EC_W-1:0] win_ec_q;
  logic      [  RF_W-1:0] win_fmin_q;
  ce_meta_t               rep_meta_q;
  logic      [  EC_W-1:0] rep_ec_q;
  logic      [  RF_W-1:0] rep_fmin_q;

  decision_t              dec;
  logic                   opening;
  logic                   issue_head;
  logic                   issue_replay;
  logic                   drop_head;
  ITEM_T                  item_next;
  RAM_REQ_T               stream_req;
  logic                   est_last_issued;
  logic                   est_sweeping;
  logic      [RAM_AW-1:0] est_sweep_ptr;

  // ---- the opening decision, from the window's first value and the frame state
  function automatic logic signed [OUT_EXP_W-1:0] est_exp(logic [EC_W-1:0] ec,
                                                          logic [RF_W-1:0] fmin);
    return $signed({1'b0, ec}) + $signed(6'd1) - $signed({2'b00, fmin});
  endfunction

  always_comb begin
    logic [      1:0] nref;
    logic [ EC_W-1:0] e1;
    logic [ EC_W-1:0] ec_two;
    logic [IDX_W-1:0] delta;
    logic             continues;
    logic [IDX_W-1:0] before_n;  // payload windows of the frame before this one
    logic             incomplete;
    nref = (32'(ref_windows_i) > REF_WINDOWS_MAX) ? 2'(REF_WINDOWS_MAX) : ref_windows_i;
    e1 = head_i.exponent;
    ec_two = (e0_q > e1) ? e0_q : e1;
    delta = head_i.index - m_q;
    continues = (delta != '0) && (delta < DELTA_NEW);
    before_n = head_i.index - IDX_ONE;
    incomplete = !tbl_i.complete;

    dec = '0;
    dec.op = CE_OP_PASS;
    dec.frame = frame_q;
    dec.meta.kind = CE_KIND_PAY;
    dec.meta.index = head_i.index;
    dec.meta.exponent = signed'({1'b0, head_i.exponent});
    dec.rep_meta.kind = CE_KIND_EST;
    dec.rep_meta.index = IDX_W'({incomplete, COPIES_ONE});
    dec.rep_meta.exponent = est_exp(e0_q, tbl_i.fmin);

    if (!head_i.kind && head_i.index == '0) begin
      // Reference window 0: into the copy buffer; an older one without its window 1
      // is replaced.
      dec.op = CE_OP_STORE;
      dec.frame = CE_F_REF0;
      dec.set_e0 = 1'b1;
      dec.ev.missing = (IDX_W + 1)'(frame_q == CE_F_REF0);
    end else if (!head_i.kind) begin
      // Reference window 1: the estimate, from both copies or from this one.
      dec.est = 1'b1;
      dec.frame = CE_F_EST;
      dec.set_m = 1'b1;
      dec.m = '0;
      dec.ev.incomplete = incomplete;
      dec.meta.kind = CE_KIND_EST;
      if (frame_q == CE_F_REF0) begin
        dec.op = CE_OP_EST2;
        dec.ec = ec_two;
        dec.sh0 = ec_two - e0_q;
        dec.sh1 = ec_two - e1;
        dec.meta.index = IDX_W'({incomplete, COPIES_TWO});
        dec.meta.exponent = est_exp(ec_two, tbl_i.fmin);
      end else begin
        dec.op = CE_OP_EST1;
        dec.ec = e1;
        dec.meta.index = IDX_W'({incomplete, COPIES_ONE});
        dec.meta.exponent = est_exp(e1, tbl_i.fmin);
        dec.ev.single = 1'b1;
        dec.ev.missing = (IDX_W + 1)'(nref == 2'd2);
      end
    end else begin
      // A payload window: passed through; its index tells missing windows.
      dec.set_m = 1'b1;
      dec.m = head_i.index;
      case (frame_q)
        CE_F_REF0: begin
          dec.replay = 1'b1;
          dec.est = 1'b1;
          dec.frame = CE_F_EST;
          dec.ev.single = 1'b1;
          dec.ev.incomplete = incomplete;
          dec.ev.missing = (IDX_W + 1)'(before_n) + (IDX_W + 1)'(1'b1);
        end
        CE_F_EST: begin
          if (continues) begin
            dec.ev.missing = (IDX_W + 1)'(delta - IDX_ONE);
          end else begin
            dec.frame = CE_F_NOEST;
            dec.ev.noest = 1'b1;
            dec.ev.missing = (IDX_W + 1)'(nref) + (IDX_W + 1)'(before_n);
          end
        end
        CE_F_NOEST: begin
          dec.ev.noest = 1'b1;
          if (continues) begin
            dec.ev.missing = (IDX_W + 1)'(delta - IDX_ONE);
          end else begin
            dec.ev.missing = (IDX_W + 1)'(nref) + (IDX_W + 1)'(before_n);
          end
        end
        CE_F_NONE: begin
          dec.frame = CE_F_NOEST;
          dec.ev.noest = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // ---- what S0 and the replay do in this clock
  assign opening = adv_i && !replay_q && head_i.valid && !open_q && (head_i.bin == '0);
  assign issue_replay = adv_i && (replay_q || (opening && dec.replay));
  assign issue_head = adv_i && !replay_q && head_i.valid && open_q;
  assign drop_head = adv_i && !replay_q && head_i.valid && !open_q && (head_i.bin != '0);
  assign pop_o = issue_head || (opening && !dec.replay) || drop_head;

  // The sweep state that an issued bin reads. An estimate reads one table, the one
  // standing after its opening clock (specification, chan_est, "Load during a frame"):
  // in the opening clock that is the loader's state with this clock's clear applied,
  // and for the rest of the pass the state held from then. The pass holds the sweep's
  // writes, so only a clear could change the loader's state meanwhile; its sweep runs
  // after the pass, for the estimates that open later. Items other than estimates
  // ignore the bit.
  always_comb begin
    est_sweeping  = tbl_i.sweeping;
    est_sweep_ptr = tbl_i.sweep_ptr;
    if (est_pass_q) begin
      est_sweeping  = pass_sweeping_q;
      est_sweep_ptr = pass_sweep_ptr_q;
    end else if (tbl_i.clear_take) begin
      est_sweeping  = 1'b1;
      est_sweep_ptr = '0;
    end
  end

  always_comb begin
    logic [BIN_W-1:0] bin;
    item_next = '0;
    bin       = replay_q ? rep_k_q : '0;
    if (issue_replay) begin
      item_next.valid = 1'b1;
      item_next.op    = CE_OP_EST1R;
      item_next.bin   = bin;
      item_next.last  = (bin == BIN_LAST);
      item_next.meta  = replay_q ? rep_meta_q : dec.rep_meta;
      item_next.ec    = replay_q ? rep_ec_q : e0_q;
      item_next.fmin  = replay_q ? rep_fmin_q : tbl_i.fmin;
    end else if (issue_head || (opening && !dec.replay)) begin
      item_next.valid = 1'b1;
      item_next.x     = head_i.x;
      item_next.bin   = head_i.bin;
      item_next.last  = head_i.last;
      if (opening) begin
        item_next.op   = dec.op;
        item_next.meta = dec.meta;
        item_next.sh0  = dec.sh0;
        item_next.sh1  = dec.sh1;
        item_next.ec   = dec.ec;
        item_next.fmin = tbl_i.fmin;
      end else begin
        item_next.op   = win_op_q;
        item_next.meta = win_meta_q;
        item_next.sh0  = win_sh0_q;
        item_next.sh1  = win_sh1_q;
        item_next.ec   = win_ec_q;
        item_next.fmin = win_fmin_q;
      end
    end
    // A bin the sweep has not reached reads as unloaded, whatever the RAM holds.
    item_next.unswept = est_sweeping && (item_next.bin >= est_sweep_ptr);
  end

  // The stream's RAM request: a copy-half write for window 0, a read for an estimate.
  always_comb begin
    stream_req       = '0;
    stream_req.owner = CE_OWNER_STREAM;
    stream_req.addr  = item_next.bin;
    stream_req.half  = CE_HALF_COPY;
    stream_req.wdata = {item_next.x.q, item_next.x.i};
    if (item_next.valid) begin
      case (item_next.op)
        CE_OP_STORE: begin
          stream_req.valid = 1'b1;
          stream_req.write = 1'b1;
        end
        CE_OP_EST2, CE_OP_EST1, CE_OP_EST1R: begin
          stream_req.valid = 1'b1;
        end
        CE_OP_NONE, CE_OP_PASS: begin
        end
        default: begin
        end
      endcase
    end
  end

  // The loader takes the port when the stream leaves it free; its writes wait
  // for the end of an estimate pass so that an estimate sees one table.
  assign ld_gnt_o = adv_i && !stream_req.valid && ld_req_i.valid && (!ld_req_i.write || !est_pass_q);

  assign est_last_issued = item_next.valid && item_next.last &&
      (item_next.op == CE_OP_EST2 || item_next.op == CE_OP_EST1 || item_next.op == CE_OP_EST1R);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q          <= CE_F_NONE;
      m_q              <= '0;
      open_q           <= 1'b0;
      replay_q         <= 1'b0;
      rep_k_q          <= '0;
      est_pass_q       <= 1'b0;
      pass_sweeping_q  <= 1'b0;
      pass_sweep_ptr_q <= '0;
      ev_q             <= '0;
      req_q            <= '0;
      item_q           <= '0;
    end else begin
      ev_q <= '0;
      if (adv_i) begin
        item_q <= item_next;
        if (stream_req.valid) begin
          req_q <= stream_req;
        end else if (ld_gnt_o) begin
          req_q <= ld_req_i;
        end else begin
          req_q <= '0;
        end
      end
      if (opening) begin
        ev_q    <= dec.ev;
        frame_q <= dec.frame;
        if (dec.set_m) begin
          m_q <= dec.m;
        end
        open_q <= 1'b1;
      end
      if (pop_o && head_i.last) begin
        open_q <= 1'b0;
      end
      if (issue_replay) begin
        if (!replay_q) begin
          replay_q <= 1'b1;
          rep_k_q  <= BIN_W'(1);
        end else begin
          rep_k_q <= rep_k_q + 1'b1;
          if (rep_k_q == BIN_LAST) begin
            replay_q <= 1'b0;
          end
        end
      end
      est_pass_q <= (est_pass_q || (opening && dec.est)) && !est_last_issued;
      if (opening && dec.est) begin
        pass_sweeping_q  <= est_sweeping;
        pass_sweep_ptr_q <= est_sweep_ptr;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (opening) begin
      win_op_q   <= dec.op;
      win_meta_q <= dec.meta;
      win_sh0_q  <= dec.sh0;
      win_sh1_q  <= dec.sh1;
      win_ec_q   <= dec.ec;
      win_fmin_q <= tbl_i.fmin;
      if (dec.set_e0) begin
        e0_q <= head_i.exponent;
      end
      if (dec.replay) begin
        rep_meta_q <= dec.rep_meta;
        rep_ec_q   <= e0_q;
        rep_fmin_q <= tbl_i.fmin;
      end
    end
  end

  assign ram_req_o    = req_q;
  assign item_o       = item_q;
  assign in_frame_o   = (frame_q == CE_F_REF0) || est_pass_q;
  assign ev_o         = ev_q;
  assign busy_o       = item_q.valid || replay_q;
  // The frame's offset is taken at this opening (specification, chan_est, "Schedule",
  // frame offset).
  assign store_open_o = opening && (dec.op == CE_OP_STORE);

  // ---- assertions
`ifndef SYNTHESIS
  a_pop_only_advancing :
  assert property (@(posedge clk) disable iff (!rst_n) pop_o |-> adv_i && head_i.valid);
  a_no_pop_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_q |-> !pop_o)
  else $error("ce_seq: a value taken during a replay");
  a_replay_from_ref0 :
  assert property (@(posedge clk) disable iff (!rst_n) opening && dec.replay |->
      frame_q == CE_F_REF0 && head_i.kind)
  else $error("ce_seq: replay without a stored reference window 0");
  // The table never changes under an estimate.
  a_no_table_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      est_pass_q && adv_i && req_q.valid |-> !(req_q.write && req_q.owner == CE_OWNER_LOADER))
  else $error("ce_seq: table written during an estimate pass");
  // The held sweep state is the loader's for as long as no clear is taken in the
  // pass: the pass holds the sweep's writes.
  logic chk_clear_in_pass_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_clear_in_pass_q <= 1'b0;
    end else if (!est_pass_q) begin
      chk_clear_in_pass_q <= 1'b0;
    end else if (tbl_i.clear_take) begin
      chk_clear_in_pass_q <= 1'b1;
    end
  end
  a_pass_sweep_held :
  assert property (@(posedge clk) disable iff (!rst_n) est_pass_q && !chk_clear_in_pass_q |->
      pass_sweeping_q == tbl_i.sweeping && (!pass_sweeping_q || pass_sweep_ptr_q == tbl_i.sweep_ptr))
  else $error("ce_seq: the sweep moved under an estimate");
  // One owner of the request register: the stream always wins it.
  a_stream_first :
  assert property (@(posedge clk) disable iff (!rst_n) ld_gnt_o |-> !stream_req.valid);
  a_write_half :
  assert property (@(posedge clk) disable iff (!rst_n) req_q.valid && req_q.write |->
      (req_q.owner == CE_OWNER_STREAM) == (req_q.half == CE_HALF_COPY))
  else $error("ce_seq: the stream writes the table or the loader the copy buffer");
  a_estimate_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_q.valid && (item_q.op == CE_OP_EST2 || item_q.op == CE_OP_EST1 ||
      item_q.op == CE_OP_EST1R) |-> item_q.meta.kind == CE_KIND_EST &&
      item_q.meta.exponent >= -OUT_EXP_W'(14) && item_q.meta.exponent <= OUT_EXP_W'(19))
  else $error("ce_seq: estimate item with a wrong kind or exponent");
  // A first value inside an open window breaks the convention; the one exception
  // is the payload's first value held through a replay.
  logic chk_held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_held_q <= 1'b0;
    end else if (opening && dec.replay) begin
      chk_held_q <= 1'b1;
    end else if (pop_o) begin
      chk_held_q <= 1'b0;
    end
  end
  a_bin0_opens :
  assert property (@(posedge clk) disable iff (!rst_n) issue_head && head_i.bin == '0 |-> chk_held_q)
  else $error("ce_seq: a window's first value inside an open window");
`endif

endmodule

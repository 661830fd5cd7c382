// Proof harness of ff_framer with the front end and the loader that feed it: the
// window geometry, the start and drop decisions, the window command and the abandon
// command, the ring port and the loader's stream to the derotator (specification,
// fft_framer, "Framing", "Schedule" and "Units and ports"), for SymbiYosys. The
// configuration comes from the parameters CP_LEN and CP_BACKOFF.

module fv_ff_framer
  import ff_pkg::*;
#(
    parameter int CP_LEN     = 128,
    parameter int CP_BACKOFF = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           smp_valid_i,
    input logic signed [    SAMPLE_W-1:0] smp_i_i,
    input logic signed [    SAMPLE_W-1:0] smp_q_i,
    input logic                           sym_start_i,
    input logic signed [       CFO_W-1:0] cfo_i,
    input logic                           cfo_valid_i,
    input logic                           enable_i,
    input logic        [             1:0] ref_windows_i,
    input logic        [       IDX_W-1:0] sym_count_i,
    input logic                           inverse_i,
    input logic                           ld_ready_i,
    input logic        [RING_RDATA_W-1:0] ring_rdata_i
);

  localparam ff_cfg_t CFG = '{
      clks_per_sample: 16,
      cp_len: CP_LEN,
      fft_len: 512,
      ring_depth: 2048,
      drop_margin: 16,
      cp_backoff: CP_BACKOFF
  };
  // Window starts against s0 (section "Windows"), written here from the table, not
  // from the package's functions.
  localparam int BACKOFF = (CP_BACKOFF < CP_LEN) ? CP_BACKOFF : CP_LEN;
  localparam logic [IDX_W-1:0] REF0_FROM_S0 = IDX_W'(-1536 - CP_LEN - BACKOFF);
  localparam logic [IDX_W-1:0] REF1_FROM_S0 = IDX_W'(-1024 - CP_LEN - BACKOFF);
  localparam logic [IDX_W-1:0] PAY1_FROM_S0 = IDX_W'(-512 - BACKOFF);
  localparam logic [IDX_W-1:0] SYM_PERIOD = IDX_W'(512 + CP_LEN);
  localparam logic [RING_AW:0] FILL_FULL = (RING_AW + 1)'(2048);
  localparam logic [9:0] WIN_LEN = 10'd512;

  ff_smp_t                  smp;
  logic                     early;
  ff_ring_req_t             ring_req;
  ff_ring_rsp_t             ring_rsp;
  ff_win_t                  win;
  ff_rot_t                  rot;
  logic                     loader_busy;
  logic         [IDX_W-1:0] wr_idx;
  logic         [RING_AW:0] fill;
  logic                     ld_last;
  logic                     restart;
  logic                     drop;
  logic                     nocfo;
  logic                     abandon;
  logic                     abandon_load;
  logic                     framer_busy;

  ff_front #(
      .CFG  (CFG),
      .SMP_T(ff_smp_t)
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_i(smp_valid_i),
      .smp_i_i    (smp_i_i),
      .smp_q_i    (smp_q_i),
      .smp_o      (smp),
      .early_o    (early)
  );

  ff_loader #(
      .CFG       (CFG),
      .SMP_T     (ff_smp_t),
      .WIN_T     (ff_win_t),
      .RING_REQ_T(ff_ring_req_t),
      .RING_RSP_T(ff_ring_rsp_t),
      .ROT_T     (ff_rot_t)
  ) u_loader (
      .clk       (clk),
      .rst_n     (rst_n),
      .smp_i     (smp),
      .win_i     (win),
      .abandon_i (abandon),
      .ring_req_o(ring_req),
      .ring_rsp_i(ring_rsp),
      .rot_o     (rot),
      .busy_o    (loader_busy),
      .wr_idx_o  (wr_idx),
      .fill_o    (fill)
  );

  ff_framer #(
      .CFG  (CFG),
      .SMP_T(ff_smp_t),
      .WIN_T(ff_win_t)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .smp_i         (smp),
      .sym_start_i   (sym_start_i),
      .cfo_i         (cfo_i),
      .cfo_valid_i   (cfo_valid_i),
      .enable_i      (enable_i),
      .ref_windows_i (ref_windows_i),
      .sym_count_i   (sym_count_i),
      .inverse_i     (inverse_i),
      .wr_idx_i      (wr_idx),
      .fill_i        (fill),
      .loader_busy_i (loader_busy),
      .ld_last_i     (ld_last),
      .ld_ready_i    (ld_ready_i),
      .win_o         (win),
      .restart_o     (restart),
      .drop_o        (drop),
      .nocfo_o       (nocfo),
      .abandon_o     (abandon),
      .abandon_load_o(abandon_load),
      .busy_o        (framer_busy)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- environment
  // The ring answers a read in the next clock with any data (ff_ring_ram; proof of
  // the data in ff_unit_ring). The derotator passes first and last DEROT_LAT clocks
  // later and an abandon clears its pipeline (proof ff_derot). The engine's
  // ld_ready is free but for its guarantee in the clock after an abandon (proof
  // ff_engine).
  logic [DEROT_LAT-1:0] derot_last_q;
  logic                 ring_read_q;
  logic                 abandon_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      derot_last_q <= '0;
      ring_read_q  <= 1'b0;
      abandon_q    <= 1'b0;
    end else begin
      derot_last_q <= abandon ? '0 : {derot_last_q[DEROT_LAT-2:0], rot.valid && rot.last};
      ring_read_q  <= ring_req.valid && !ring_req.write;
      abandon_q    <= abandon;
    end
  end

  assign ld_last = derot_last_q[DEROT_LAT-1];

  always_comb begin
    ring_rsp       = '0;
    ring_rsp.valid = ring_read_q;
    ring_rsp.rdata = ring_rdata_i;
    if (abandon_q) assume (ld_ready_i);
  end

  // ---------------------------------------------------------------- reference
  logic                    pulse;
  logic signed [  IDX_W:0] win_d;  // D of the pending window
  logic                    pulse_q;
  logic                    pulse_d2_q;
  logic                    pulse_d3_q;
  logic                    sent_ok_q;  // the command's window was ready, present, free
  logic                    fr_load_q;
  logic                    fr_idle_q;
  logic                    last_q;
  logic                    keep_q;  // the first window of a lone pulse, ring full
  logic                    too_old_q;  // the pending window was too old
  logic                    formed_q;  // the first window of a pulse was formed last clock
  logic                    advanced_q;  // the list advanced last clock, from the window:
  logic        [IDX_W-1:0] adv_from_start_q;
  ff_kind_e                adv_from_kind_q;
  logic        [IDX_W-1:0] adv_from_index_q;

  assign pulse = sym_start_i && enable_i;
  assign win_d = (IDX_W + 1)'($signed(wr_idx - dut.nw_start_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_q    <= 1'b0;
      pulse_d2_q <= 1'b0;
      pulse_d3_q <= 1'b0;
      sent_ok_q  <= 1'b0;
      fr_load_q  <= 1'b0;
      fr_idle_q  <= 1'b1;
      last_q     <= 1'b0;
      keep_q     <= 1'b0;
      too_old_q  <= 1'b0;
      formed_q   <= 1'b0;
      advanced_q <= 1'b0;
    end else begin
      advanced_q <= dut.advance && !dut.init_q;
      formed_q <= dut.init_q && !pulse;
      pulse_q <= pulse;
      pulse_d2_q <= pulse_q && !pulse;
      pulse_d3_q <= pulse_d2_q && !pulse;
      sent_ok_q  <= ld_ready_i && !loader_busy && (win_d >= 511) && (win_d <= 2032) &&
          ({1'b0, fill} > win_d[RING_AW+1:0]);
      fr_load_q <= dut.state_q == FR_LOAD;
      fr_idle_q <= dut.state_q == FR_IDLE;
      last_q <= ld_last;
      keep_q <= pulse_d2_q && !pulse && (fill == FILL_FULL);
      too_old_q  <= (dut.state_q == FR_WAIT) && ((win_d > 2032) ||
          ((win_d >= 0) && ({1'b0, fill} <= win_d[RING_AW+1:0])));
    end
  end

  // Distance d = n - B of a first window's first sample, and its phase -cfo d mod 2^25.
  localparam int D_REF0 = -1024 - BACKOFF;
  localparam int D_REF1 = -512 - BACKOFF;
  localparam int D_PAY1 = CP_LEN - BACKOFF;

  function automatic logic [PH_W-1:0] phase_of(logic signed [CFO_W-1:0] cfo, int d);
    // In PH_W-bit arithmetic, cfo sign-extended: -cfo d = cfo |d| for d < 0.
    return (d < 0) ? PH_W'(cfo) * PH_W'(-d) : '0 - (PH_W'(cfo) * PH_W'(d));
  endfunction

  always_ff @(posedge clk) begin
    adv_from_start_q <= dut.nw_start_q;
    adv_from_kind_q  <= dut.nw_kind_q;
    adv_from_index_q <= dut.nw_index_q;
  end

  // ---------------------------------------------------------------- loader reference
  logic                      smp_q_valid;
  logic     [     IDX_W-1:0] smp_q_idx;
  logic     [SMP_WORD_W-1:0] smp_q_data;
  logic     [     IDX_W-1:0] wr_ref_q;
  logic     [     RING_AW:0] fill_ref_q;
  logic                      win_open_q;  // a window is between its command and its last sample
  logic     [           9:0] rot_cnt_q;  // samples of it sent
  logic     [      PH_W-1:0] rot_phase_q;
  logic     [     CFO_W-1:0] win_cfo_q;
  ff_meta_t                  win_meta_q;
  logic     [     IDX_W-1:0] rd_next_q;  // next sample the reads owe

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_q_valid <= 1'b0;
      wr_ref_q    <= '0;
      fill_ref_q  <= '0;
      win_open_q  <= 1'b0;
      rot_cnt_q   <= '0;
    end else begin
      smp_q_valid <= smp.valid;
      if (smp_q_valid) begin
        wr_ref_q <= smp_q_idx;
        if (fill_ref_q != FILL_FULL) fill_ref_q <= fill_ref_q + 1'b1;
      end
      if (abandon) begin
        win_open_q <= 1'b0;
        rot_cnt_q  <= '0;
      end else if (win.valid) begin
        win_open_q <= 1'b1;
        rot_cnt_q  <= '0;
      end else if (rot.valid) begin
        win_open_q <= !rot.last;
        rot_cnt_q  <= rot.last ? '0 : rot_cnt_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    smp_q_idx  <= smp.idx;
    smp_q_data <= {smp.q, smp.i};
    if (win.valid) begin
      rot_phase_q <= win.phase;
      win_cfo_q   <= win.cfo;
      win_meta_q  <= win.meta;
      rd_next_q   <= win.start;
    end else begin
      if (rot.valid) rot_phase_q <= rot_phase_q - PH_W'($signed(win_cfo_q));
      if (ring_req.valid && !ring_req.write)
        rd_next_q <= rd_next_q + ((!ring_req.addr[0] && u_loader.req_tag_q.two) ? 16'd2 : 16'd1);
    end
  end

  // ---------------------------------------------------------------- properties: framer
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(dut.state_q) <= 3);
  // The window geometry, as the list of section "Windows" builds it: a reference
  // window starts at s0 - 1536 - cp_len - b (copy 0) or 512 later (copy 1); each
  // advance moves reference 0 to reference 1 (start + 512) and reference 1 or
  // payload k to payload 1 or k + 1 (start + 512 + cp_len); with the first window
  // (below) this is the closed form s0 - 512 - b + (k - 1)(512 + cp_len) of payload k.
  a_reference_geometry :
  assert property (@(posedge clk) disable iff (!rst_n) (dut.state_q == FR_IDLE) || dut.init_q ||
      (dut.nw_kind_q == FF_KIND_PAY) || ((dut.nw_index_q <= 16'd1) &&
      (dut.nw_start_q == dut.s0_q + ((dut.nw_index_q == '0) ? REF0_FROM_S0 : REF1_FROM_S0))));
  a_window_advance :
  assert property (@(posedge clk) disable iff (!rst_n) !advanced_q ||
      ((adv_from_kind_q == FF_KIND_REF) && (adv_from_index_q == '0) ?
      ((dut.nw_kind_q == FF_KIND_REF) && (dut.nw_index_q == 16'd1) &&
      (dut.nw_start_q == adv_from_start_q + 16'd512)) :
      ((dut.nw_kind_q == FF_KIND_PAY) &&
      (dut.nw_index_q == ((adv_from_kind_q == FF_KIND_REF) ? 16'd1 : adv_from_index_q + 1'b1)) &&
      (dut.nw_start_q == adv_from_start_q + SYM_PERIOD))));
  // The first window of the list: reference 0 with ref_windows_i 2 (3 acts as 2),
  // reference 1 with 1, payload 1 with 0, at its place against s0, and its phase
  // the closed form phi(d) = -cfo d mod 2^25 of its first sample (d = n - B).
  a_first_window :
  assert property (@(posedge clk) disable iff (!rst_n) !formed_q ||
      ((dut.nw_start_q == dut.s0_q + ((dut.nref_q == 2'd2) ? REF0_FROM_S0 :
      (dut.nref_q == 2'd1) ? REF1_FROM_S0 : PAY1_FROM_S0)) &&
      ((dut.nref_q == 2'd2) ? ((dut.nw_kind_q == FF_KIND_REF) && (dut.nw_index_q == '0)) :
      (dut.nref_q == 2'd1) ? ((dut.nw_kind_q == FF_KIND_REF) && (dut.nw_index_q == 16'd1)) :
      ((dut.nw_kind_q == FF_KIND_PAY) && (dut.nw_index_q == 16'd1)))));
`ifdef FV_PHASE
  // The product identity behind the phase closes quickly only for some cp_len (the
  // tasks that define FV_PHASE); the benches check the phase for every one.
  a_first_phase :
  assert property (@(posedge clk) disable iff (!rst_n) !formed_q || (dut.nw_phase_q == phase_of(
      dut.cfo_q, (dut.nref_q == 2'd2) ? D_REF0 : (dut.nref_q == 2'd1) ? D_REF1 : D_PAY1
  )));
`endif  a_nref_legal :
  assert property (@(posedge clk) disable iff (!rst_n) dut.nref_q <= 2'd2);
  // The window command: sent only for a ready and present window within the deadline,
  // while the engine is ready and the loader idle; one load at a time.
  a_win_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) !win.valid || (sent_ok_q && (dut.state_q == FR_LOAD)));
  a_win_is_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !win.valid ||
      ((win.start == adv_from_start_q) && (win.meta.kind == adv_from_kind_q) &&
      (win.meta.index == adv_from_index_q) && advanced_q));
  a_win_loader_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !win.valid || !loader_busy);
  // A drop only for a window too old (beyond the deadline or not present).
  a_drop_too_old :
  assert property (@(posedge clk) disable iff (!rst_n) !drop || too_old_q);
  // The abandon command: in the clock after every pulse and only then; the load
  // counted is one that had not ended in the pulse clock; a pulse moves to WAIT.
  a_abandon_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abandon == pulse_q);
  a_abandon_load :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_load == (pulse_q && fr_load_q && !last_q));
  a_pulse_to_wait :
  assert property (@(posedge clk) disable iff (!rst_n) !pulse_q || ((dut.state_q == FR_WAIT) && !win.valid));
  a_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart == (pulse_q && !fr_idle_q));
  // The first window of a pulse (no other pulse within two clocks) is decided two
  // clocks after it and, with the ring full, sent: both references in every state.
  a_first_decided :
  assert property (@(posedge clk) disable iff (!rst_n) !pulse_d3_q || win.valid || drop);
  a_first_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !keep_q || win.valid);
  a_last_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) !ld_last || (dut.state_q == FR_LOAD) || abandon);

  // ---------------------------------------------------------------- properties: loader
  // The ring port: every accepted sample written in its cycle 1 at its address and
  // lane; a read only in a clock without a write, never two in a row.
  a_write_cycle_1 :
  assert property (@(posedge clk) disable iff (!rst_n) !smp_q_valid ||
      (ring_req.valid && ring_req.write && (ring_req.addr == smp_q_idx[RING_AW-1:0]) &&
      (ring_req.wdata == smp_q_data)));
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_read_q && ring_req.valid && !ring_req.write));
  a_write_only_sample :
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_req.valid && ring_req.write) || smp_q_valid);
  // Reads walk the commanded window from its first sample, two samples a word.
  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_req.valid && !ring_req.write) ||
      (ring_req.addr == RING_AW'(rd_next_q)));
  // The stream to the derotator: 512 samples a window, first on the first and last
  // on the 512th, each with its phase phi - m cfo; none outside a window.
  a_rot_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) !rot.valid ||
      (win_open_q && (rot.first == (rot_cnt_q == '0)) && (rot.last == (rot_cnt_q == WIN_LEN - 1'b1)) &&
      (rot.phase == rot_phase_q) && (rot.meta == win_meta_q)));
  a_rot_marks :
  assert property (@(posedge clk) disable iff (!rst_n) rot.valid || (!rot.first && !rot.last));
  // The abandon rule in the loader: from the clock after the abandon the loader is
  // idle, its FIFO empty, nothing sent and no read on the port, and the answer of a
  // read on the port in the abandon clock is dropped.
  a_abandon_stops :
  assert property (@(posedge clk) disable iff (!rst_n) !abandon_q ||
      (!loader_busy && (u_loader.fifo_cnt_q == '0) && !rot.valid && !(ring_req.valid && !ring_req.write)));
  a_abandon_answer_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) !abandon_q || !u_loader.push_valid);
  // Written index and fill: the last sample written and the samples written since
  // reset, saturating at the ring depth.
  a_wr_idx :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_idx == wr_ref_q) && (fill == fill_ref_q));

  // ---------------------------------------------------------------- strengthening
  // Indices: the front end's count, the framer's last presented sample and the
  // loader's last written one; the pacing counter after a presented sample.
  logic             seen_q;  // a sample was presented since reset
  logic [      1:0] n_port;  // samples the read on the ring port brings
  logic [      1:0] n_rsp;  // samples its answer pushes now
  logic [IDX_W-1:0] rd_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= 1'b0;
    else if (smp.valid) seen_q <= 1'b1;
  end

  always_ff @(posedge clk) if (win.valid) rd_start_q <= win.start;

  assign n_port = !(ring_req.valid && !ring_req.write) ? 2'd0 : (u_loader.req_tag_q.two ? 2'd2 : 2'd1);
  assign n_rsp = !u_loader.push_valid ? 2'd0 : (u_loader.rsp_tag_q.two ? 2'd2 : 2'd1);

  a_inv_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!smp.valid || ((smp.idx + 1'b1 == u_front.next_idx_q) && (u_front.pace_q == 5'd1))) &&
      (u_front.pace_q != '0) && (u_front.pace_q <= 5'd16) &&
      (seen_q ? (dut.last_idx_q + 16'(smp.valid) + 1'b1 == u_front.next_idx_q) :
      ((dut.last_idx_q == '0) && (u_front.next_idx_q == 16'(smp.valid)))) &&
      (!smp_q_valid || (seen_q && (u_loader.wr_pend_idx_q == dut.last_idx_q))) &&
      ((fill_ref_q != '0) ? (wr_idx == dut.last_idx_q - 16'(smp_q_valid)) :
      ((wr_idx == '0) && (!seen_q || smp_q_valid))) && (fill_ref_q <= FILL_FULL) &&
      (seen_q || (fill_ref_q == '0)) &&
      (u_loader.req_is_write == smp_q_valid) && (dut.init_q == pulse_q) &&
      (!(pulse_q || pulse_d2_q) || (dut.last_idx_q - dut.s0_q <= 16'd1)) &&
      (!pulse_d2_q || (fill_ref_q == '0) || (wr_idx - dut.s0_q <= 16'd1)));
  // The framer's state against the load in flight: in LOAD exactly one token of the
  // window is on its way (the command, the loader, its last sample to the derotator
  // or in the derotator); outside LOAD nothing, but in the abandon clock.
  logic [6:0] tokens;

  assign tokens = {win.valid, u_loader.active_q, rot.valid && rot.last, derot_last_q};

  logic load_state;
  logic tokens_ok;
  logic idle_ok;
  logic tag_ok;

  assign load_state = dut.state_q == FR_LOAD;
  assign tokens_ok = load_state ? ($countones(
      tokens
  ) == 1) : (abandon ? (($countones(
      tokens
  ) <= 1) && !win.valid) : ((tokens == '0) && !rot.valid));
  assign idle_ok = u_loader.active_q || abandon ||
      ((n_port == '0) && (n_rsp == '0) && (u_loader.fifo_cnt_q == '0));
  assign tag_ok = !(ring_req.valid && !ring_req.write) ||
      ((u_loader.req_tag_q.first_lane == ring_req.addr[0]) &&
      (!u_loader.req_tag_q.two || !ring_req.addr[0]));

  a_inv_load :
  assert property (@(posedge clk) disable iff (!rst_n) tokens_ok && idle_ok && tag_ok &&
      (win_open_q == (u_loader.active_q || (rot.valid && rot.last))) && (!win.valid || !win_open_q));
  a_inv_loader :
  assert property (@(posedge clk) disable iff (!rst_n) !u_loader.active_q ||
      ((12'(u_loader.emit_left_q) == 12'(u_loader.rd_left_q) + 12'(n_port) + 12'(n_rsp) +
      12'(u_loader.fifo_cnt_q)) && (rot_cnt_q + 10'(rot.valid) + 10'(u_loader.emit_left_q) == WIN_LEN) &&
      (u_loader.rd_idx_q == rd_start_q + 16'(WIN_LEN) - 16'(u_loader.rd_left_q)) &&
      (rd_next_q == u_loader.rd_idx_q - 16'(n_port)) && (u_loader.fifo_cnt_q <= 3'd4) &&
      (u_loader.ph_q == rot_phase_q - (rot.valid ? PH_W'($signed(
      win_cfo_q
  )) : '0)) && (u_loader.cfo_q == win_cfo_q) && (u_loader.meta_q == win_meta_q) &&
      (u_loader.emit_left_q != '0) && (32'(u_loader.emit_left_q) <= 512)));

endmodule

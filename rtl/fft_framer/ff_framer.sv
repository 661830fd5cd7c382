// fft_framer framing state machine: on the symbol-start pulse, the list of
// windows (references over element C, then payload symbols), their start
// indices and start phases, the readiness and drop decisions, the restart and
// the abandon command (specification, fft_framer, "Framing" and "Bit-true
// arithmetic").

module ff_framer
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG   = FF_CFG_DEFAULT,
    parameter type     SMP_T = ff_smp_t,
    parameter type     WIN_T = ff_win_t
) (
    input  logic                    clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                    rst_n,
    // verilator lint_on SYNCASYNCNET
    // verilator lint_off UNUSEDSIGNAL
    // Only the strobe and the index are read: s0 is an index, not a sample.
    input  SMP_T                    smp_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    sym_start_i,
    input  logic signed [CFO_W-1:0] cfo_i,
    input  logic                    cfo_valid_i,
    input  logic                    enable_i,
    input  logic        [      1:0] ref_windows_i,
    input  logic        [IDX_W-1:0] sym_count_i,
    input  logic                    inverse_i,
    input  logic        [IDX_W-1:0] wr_idx_i,
    input  logic        [RING_AW:0] fill_i,
    input  logic                    loader_busy_i,
    input  logic                    ld_last_i,
    input  logic                    ld_ready_i,
    output WIN_T                    win_o,
    output logic                    restart_o,
    output logic                    drop_o,
    output logic                    nocfo_o,
    output logic                    abandon_o,
    output logic                    abandon_load_o,
    output logic                    busy_o
);

  localparam int SYM_PERIOD = ff_sym_period(CFG.fft_len, CFG.cp_len);
  // Every window starts BACKOFF samples into the cyclic prefix, so that a late
  // boundary estimate does not pull in the next symbol.
  localparam int BACKOFF = ff_backoff(CFG.cp_backoff, CFG.cp_len);
  localparam logic [IDX_W-1:0] REF0_FROM_S0 = IDX_W'(ff_ref0_from_s0(
      CFG.fft_len, CFG.cp_len, CFG.cp_backoff
  ));
  localparam logic [IDX_W-1:0] REF1_FROM_S0 = IDX_W'(ff_ref1_from_s0(
      CFG.fft_len, CFG.cp_len, CFG.cp_backoff
  ));
  localparam logic [IDX_W-1:0] PAY1_FROM_S0 = IDX_W'(ff_pay1_from_s0(
      CFG.fft_len, CFG.cp_len, CFG.cp_backoff
  ));
  localparam logic [IDX_W-1:0] STEP_REF_IDX = IDX_W'(CFG.fft_len);
  localparam logic [IDX_W-1:0] STEP_SYM_IDX = IDX_W'(SYM_PERIOD);
  localparam logic signed [IDX_W:0] D_READY = (IDX_W + 1)'(WIN_READY_D);
  localparam logic signed [IDX_W:0] D_MAX = (IDX_W + 1)'(ff_d_max(CFG.ring_depth, CFG.drop_margin));
  localparam logic [IDX_W-1:0] IDX_ONE = IDX_W'(1);
  localparam logic signed [CFO_W-1:0] CFO_NONE = '0;
  localparam logic [IDX_W-1:0] REF1_INDEX = IDX_W'(1);
  localparam logic [1:0] REF_ALL = 2'(REF_WINDOWS_MAX);
  // Constant factors of the phase (section "Bit-true arithmetic"): the start
  // offsets o = -1024 - b, -512 - b, cp_len - b and the window steps 512,
  // 512 + cp_len.
  localparam logic [PH_W-1:0] K_REF0 = PH_W'(2 * int'(CFG.fft_len) + BACKOFF);
  localparam logic [PH_W-1:0] K_REF1 = PH_W'(int'(CFG.fft_len) + BACKOFF);
  localparam logic [PH_W-1:0] K_CP = PH_W'(int'(CFG.cp_len) - BACKOFF);
  localparam logic [PH_W-1:0] K_STEP_REF = PH_W'(CFG.fft_len);
  localparam logic [PH_W-1:0] K_STEP_SYM = PH_W'(SYM_PERIOD);

  ff_fr_state_e             state_q;
  logic                     init_q;
  logic                     seq_end_q;
  logic         [IDX_W-1:0] s0_q;
  logic signed  [CFO_W-1:0] cfo_q;
  logic         [      1:0] nref_q;
  logic         [IDX_W-1:0] sym_count_q;
  logic                     inverse_q;
  logic         [IDX_W-1:0] last_idx_q;
  // The pending window.
  logic         [IDX_W-1:0] nw_start_q;
  logic         [ PH_W-1:0] nw_phase_q;
  ff_kind_e                 nw_kind_q;
  logic         [IDX_W-1:0] nw_index_q;
  WIN_T                     win_q;
  logic                     restart_q;
  logic                     drop_q;
  logic                     nocfo_q;
  logic                     abandon_q;
  logic                     abandon_load_q;

  logic                     pulse;
  logic         [ PH_W-1:0] cfo_ext;
  logic         [ PH_W-1:0] phase_ref0;
  logic         [ PH_W-1:0] phase_ref1;
  logic         [ PH_W-1:0] phase_pay1;
  logic         [ PH_W-1:0] step_ref;
  logic         [ PH_W-1:0] step_sym;
  logic signed  [  IDX_W:0] win_dist;
  logic                     ready;
  logic                     present;
  logic                     too_old;
  logic                     can_start;
  logic                     start;
  logic                     drop;
  logic                     advance;
  logic                     has_next;
  logic         [IDX_W-1:0] adv_start;
  logic         [ PH_W-1:0] adv_phase;
  ff_kind_e                 adv_kind;
  logic         [IDX_W-1:0] adv_index;
  logic                     last_payload;

  // $fatal, not $error: a simulator that only warns on $error must still
  // stop, since cp_len + b above CP_LEN_MAX would lose reference windows.
  if (!ff_cfg_legal(CFG)) begin : g_cfg_check
    $fatal(1, "ff_framer: configuration outside its legal ranges (cp_len + b <= %0d)", CP_LEN_MAX);
  end

  assign pulse = sym_start_i && enable_i;

  // Phase constants of the latched cfo, mod 2^25: shift-and-add terms.
  assign cfo_ext = $unsigned(PH_W'(cfo_q));
  assign phase_ref0 = cfo_ext * K_REF0;
  assign phase_ref1 = cfo_ext * K_REF1;
  assign phase_pay1 = '0 - (cfo_ext * K_CP);
  assign step_ref = cfo_ext * K_STEP_REF;
  assign step_sym = cfo_ext * K_STEP_SYM;

  // D = wr_idx - start as a signed 16-bit difference.
  assign win_dist = (IDX_W + 1)'($signed(wr_idx_i - nw_start_q));
  assign ready = win_dist >= D_READY;
  assign present = (win_dist >= 0) && ({1'b0, fill_i} > win_dist[RING_AW+1:0]) && (win_dist <= D_MAX);
  assign too_old = (win_dist > D_MAX) || ((win_dist >= 0) && ({1'b0, fill_i} <= win_dist[RING_AW+1:0]));
  assign can_start = ready && present && ld_ready_i && !loader_busy_i;
  assign start = (state_q == FR_WAIT) && !init_q && !pulse && can_start;
  assign drop = (state_q == FR_WAIT) && !init_q && !pulse && too_old;
  assign advance = start || drop;

  // Next window of the list after the pending one.
  assign last_payload = (nw_kind_q == FF_KIND_PAY) && (sym_count_q != '0) &&
                        (nw_index_q >= sym_count_q);
  assign has_next = enable_i && !last_payload;
  always_comb begin
    if (nw_kind_q == FF_KIND_REF && nw_index_q == '0) begin
      adv_kind  = FF_KIND_REF;
      adv_index = REF1_INDEX;
      adv_start = nw_start_q + STEP_REF_IDX;
      adv_phase = nw_phase_q - step_ref;
    end else if (nw_kind_q == FF_KIND_REF) begin
      adv_kind  = FF_KIND_PAY;
      adv_index = IDX_ONE;
      adv_start = nw_start_q + STEP_SYM_IDX;
      adv_phase = nw_phase_q - step_sym;
    end else begin
      adv_kind  = FF_KIND_PAY;
      adv_index = nw_index_q + IDX_ONE;
      adv_start = nw_start_q + STEP_SYM_IDX;
      adv_phase = nw_phase_q - step_sym;
    end
  end

  // s0 is the last sample presented before the pulse clock.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_idx_q <= '0;
    end else if (smp_i.valid) begin
      last_idx_q <= smp_i.idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= FR_IDLE;
      init_q      <= 1'b0;
      seq_end_q   <= 1'b0;
      s0_q        <= '0;
      cfo_q       <= '0;
      nref_q      <= '0;
      sym_count_q <= '0;
      inverse_q   <= 1'b0;
      nw_start_q  <= '0;
      nw_phase_q  <= '0;
      nw_kind_q   <= FF_KIND_REF;
      nw_index_q  <= '0;
    end else begin
      init_q <= pulse;
      if (pulse) begin
        s0_q        <= last_idx_q;
        cfo_q       <= cfo_valid_i ? cfo_i : CFO_NONE;
        nref_q      <= (ref_windows_i > REF_ALL) ? REF_ALL : ref_windows_i;
        sym_count_q <= sym_count_i;
        inverse_q   <= inverse_i;
      end
      if (init_q) begin
        // First window of the new list, from the latched s0 and cfo.
        if (nref_q == REF_ALL) begin
          nw_kind_q  <= FF_KIND_REF;
          nw_index_q <= '0;
          nw_start_q <= s0_q + REF0_FROM_S0;
          nw_phase_q <= phase_ref0;
        end else if (nref_q != '0) begin
          nw_kind_q  <= FF_KIND_REF;
          nw_index_q <= REF1_INDEX;
          nw_start_q <= s0_q + REF1_FROM_S0;
          nw_phase_q <= phase_ref1;
        end else begin
          nw_kind_q  <= FF_KIND_PAY;
          nw_index_q <= IDX_ONE;
          nw_start_q <= s0_q + PAY1_FROM_S0;
          nw_phase_q <= phase_pay1;
        end
      end else if (advance) begin
        nw_kind_q  <= adv_kind;
        nw_index_q <= adv_index;
        nw_start_q <= adv_start;
        nw_phase_q <= adv_phase;
      end
      // A pulse restarts the list in every state; a load in progress is
      // abandoned with the rest of the earlier pulse's windows.
      if (pulse) begin
        state_q   <= FR_WAIT;
        seq_end_q <= 1'b0;
      end else begin
        unique case (state_q)
          FR_IDLE: begin
            // Only a pulse leaves IDLE (above).
          end
          FR_WAIT: begin
            if (start) begin
              state_q   <= FR_LOAD;
              seq_end_q <= !has_next;
            end else if (drop && !has_next) begin
              state_q <= FR_IDLE;
            end
          end
          FR_LOAD: begin
            if (ld_last_i) begin
              state_q <= FR_SETTLE;
            end
          end
          FR_SETTLE: begin
            // One clock for ld_ready_i to see the finished load.
            state_q <= seq_end_q ? FR_IDLE : FR_WAIT;
          end
        endcase
      end
    end
  end

  // Window command and events, registered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q          <= '0;
      restart_q      <= 1'b0;
      drop_q         <= 1'b0;
      nocfo_q        <= 1'b0;
      abandon_q      <= 1'b0;
      abandon_load_q <= 1'b0;
    end else begin
      win_q.valid        <= start;
      win_q.start        <= nw_start_q;
      win_q.phase        <= nw_phase_q;
      win_q.cfo          <= cfo_q;
      win_q.meta.kind    <= nw_kind_q;
      win_q.meta.index   <= nw_index_q;
      win_q.meta.inverse <= inverse_q;
      restart_q          <= pulse && (state_q != FR_IDLE);
      drop_q             <= drop;
      nocfo_q            <= pulse && !cfo_valid_i;
      // The abandon clock is the clock after the pulse; a load whose last
      // value was taken in the pulse clock is in a buffer, counted there.
      abandon_q          <= pulse;
      abandon_load_q     <= pulse && (state_q == FR_LOAD) && !ld_last_i;
    end
  end

  assign win_o          = win_q;
  assign restart_o      = restart_q;
  assign drop_o         = drop_q;
  assign nocfo_o        = nocfo_q;
  assign abandon_o      = abandon_q;
  assign abandon_load_o = abandon_load_q;
  assign busy_o         = (state_q != FR_IDLE);

  // ---- assertions
`ifndef SYNTHESIS
  // Start of a window against s0 from its kind and index (section "Windows"),
  // modulo 2^16 like the indices.
  function automatic logic [IDX_W-1:0] chk_from_s0(ff_kind_e kind, logic [IDX_W-1:0] index);
    if (kind == FF_KIND_REF) begin
      return (index == '0) ? REF0_FROM_S0 : REF1_FROM_S0;
    end
    return PAY1_FROM_S0 + (index - IDX_ONE) * STEP_SYM_IDX;
  endfunction

  // phi(d) = -cfo * d mod 2^25 for the first sample, d = start - s0 + 512 + cp_len.
  function automatic logic [PH_W-1:0] chk_phase(logic signed [CFO_W-1:0] cfo,
                                                logic [IDX_W-1:0] from_s0);
    return $unsigned(PH_W'(-(longint'(cfo) * (longint'($signed(from_s0)) + longint'(SYM_PERIOD)))));
  endfunction

  logic [IDX_W-1:0] chk_start;
  logic [ PH_W-1:0] chk_first_phase;

  assign chk_start = s0_q + chk_from_s0(nw_kind_q, nw_index_q);
  assign chk_first_phase = chk_phase(cfo_q, nw_start_q - s0_q);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {FR_IDLE, FR_WAIT, FR_LOAD, FR_SETTLE});
  a_win_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ld_ready_i && !loader_busy_i);
  a_win_ready_present :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready && present);
  a_one_load_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) win_o.valid |-> state_q == FR_LOAD);
  a_no_start_and_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && drop));
  // The last value of an abandoned load may still be on ld_o in the abandon
  // clock, where it is not taken.
  a_last_only_in_load :
  assert property (@(posedge clk) disable iff (!rst_n) ld_last_i |->
      state_q == FR_LOAD || abandon_q);
  // The abandon rule: every pulse moves to WAIT and commands the abandon in the
  // next clock; the load counted is one that had not ended in the pulse clock.
  a_pulse_to_wait :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |=>
      state_q == FR_WAIT && init_q && abandon_q);
  a_abandon_only_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_q |-> $past(pulse));
  a_abandon_load_counted :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |=> abandon_load_q == $past(
      state_q == FR_LOAD && !ld_last_i
  ));
  a_no_command_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) abandon_q |-> !win_o.valid);
  a_window_geometry :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q != FR_IDLE) && !init_q |-> nw_start_q == chk_start);
  a_first_window_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_q && !pulse |=> nw_phase_q == chk_first_phase);
  // Counterparts of the framer's proof (fft_framer, "Proofs", ff_framer): the first
  // window of a list by ref_windows_i, a drop only of a window that is not present,
  // the restart event.
  a_first_window_kind :
  assert property (@(posedge clk) disable iff (!rst_n) init_q && !pulse |=>
      (nref_q == REF_ALL) ? (nw_kind_q == FF_KIND_REF && nw_index_q == '0) :
      (nref_q != '0) ? (nw_kind_q == FF_KIND_REF && nw_index_q == REF1_INDEX) :
      (nw_kind_q == FF_KIND_PAY && nw_index_q == IDX_ONE));
  a_drop_not_present :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> !present);
  a_restart_rule :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> restart_o == $past(
      pulse && state_q != FR_IDLE
  ));
`endif

endmodule

// Unit bench of ff_framer with ff_front, ff_ring_ram, ff_loader and ff_derot, the engine
// played by the bench, every clock against the clock-level reference model (fft_framer
// specification, "Windows", "Framing", "Schedule", "Bit-true arithmetic"): win_o, events,
// ring reads, samples and phases to the derotator, derotated values; pulses in every state,
// loads stopped by a pulse; cp_len and cp_backoff from the parameters CP_LEN, CP_BACKOFF.

module tb_ff_framer;
  import ff_pkg::*;
  import ffm_dpi_pkg::*;
  import ff_tb_pkg::*;

  parameter int CP_LEN = 128;
  parameter int CP_BACKOFF = FFM_CP_BACKOFF;
  parameter string CASES = "ff_unit_framer";

  localparam ff_cfg_t CFG = '{
      clks_per_sample: 16,
      cp_len: CP_LEN,
      fft_len: 512,
      ring_depth: 2048,
      drop_margin: 16,
      cp_backoff: CP_BACKOFF
  };
  localparam int PACE = 16;
  localparam int N = 512;
  localparam int SYM = N + CP_LEN;
  localparam int RING = 2048;
  localparam int D_MAX = RING - 16;
  // every window starts B_OFF = min(cp_backoff, cp_len) samples early (specification,
  // "Windows, ring and buffers"); reference 0 is then 1536 + cp_len + B_OFF old at the pulse
  localparam int B_OFF = CP_BACKOFF < CP_LEN ? CP_BACKOFF : CP_LEN;
  localparam int REF0_D = 3 * N + CP_LEN + B_OFF;
  localparam int IDX_MOD = 1 << IDX_W;
  localparam longint PH_MOD = 64'd1 << PH_W;
  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;
  localparam longint MAX_CLOCKS = 64'd12_000_000;

  logic                     clk;
  logic                     rst_n;
  logic                     smp_valid;
  logic signed  [     11:0] smp_i;
  logic signed  [     11:0] smp_q;
  logic                     sym_start;
  logic signed  [CFO_W-1:0] cfo;
  logic                     cfo_valid;
  logic                     enable;
  logic         [      1:0] ref_windows;
  logic         [IDX_W-1:0] sym_count;
  logic                     inverse;
  logic                     ld_ready;

  ff_smp_t                  smp;
  logic                     early;
  ff_ring_req_t             ring_req;
  ff_ring_rsp_t             ring_rsp;
  ff_win_t                  win;
  ff_rot_t                  rot;
  ff_ld_t                   ld;
  logic                     ld_last;
  logic                     loader_busy;
  logic         [IDX_W-1:0] wr_idx;
  logic         [RING_AW:0] fill;
  logic                     restart_ev;
  logic                     drop_ev;
  logic                     nocfo_ev;
  logic                     abandon_ev;
  logic                     abandon_load_ev;
  logic                     framer_busy;

  ff_front #(
      .CFG  (CFG),
      .SMP_T(ff_smp_t)
  ) u_front (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_i(smp_valid),
      .smp_i_i    (smp_i),
      .smp_q_i    (smp_q),
      .smp_o      (smp),
      .early_o    (early)
  );

  ff_ring_ram #(
      .CFG       (CFG),
      .RING_REQ_T(ff_ring_req_t),
      .RING_RSP_T(ff_ring_rsp_t)
  ) u_ring_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(ring_req),
      .rsp_o(ring_rsp)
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
      .abandon_i (abandon_ev),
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
  ) u_framer (
      .clk           (clk),
      .rst_n         (rst_n),
      .smp_i         (smp),
      .sym_start_i   (sym_start),
      .cfo_i         (cfo),
      .cfo_valid_i   (cfo_valid),
      .enable_i      (enable),
      .ref_windows_i (ref_windows),
      .sym_count_i   (sym_count),
      .inverse_i     (inverse),
      .wr_idx_i      (wr_idx),
      .fill_i        (fill),
      .loader_busy_i (loader_busy),
      .ld_last_i     (ld_last),
      .ld_ready_i    (ld_ready),
      .win_o         (win),
      .restart_o     (restart_ev),
      .drop_o        (drop_ev),
      .nocfo_o       (nocfo_ev),
      .abandon_o     (abandon_ev),
      .abandon_load_o(abandon_load_ev),
      .busy_o        (framer_busy)
  );

  ff_derot #(
      .CFG  (CFG),
      .ROT_T(ff_rot_t),
      .LD_T (ff_ld_t)
  ) u_derot (
      .clk   (clk),
      .rst_n (rst_n),
      .rot_i (rot),
      .abandon_i(abandon_ev),
      .ld_o  (ld),
      .last_o(ld_last)
  );

  // ---------------------------------------------------------------- bookkeeping
  bit trace = 1'b0;  // +trace: every pulse, win_o and drop
  longint cyc = 0;  // the clock whose inputs and outputs the monitor is looking at
  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", cyc, msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    if (cyc > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", cyc);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------- reference state
  // Samples by index (mod 2^16) with the clock of their strobe; since reset.
  int hist_i[IDX_MOD];
  int hist_q[IDX_MOD];
  longint strobe_cyc[$];  // strobe clocks of the accepted samples, oldest first (last 4096)
  int n_since_reset = 0;  // accepted samples since reset
  bit have_last = 1'b0;
  longint last_accept = 0;
  // the clock-level model's pending window in the previous clock (a drop's window)
  int prev_pend_valid = 0;
  int prev_pend_kind, prev_pend_index, prev_pend_start, prev_pend_d;
  int prev_wr_idx = 0;
  longint pulse_cyc = -1;  // the latest pulse with enable_i high
  bit pulse_first_pending = 1'b0;  // its first window not yet sent or dropped
  int pulse_refs = 2;
  bit ab_now = 1'b0;  // abandon_o in this clock (the stand-in engine's input)

  // figures
  int n_sent[2] = '{0, 0};
  int n_sent_ref[2] = '{0, 0};
  int n_drops = 0;
  int n_drop_old = 0;
  int n_drop_absent = 0;
  int n_drop_ref0_old = 0;  // reference 0 present but past the deadline
  int n_restarts = 0;
  int n_nocfo = 0;
  int n_abandons = 0;
  int n_abandon_loads = 0;  // pulses that stopped a load
  int n_pulses = 0;
  int n_ignored = 0;
  int n_values = 0;
  int n_rot = 0;
  int n_reads = 0;
  int n_lat3 = 0;
  int n_read5 = 0;
  int n_read6 = 0;
  int max_d_sent = 0;
  int max_d_decided = 0;  // largest D of a send decision (the D at win_o may be one more)
  int max_d_ref0 = 0;  // largest D of reference 0's send decision
  int n_early = 0;
  longint first_read_pulse = -1;
  longint win_cyc = -1;
  int max_load_clocks = 0;

  // engine stand-in: ld_ready falls after a first value, rises hold clocks after a last,
  // and is high in the clock after an abandon (the engine's contract)
  int hold_min = 0;
  int hold_max = 3;
  longint ready_at = 0;
  bit ready_pending = 1'b0;
  bit stall_next = 1'b0;
  int stall_len = 0;

  function automatic int wrap16(input longint v);
    longint r;
    r = v % IDX_MOD;
    if (r < 0) r += IDX_MOD;
    return int'(r);
  endfunction

  function automatic int sgn16(input int v);
    int d;
    d = wrap16(longint'(v));
    return d >= IDX_MOD / 2 ? d - IDX_MOD : d;
  endfunction

  function automatic int phase_step(input int phase0, input int cfo_v, input int n);
    longint p;
    p = (longint'(phase0) - longint'(cfo_v) * longint'(n)) % PH_MOD;
    if (p < 0) p += PH_MOD;
    return int'(p);
  endfunction

  // Samples written by clock c (their write, cycle 1, before c): strobe <= c - 3.
  function automatic int written_by(input longint c);
    int count;
    count = 0;
    for (int k = strobe_cyc.size() - 1; k >= 0; k--) begin
      if (strobe_cyc[k] <= c - 3) begin
        count = n_since_reset - (strobe_cyc.size() - 1 - k);
        break;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------- monitor
  // Every clock against the clock-level model of the framer, the loader and the
  // derotator (the engine's ld_ready_i from the stand-in): win_o, the events, every ring
  // read, every sample and phase on rot_o, every derotated value on ld_o (the sample
  // values from the bench's own record of the stream, the rotator from the model).
  always @(posedge clk) begin : monitor
    bit accept;
    if (!rst_n) begin
      cyc <= cyc + 1;
    end else begin
      // pacing (the same rule as the front end; early strobes are discarded)
      accept = smp_valid && (!have_last || cyc - last_accept >= PACE);
      if (smp_valid && !accept) n_early++;
      if (accept) begin
        have_last = 1'b1;
        last_accept = cyc;
        hist_i[n_since_reset%IDX_MOD] = int'(smp_i);
        hist_q[n_since_reset%IDX_MOD] = int'(smp_q);
        strobe_cyc.push_back(cyc);
        if (strobe_cyc.size() > 4096) void'(strobe_cyc.pop_front());
        n_since_reset++;
      end
      ab_now = abandon_ev;
      check_win();
      check_events();
      check_ring_read();
      check_rot();
      check_ld();
      check_ring_write();
      if (sym_start && enable) begin
        n_pulses++;
        pulse_cyc = cyc;
        pulse_first_pending = 1'b1;
        pulse_refs = ref_windows >= 2 ? 2 : int'(ref_windows);
        if (trace) $display("trace %0d: pulse, model state %0d", cyc, ffm_ctl_state());
      end else if (sym_start) n_ignored++;
      prev_pend_valid =
          ffm_ctl_pending(prev_pend_kind, prev_pend_index, prev_pend_start, prev_pend_d);
      prev_wr_idx = int'(wr_idx);
      ffm_ctl_ld_ready(int'(ld_ready));
      ffm_ctl_step(int'(smp_valid), int'(sym_start), int'(enable), int'(cfo), int'(cfo_valid),
                   int'(ref_windows), int'(sym_count), int'(inverse), 1, 0);
      if (ffm_ctl_errors() != 0) begin
        fail("the clock-level model found its own state inconsistent");
        $fatal(1, "model");
      end
      cyc <= cyc + 1;
    end
  end

  task automatic check_win();
    int m_list, m_kind, m_index, m_start, m_phase, m_cfo, m_inv, m_valid, d;
    m_valid = ffm_ctl_win_o(m_list, m_kind, m_index, m_start, m_phase);
    void'(ffm_ctl_win_cfo(m_cfo, m_inv));
    if (m_valid != int'(win.valid)) begin
      fail($sformatf(
           "win_o %0d, the model %0d (kind %0d index %0d start %0d)",
           win.valid,
           m_valid,
           m_kind,
           m_index,
           m_start
           ));
      return;
    end
    if (m_valid == 0) return;
    if (!ld_ready) fail("win_o while ld_ready_i is low");
    if (int'(win.start) != m_start || int'(win.phase) != m_phase || int'(win.cfo) != m_cfo ||
        int'(win.meta.kind) != m_kind || int'(win.meta.index) != m_index ||
        int'(win.meta.inverse) != m_inv)
      fail($sformatf(
           "win_o start %0d phase %0d cfo %0d kind %0d index %0d inv %0d, the model %0d %0d %0d %0d %0d %0d",
           win.start,
           win.phase,
           win.cfo,
           win.meta.kind,
           win.meta.index,
           win.meta.inverse,
           m_start,
           m_phase,
           m_cfo,
           m_kind,
           m_index,
           m_inv
           ));
    if (trace)
      $display("trace %0d: win_o kind %0d index %0d start %0d", cyc, m_kind, m_index, m_start);
    d = sgn16(int'(wr_idx) - m_start);
    if (d > max_d_sent) max_d_sent = d;
    d = sgn16(prev_wr_idx - m_start);
    if (d > max_d_decided) max_d_decided = d;
    if (m_kind == 0 && m_index == 0 && d > max_d_ref0) max_d_ref0 = d;
    if (m_kind == 0) n_sent_ref[m_index]++;
    n_sent[m_kind]++;
    if (pulse_first_pending) begin
      if (cyc == pulse_cyc + 3) n_lat3++;
      first_read_pulse = pulse_cyc;
      pulse_first_pending = 1'b0;
    end else first_read_pulse = -1;
    win_cyc = cyc;
  endtask

  task automatic check_events();
    if (int'(restart_ev) != ffm_ctl_event(
            0
        ) || int'(drop_ev) != ffm_ctl_event(
            1
        ) || int'(nocfo_ev) != ffm_ctl_event(
            2
        ) || int'(abandon_ev) != ffm_ctl_event(
            3
        ) || int'(abandon_load_ev) != ffm_ctl_event(
            4
        ))
      fail($sformatf(
           "events restart %0d drop %0d nocfo %0d abandon %0d abandon_load %0d, the model %0d %0d %0d %0d %0d",
           restart_ev,
           drop_ev,
           nocfo_ev,
           abandon_ev,
           abandon_load_ev,
           ffm_ctl_event(
               0
           ),
           ffm_ctl_event(
               1
           ),
           ffm_ctl_event(
               2
           ),
           ffm_ctl_event(
               3
           ),
           ffm_ctl_event(
               4
           )
           ));
    if (restart_ev) n_restarts++;
    if (nocfo_ev) n_nocfo++;
    if (abandon_ev) n_abandons++;
    if (abandon_load_ev) n_abandon_loads++;
    if (drop_ev) begin
      n_drops++;
      if (pulse_first_pending) pulse_first_pending = 1'b0;
      if (prev_pend_valid != 0) begin
        int wc;
        wc = written_by(cyc - 1);
        if (wc > RING) wc = RING;
        if (wc < prev_pend_d + 1) n_drop_absent++;
        else begin
          n_drop_old++;
          if (prev_pend_kind == 0 && prev_pend_index == 0) n_drop_ref0_old++;
        end
      end
      if (trace)
        $display(
            "trace %0d: drop kind %0d index %0d D %0d",
            cyc,
            prev_pend_kind,
            prev_pend_index,
            prev_pend_d
        );
    end
  endtask

  // Ring reads: the model's, at the address of the word's first sample; the first read of
  // a pulse's first window 5 clocks after the pulse, 6 after a write.
  task automatic check_ring_read();
    int m_start, m_first, m_k, m_valid;
    bit rd;
    m_valid = ffm_ctl_ring_read(m_start, m_first, m_k);
    rd = ring_req.valid && !ring_req.write;
    if (m_valid != int'(rd)) begin
      fail($sformatf("ring read %0d, the model %0d", rd, m_valid));
      return;
    end
    if (!rd) return;
    n_reads++;
    if (int'(ring_req.addr) != (m_start + m_first) % RING)
      fail($sformatf(
           "ring read at %0d, the model's sample %0d of the window at %0d",
           ring_req.addr,
           m_first,
           m_start
           ));
    if (first_read_pulse >= 0 && m_first == 0) begin
      if (cyc == first_read_pulse + 5) n_read5++;
      else if (cyc == first_read_pulse + 6) n_read6++;
      else fail($sformatf("first ring read %0d clocks after the pulse", cyc - first_read_pulse));
      first_read_pulse = -1;
    end
  endtask

  // Samples to the derotator: the window's samples in order with their phases.
  task automatic check_rot();
    int m_start, m_phase, m_cfo, m_kind, m_index, m_inv, m_n, m_valid, n;
    m_valid = ffm_ctl_rot(m_start, m_phase, m_cfo, m_kind, m_index, m_inv, m_n);
    if (m_valid != int'(rot.valid)) begin
      fail($sformatf("rot_o valid %0d, the model %0d (sample %0d)", rot.valid, m_valid, m_n));
      return;
    end
    if (m_valid == 0) return;
    n_rot++;
    n = (m_start + m_n) % IDX_MOD;
    if (int'(rot.i) != hist_i[n] || int'(rot.q) != hist_q[n] || int'(rot.phase) != phase_step(
            m_phase, m_cfo, m_n
        ) || rot.first != (m_n == 0) || rot.last != (m_n == N - 1) || int'(rot.meta.kind) !=
            m_kind || int'(rot.meta.index) != m_index || int'(rot.meta.inverse) != m_inv)
      fail($sformatf(
           "rot_o sample %0d of the window at %0d: i %0d q %0d phase %0d first %0d last %0d, expected i %0d q %0d phase %0d",
           m_n,
           m_start,
           rot.i,
           rot.q,
           rot.phase,
           rot.first,
           rot.last,
           hist_i[n],
           hist_q[n],
           phase_step(
               m_phase, m_cfo, m_n
           )
           ));
  endtask

  // Derotated values: the rotator of "Bit-true arithmetic" on the expected samples; not
  // checked in an abandon clock (the engine does not take that clock's value).
  task automatic check_ld();
    int m_start, m_phase, m_cfo, m_kind, m_index, m_inv, m_n, m_valid, n, yi, yq;
    if (ffm_ctl_abandon_clock() != 0) return;
    if (ld_last !== (ld.valid && ld.last)) fail("last_o differs from ld_o.valid && ld_o.last");
    m_valid = ffm_ctl_ld_full(m_start, m_phase, m_cfo, m_kind, m_index, m_inv, m_n);
    if (m_valid != int'(ld.valid)) begin
      fail($sformatf("ld_o valid %0d, the model %0d (value %0d)", ld.valid, m_valid, m_n));
      return;
    end
    if (m_valid == 0) return;
    n = (m_start + m_n) % IDX_MOD;
    ffm_rotate(hist_i[n], hist_q[n], phase_step(m_phase, m_cfo, m_n), yi, yq);
    n_values++;
    if (int'(ld.i) != yi || int'(ld.q) != yq || ld.first != (m_n == 0) || ld.last != (m_n == N - 1)
        || int'(ld.meta.kind) != m_kind || int'(ld.meta.index) != m_index ||
        int'(ld.meta.inverse) != m_inv)
      fail($sformatf(
           "ld_o value %0d of the window at %0d: %0d %0d first %0d last %0d, expected %0d %0d",
           m_n,
           m_start,
           ld.i,
           ld.q,
           ld.first,
           ld.last,
           yi,
           yq
           ));
    if (ld.last && win_cyc >= 0) begin
      if (cyc - win_cyc > max_load_clocks) max_load_clocks = int'(cyc - win_cyc);
      if (cyc - win_cyc > 560)
        fail($sformatf("last value %0d clocks after win_o (limit 560)", cyc - win_cyc));
    end
  endtask

  // Ring writes: every accepted sample in its cycle 1, at n mod 2048, {Q, I}; nothing else.
  task automatic check_ring_write();
    int n;
    bit due;
    due = strobe_cyc.size() > 0 && strobe_cyc[strobe_cyc.size()-1] == cyc - 2;
    n   = (n_since_reset - 1) % IDX_MOD;
    if (due && !(ring_req.valid && ring_req.write))
      fail($sformatf("no ring write of sample %0d", n));
    else if (!due && ring_req.valid && ring_req.write) fail("ring write with no sample in cycle 1");
    else if (due && (int'(ring_req.addr) != n % RING ||
                     ring_req.wdata != {12'(hist_q[n]), 12'(hist_i[n])}))
      fail($sformatf("ring write of sample %0d at %0d data %06h", n, ring_req.addr, ring_req.wdata
           ));
  endtask

  // ---------------------------------------------------------------- engine stand-in
  always @(posedge clk) begin : engine
    if (!rst_n) begin
      ld_ready <= 1'b0;
      ready_pending = 1'b1;
      ready_at = cyc + 2;
    end else if (ab_now) begin
      // the abandon clock: no value taken, a buffer free from the next clock
      ld_ready <= 1'b1;
      ready_pending = 1'b0;
    end else begin
      if (ld.valid && ld.last) begin
        ready_pending = 1'b1;
        if (stall_next) begin
          ready_at   = cyc + stall_len;
          stall_next = 1'b0;
        end else ready_at = cyc + ffm_rng_range(hold_min, hold_max);
      end
      if (ld.valid && ld.first) ld_ready <= 1'b0;
      else if (ready_pending && cyc >= ready_at) begin
        ld_ready <= 1'b1;
        ready_pending = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  // The strobe generator: one sample every PACE clocks (or gap_extra more), data random.
  int gap_extra = 0;
  int early_rate = 0;  // per mille of clocks with an extra early strobe
  bit strobes_on = 1'b1;
  longint next_strobe = 5;

  always @(negedge clk) begin : strobes
    smp_valid <= 1'b0;
    if (rst_n && strobes_on && cyc >= next_strobe) begin
      smp_valid <= 1'b1;
      smp_i <= 12'(ffm_rng_range(-2048, 2047));
      smp_q <= 12'(ffm_rng_range(-2048, 2047));
      next_strobe = cyc + PACE + (gap_extra > 0 ? ffm_rng_range(0, gap_extra) : 0);
    end else if (rst_n && early_rate > 0 && ffm_rng_range(0, 999) < early_rate) begin
      smp_valid <= 1'b1;  // early: discarded by the front end
      smp_i <= 12'(ffm_rng_range(-2048, 2047));
      smp_q <= 12'(ffm_rng_range(-2048, 2047));
    end
  end

  // Wait for a clock in a given frame cycle (1 .. 16) of the latest accepted sample.
  task automatic wait_cycle(input int frame_cycle);
    int target;
    target = frame_cycle % PACE;
    forever begin
      @(negedge clk);
      if (strobe_cyc.size() > 0 && cyc - strobe_cyc[strobe_cyc.size()-1] - 1 == target) break;
    end
  endtask

  task automatic pulse(input bit en, input bit cv, input int cfo_v, input int refs, input int count,
                       input bit inv);
    enable = en;
    cfo_valid = cv;
    cfo = CFO_W'(cfo_v);
    ref_windows = 2'(refs);
    sym_count = IDX_W'(count);
    inverse = inv;
    sym_start = 1'b1;
    @(negedge clk);
    sym_start = 1'b0;
  endtask

  task automatic wait_samples(input int count);
    int target;
    target = n_since_reset + count;
    while (n_since_reset < target) @(negedge clk);
  endtask

  // Wait until the model's list has ended and every sent window has been loaded.
  task automatic wait_idle(input int max_samples);
    int target;
    target = n_since_reset + max_samples;
    while (ffm_ctl_state() != FFM_ST_IDLE && n_since_reset < target) @(negedge clk);
    if (ffm_ctl_state() != FFM_ST_IDLE) fail("list not finished in time");
    repeat (4) @(negedge clk);
    if (framer_busy) fail("busy_o high with the list ended and no load in progress");
    if (loader_busy) fail("the loader busy with the list ended");
  endtask

  function automatic int rand_cfo();
    return ffm_rng_range(-(1 << (CFO_W - 1)), (1 << (CFO_W - 1)) - 1);
  endfunction

  task automatic reset_in_operation();
    #(ffm_rng_range(1, 3));
    rst_n = 1'b0;
    sym_start = 1'b0;
    repeat (ffm_rng_range(2, 5)) @(negedge clk);
    // the reference restarts empty: fill = 0, index 0, no list
    n_since_reset = 0;
    strobe_cyc = {};
    have_last = 1'b0;
    ffm_ctl_reset();
    pulse_first_pending = 1'b0;
    first_read_pulse = -1;
    win_cyc = -1;
    prev_wr_idx = 0;
    stall_next = 1'b0;
    next_strobe = cyc + ffm_rng_range(1, 40);
    rst_n = 1'b1;
  endtask

  int phase_cycle;
  int target_samples;

  initial begin
    string names[$];
    string list;
    if (!$value$plusargs("list=%s", list)) list = CASES;
    trace = $test$plusargs("trace");
    read_cases(list, names);
    ffm_rng_seed(ffm_seed(names[0]));
    ffm_ctl_config(PACE, CP_LEN, CP_BACKOFF);
    ffm_ctl_external_engine(1);
    $display(
        "seed name %s, cp_len %0d, cp_backoff %0d (back-off b = %0d), reference 0 %0d old at the pulse",
        names[0], CP_LEN, CP_BACKOFF, B_OFF, REF0_D);
    rst_n = 1'b0;
    sym_start = 1'b0;
    enable = 1'b1;
    cfo_valid = 1'b1;
    cfo = '0;
    ref_windows = 2'd2;
    sym_count = 16'd1;
    inverse = 1'b0;
    smp_i = '0;
    smp_q = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // 1. A pulse soon after reset: the references are not in the ring yet (absent),
    //    dropped; payload 1 is present when fill allows.
    wait_samples(600 + CP_LEN);
    wait_cycle(1);
    pulse(1'b1, 1'b1, rand_cfo(), 2, 1, 1'b0);
    wait_idle(3000);
    $display("after reset: sent ref %0d/%0d pay %0d, drops %0d (absent %0d)", n_sent_ref[0],
             n_sent_ref[1], n_sent[1], n_drops, n_drop_absent);
    if (n_drop_absent < 2) fail("references of a pulse right after reset were not dropped");

    // 2. Geometry: ref_windows 0 .. 3, sym_count 1 .. 4, pulse in frame cycle 1
    wait_samples(2100);
    for (int refs = 0; refs < 4; refs++) begin
      for (int count = 1; count <= 3; count += 2) begin
        wait_cycle(1);
        pulse(1'b1, 1'b1, rand_cfo(), refs, count, 1'(ffm_rng_range(0, 1)));
        wait_idle(count * SYM + 3000);
      end
    end
    $display("geometry: sent ref %0d/%0d pay %0d, drops %0d, first-window latency 3 seen %0d",
             n_sent_ref[0], n_sent_ref[1], n_sent[1], n_drops, n_lat3);

    // 3. The pulse at every frame cycle, slower sample rates, random settings
    for (int k = 0; k < 24; k++) begin
      gap_extra   = (k % 3 == 2) ? 8 : 0;
      // every fourth in cycle 0 of the next sample: a sample presented in the pulse clock
      phase_cycle = (k % 4 == 0) ? PACE : ffm_rng_range(1, PACE);
      wait_samples(ffm_rng_range(1, 50));
      wait_cycle(phase_cycle);
      pulse(1'b1, 1'(ffm_rng_range(0, 3) != 0), rand_cfo(), ffm_rng_range(0, 3), ffm_rng_range(1, 4
            ), 1'(ffm_rng_range(0, 1)));
      wait_idle(6 * SYM + 4000);
    end
    gap_extra = 0;

    // 4. enable low at the pulse: ignored
    begin
      int count_before;
      count_before = n_sent[0] + n_sent[1] + n_drops;
      wait_cycle(1);
      pulse(1'b0, 1'b1, rand_cfo(), 2, 3, 1'b0);
      wait_samples(3 * SYM);
      if (n_sent[0] + n_sent[1] + n_drops != count_before || framer_busy)
        fail("a pulse with enable_i low was not ignored");
    end

    // 5. sym_count 0: payload windows until enable_i falls
    wait_cycle(1);
    pulse(1'b1, 1'b1, rand_cfo(), 2, 0, 1'b0);
    wait_samples(12 * SYM);
    wait_cycle(8);
    enable = 1'b0;
    wait_idle(2 * SYM + 2000);
    enable = 1'b1;
    $display("sym_count 0: payload windows so far %0d", n_sent[1]);

    // 6. Restarts: a pulse while waiting for a real-time payload window, and while loading
    for (int k = 0; k < 12; k++) begin
      wait_cycle(1);
      pulse(1'b1, 1'b1, rand_cfo(), ffm_rng_range(0, 2), ffm_rng_range(2, 5), 1'b0);
      if (k % 2 == 0) begin
        // while WAIT (a payload window not yet ready)
        wait_samples(ffm_rng_range(10, SYM));
        wait_cycle(ffm_rng_range(2, 12));
      end else begin
        // in the middle of a load: it stops (abandon rule)
        while (ffm_ctl_state() != FFM_ST_LOAD) @(negedge clk);
        repeat (ffm_rng_range(0, 560)) @(negedge clk);
      end
      pulse(1'b1, 1'(ffm_rng_range(0, 1)), rand_cfo(), ffm_rng_range(0, 3), ffm_rng_range(1, 3),
            1'(ffm_rng_range(0, 1)));
      wait_idle(6 * SYM + 4000);
    end
    $display("restarts: %0d, loads stopped by a pulse %0d", n_restarts, n_abandon_loads);

    // 7. Drops at the deadline: the load port busy for long stretches
    for (int k = 0; k < 12; k++) begin
      stall_next = 1'b1;
      stall_len  = ffm_rng_range(4000, 64000);
      wait_cycle(1);
      pulse(1'b1, 1'b1, rand_cfo(), 2, ffm_rng_range(1, 6), 1'b0);
      wait_idle(70000 / PACE + 8 * SYM);
    end
    $display("stalls: drops %0d (too old %0d, absent %0d)", n_drops, n_drop_old, n_drop_absent);

    // 8. Slow engine, early strobes, index wrap, resets in operation
    hold_max = 6000;
    early_rate = 20;
    target_samples = n_since_reset + 30000;
    while (n_since_reset < target_samples) begin
      wait_cycle(ffm_rng_range(1, PACE));
      pulse(1'b1, 1'(ffm_rng_range(0, 7) != 0), rand_cfo(), ffm_rng_range(0, 3), ffm_rng_range(1, 8
            ), 1'(ffm_rng_range(0, 1)));
      if (ffm_rng_range(0, 1) == 0) wait_samples(ffm_rng_range(1, 3 * SYM));
      else wait_idle(20 * SYM + 40000 / PACE);
    end
    wait_idle(20 * SYM + 40000 / PACE);
    early_rate = 0;
    hold_max   = 3;
    for (int k = 0; k < 3; k++) begin
      wait_samples(ffm_rng_range(1, 3000));
      if (k == 1) begin
        wait_cycle(1);
        pulse(1'b1, 1'b1, rand_cfo(), 2, 3, 1'b0);
        repeat (ffm_rng_range(1, 3000)) @(negedge clk);
      end
      reset_in_operation();
      wait_samples(2100);
      wait_cycle(1);
      pulse(1'b1, 1'b1, rand_cfo(), 2, 2, 1'b1);
      wait_idle(6 * SYM + 4000);
    end

    $display("pulses %0d (ignored %0d), restarts %0d, nocfo %0d, early strobes %0d", n_pulses,
             n_ignored, n_restarts, n_nocfo, n_early);
    $display("sent: ref0 %0d, ref1 %0d, payload %0d; drops %0d (too old %0d, absent %0d)",
             n_sent_ref[0], n_sent_ref[1], n_sent[1], n_drops, n_drop_old, n_drop_absent);
    $display(
        "values checked %0d; largest D at win_o %0d, of a send decision %0d (limit %0d); win_o to last value <= %0d",
        n_values, max_d_sent, max_d_decided, D_MAX, max_load_clocks);
    $display("first window: win_o at pulse + 3 seen %0d; first read at + 5: %0d, + 6: %0d", n_lat3,
             n_read5, n_read6);
    $display(
        "reference 0: largest D of its send decision %0d, dropped past the deadline %0d times; abandons %0d (loads stopped %0d); ring reads %0d, samples to the derotator %0d",
        max_d_ref0, n_drop_ref0_old, n_abandons, n_abandon_loads, n_reads, n_rot);
    if (n_sent_ref[1] < 10 || n_sent[1] < 50 || n_drop_old < 3 || n_restarts < 10 ||
        n_nocfo < 3 || n_lat3 < 10 || n_abandon_loads < 3)
      fail("coverage of the directed cases not reached");
    // reference 0 is decided two clocks after every pulse with D = 1536 + cp_len + b + w
    // <= 2032 (specification, "Framing", both reference windows in every state): never
    // lost to the deadline, and at cp_len + b = 495 sent at D = 2032 exactly when a
    // sample is presented in the pulse clock
    if (n_sent_ref[0] < 10) fail("reference 0 sent fewer than 10 times");
    if (n_drop_ref0_old != 0) fail("reference 0 dropped past the deadline");
    if (REF0_D == D_MAX - 1 && max_d_ref0 != D_MAX)
      fail("cp_len + b = 495: reference 0 never sent at D = 2032");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Unit bench of ff_framer with ff_front, ff_ring_ram, ff_loader and ff_derot, the
// engine's load port played by the bench, against a reference of the window list
// written from the fft_framer specification ("Windows, ring and buffers", "Framing",
// "Bit-true arithmetic"): every win_o, every sample and phase to the derotator, every
// derotated value, drops, restarts, nocfo, latencies; cp_len and cp_backoff from the
// parameters CP_LEN and CP_BACKOFF.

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
  localparam int SLACK = 3;  // clocks of tolerance on a decision against the D rules
  localparam int LIVE = 6;  // clocks a possible decision may wait before it is missed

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
      .clk          (clk),
      .rst_n        (rst_n),
      .smp_i        (smp),
      .sym_start_i  (sym_start),
      .cfo_i        (cfo),
      .cfo_valid_i  (cfo_valid),
      .enable_i     (enable),
      .ref_windows_i(ref_windows),
      .sym_count_i  (sym_count),
      .inverse_i    (inverse),
      .wr_idx_i     (wr_idx),
      .fill_i       (fill),
      .loader_busy_i(loader_busy),
      .ld_last_i    (ld_last),
      .ld_ready_i   (ld_ready),
      .win_o        (win),
      .restart_o    (restart_ev),
      .drop_o       (drop_ev),
      .nocfo_o      (nocfo_ev),
      .busy_o       (framer_busy)
  );

  ff_derot #(
      .CFG  (CFG),
      .ROT_T(ff_rot_t),
      .LD_T (ff_ld_t)
  ) u_derot (
      .clk   (clk),
      .rst_n (rst_n),
      .rot_i (rot),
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

  // The window list of the latest pulse.
  typedef struct {
    int kind;
    int index;  // true number (reference copy or payload symbol)
    int start;
    longint o;  // start - B
    int cfo;
    bit inverse;
    int list;
  } win_ref_t;

  bit list_active = 1'b0;
  int list_no = -1;
  int l_s0, l_cfo, l_refs, l_count;
  bit l_inverse;
  win_ref_t pending;  // the next window of the active list
  // the previous list's pending window, for a decision taken in the clocks of a restart
  win_ref_t old_pending;
  bit old_valid = 1'b0;
  longint old_until = 0;

  // Windows sent and not yet fully seen on rot_o and ld_o.
  win_ref_t rot_q[$];
  win_ref_t ld_q[$];
  int rot_m = 0;
  int ld_m = 0;
  longint win_cyc_q[$];  // clock of win_o of every window still on rot_o or ld_o
  bit loading = 1'b0;  // from win_o to the clock after its last derotated value
  longint load_end = -100;

  // expected events: the clock of the pulse that causes them
  longint exp_restart[$];
  longint exp_nocfo[$];
  // the first-window latency check: pulse clock, or -1
  longint first_pulse = -1;
  longint first_read_pulse = -1;
  // liveness counters
  int send_wait = 0;
  int drop_wait = 0;

  // figures
  int n_sent[2] = '{0, 0};
  int n_sent_ref[2] = '{0, 0};
  int n_drops = 0;
  int n_drop_old = 0;
  int n_drop_absent = 0;
  int n_drop_ref0_old = 0;  // reference 0 present but past the deadline
  int n_restarts = 0;
  int n_nocfo = 0;
  int n_pulses = 0;
  int n_ignored = 0;
  int n_values = 0;
  int n_lat3 = 0;
  int n_read5 = 0;
  int n_read6 = 0;
  int max_d_sent = 0;
  int max_d_decided = 0;  // largest D of a send decision (the D at win_o may be one more)
  int max_load_clocks = 0;
  int n_lists_ended = 0;
  int n_early = 0;

  // engine stand-in: ld_ready falls after a first value, rises hold clocks after a last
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

  function automatic int phase_of(input int cfo_v, input longint d);
    longint p;
    p = (-longint'(cfo_v) * d) % PH_MOD;
    if (p < 0) p += PH_MOD;
    return int'(p);
  endfunction

  // Window geometry of the specification: start offsets against B = s0 - 512 - cp_len,
  // every window B_OFF samples before its nominal place.
  function automatic win_ref_t make_win(input int kind, input int index);
    win_ref_t w;
    w.kind  = kind;
    w.index = index;
    if (kind == 0) w.o = ((index == 0) ? -1024 : -512) - B_OFF;
    else w.o = longint'(CP_LEN) + longint'(index - 1) * longint'(SYM) - B_OFF;
    w.start = wrap16(longint'(l_s0) - N - CP_LEN + w.o);
    w.cfo = l_cfo;
    w.inverse = l_inverse;
    w.list = list_no;
    return w;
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

  // Samples presented by clock c (strobe <= c - 1).
  function automatic int presented_by(input longint c);
    int count;
    count = 0;
    for (int k = strobe_cyc.size() - 1; k >= 0; k--) begin
      if (strobe_cyc[k] <= c - 1) begin
        count = n_since_reset - (strobe_cyc.size() - 1 - k);
        break;
      end
    end
    return count;
  endfunction

  // D of a window in clock c, and whether it is ready, too old, absent.
  function automatic int d_at(input win_ref_t w, input longint c);
    int wr;
    int d;
    wr = written_by(c) - 1;
    d  = wrap16(longint'(wr) - w.start);
    return d >= IDX_MOD / 2 ? d - IDX_MOD : d;
  endfunction

  function automatic bit present_at(input win_ref_t w, input longint c);
    int wc;
    wc = written_by(c);
    return (wc > RING ? RING : wc) >= d_at(w, c) + 1;
  endfunction

  function automatic bit sendable_at(input win_ref_t w, input longint c);
    int d;
    d = d_at(w, c);
    return written_by(c) > 0 && d >= N - 1 && d <= D_MAX && present_at(w, c);
  endfunction

  function automatic bit too_old_at(input win_ref_t w, input longint c);
    return written_by(c) == 0 || d_at(w, c) > D_MAX || !present_at(w, c);
  endfunction

  function automatic string wname(input win_ref_t w);
    return $sformatf("%s %0d (list %0d, start %0d)", w.kind == 0 ? "ref" : "pay", w.index, w.list,
                     w.start);
  endfunction

  // Advance the list past its pending window (sent or dropped) in clock c.
  function automatic void advance(input longint c);
    if (pending.kind == 0 && pending.index == 0) pending = make_win(0, 1);
    else if (pending.kind == 0) pending = make_win(1, 1);
    else if (l_count != 0 && pending.index >= l_count) list_active = 1'b0;
    else pending = make_win(1, pending.index + 1);
    if (!enable) list_active = 1'b0;
    if (!list_active) n_lists_ended++;
  endfunction

  function automatic bit same_win(input ff_win_t got, input win_ref_t w);
    return int'(got.start) == w.start && int'(got.phase) == phase_of(w.cfo, w.o) &&
        int'(got.cfo) == w.cfo && int'(got.meta.kind) == w.kind &&
        int'(got.meta.index) == wrap16(w.index) && got.meta.inverse == w.inverse;
  endfunction

  // ---------------------------------------------------------------- monitor
  always @(posedge clk) begin : monitor
    bit accept;
    if (!rst_n) begin
      cyc <= cyc + 1;
    end else begin
      if (loading && cyc > load_end) loading = 1'b0;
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
      check_pulse();
      check_win();
      check_drop();
      check_events();
      check_rot();
      check_ld();
      check_ring_read();
      check_liveness();
      check_ring_write();
      if (old_valid && cyc > old_until) old_valid = 1'b0;
      cyc <= cyc + 1;
    end
  end

  task automatic check_pulse();
    bit was_idle;
    if (!sym_start) return;
    if (trace)
      $display(
          "trace %0d: pulse enable %0d, list %0d loading %0d ld_ready %0d",
          cyc,
          enable,
          list_active,
          loading,
          ld_ready
      );
    was_idle = !list_active && !loading;
    n_pulses++;
    if (!enable) begin
      n_ignored++;
      return;
    end
    if (list_active || loading) begin
      exp_restart.push_back(cyc);
      n_restarts++;
      if (list_active) begin
        old_pending = pending;
        old_valid   = 1'b1;
        old_until   = cyc + SLACK;
      end
    end
    if (!cfo_valid) begin
      exp_nocfo.push_back(cyc);
      n_nocfo++;
    end
    list_no++;
    l_s0 = (presented_by(cyc - 1) - 1) % IDX_MOD;
    if (presented_by(cyc - 1) == 0) l_s0 = IDX_MOD - 1;
    l_cfo = cfo_valid ? int'(cfo) : 0;
    l_refs = ref_windows >= 2 ? 2 : int'(ref_windows);
    l_count = int'(sym_count);
    l_inverse = inverse;
    list_active = 1'b1;
    if (l_refs == 2) pending = make_win(0, 0);
    else if (l_refs == 1) pending = make_win(0, 1);
    else pending = make_win(1, 1);
    send_wait = 0;
    drop_wait = 0;
    // first-window latency: from IDLE with a free load port and a ready window
    first_pulse = (was_idle && !framer_busy && ld_ready && sendable_at(pending, cyc + 2)) ? cyc :
        -1;
  endtask

  task automatic check_win();
    int d;
    bit ok;
    if (!win.valid) begin
      if (first_pulse >= 0 && cyc == first_pulse + 3) begin
        fail($sformatf(
             "no win_o 3 clocks after the pulse in %0d (first window %s ready)",
             first_pulse,
             wname(
                 pending
             )
             ));
        first_pulse = -1;
      end
      return;
    end
    if (!ld_ready) fail("win_o while ld_ready_i is low");
    if (loading) fail("win_o while a window is still loading");
    if (loader_busy) fail("win_o while the loader is busy");
    if (old_valid && same_win(win, old_pending)) begin
      // a decision of the old list taken in the clock of the restart
      rot_q.push_back(old_pending);
      old_valid = 1'b0;
    end else if (!list_active) begin
      fail($sformatf(
           "win_o (start %0d, kind %0d, index %0d) with no window pending",
           win.start,
           win.meta.kind,
           win.meta.index
           ));
      return;
    end else begin
      if (!same_win(win, pending)) begin
        fail($sformatf(
             "win_o start %0d phase %0d cfo %0d kind %0d index %0d inv %0d, expected %s phase %0d cfo %0d inv %0d",
             win.start,
             win.phase,
             win.cfo,
             win.meta.kind,
             win.meta.index,
             win.meta.inverse,
             wname(
                 pending
             ),
             phase_of(
                 pending.cfo, pending.o
             ),
             pending.cfo,
             pending.inverse
             ));
      end
      ok = 1'b0;
      for (int back = 0; back <= SLACK; back++) begin
        // D in the latest clock the window was sendable: the D of the framer's decision
        if (!ok && sendable_at(pending, cyc - back)) begin
          d = d_at(pending, cyc - back);
          if (d > max_d_decided) max_d_decided = d;
        end
        ok |= sendable_at(pending, cyc - back);
      end
      if (!ok)
        fail($sformatf(
             "win_o for %s at D = %0d (present %0d): not ready or too old",
             wname(
                 pending
             ),
             d_at(
                 pending, cyc
             ),
             present_at(
                 pending, cyc
             )
             ));
      d = d_at(pending, cyc);
      if (trace) $display("trace %0d: win_o %s D %0d", cyc, wname(pending), d);
      if (d > max_d_sent) max_d_sent = d;
      rot_q.push_back(pending);
      if (pending.kind == 0) n_sent_ref[pending.index]++;
      n_sent[pending.kind]++;
      if (first_pulse >= 0) begin
        if (cyc != first_pulse + 3)
          fail($sformatf("win_o %0d clocks after the pulse, expected 3", cyc - first_pulse));
        else n_lat3++;
        first_read_pulse = first_pulse;
        first_pulse = -1;
      end
      advance(cyc);
    end
    win_cyc_q.push_back(cyc);
    loading   = 1'b1;
    load_end  = MAX_CLOCKS * 2;
    send_wait = 0;
    drop_wait = 0;
  endtask

  task automatic check_drop();
    bit ok;
    if (!drop_ev) return;
    n_drops++;
    if (old_valid) begin
      ok = 1'b0;
      for (int back = 0; back <= SLACK; back++) ok |= too_old_at(old_pending, cyc - back);
      if (ok) begin
        old_valid = 1'b0;
        return;
      end
    end
    if (!list_active) begin
      fail("drop_o with no window pending");
      return;
    end
    ok = 1'b0;
    for (int back = 0; back <= SLACK; back++) ok |= too_old_at(pending, cyc - back);
    if (!ok)
      fail($sformatf(
           "drop_o for %s at D = %0d, present %0d: not too old",
           wname(
               pending
           ),
           d_at(
               pending, cyc
           ),
           present_at(
               pending, cyc
           )
           ));
    if (trace) $display("trace %0d: drop %s D %0d", cyc, wname(pending), d_at(pending, cyc));
    if (!present_at(pending, cyc)) n_drop_absent++;
    else n_drop_old++;
    if (pending.kind == 0 && pending.index == 0 && present_at(pending, cyc)) n_drop_ref0_old++;
    advance(cyc);
    send_wait   = 0;
    drop_wait   = 0;
    first_pulse = -1;
  endtask

  task automatic check_events();
    if (restart_ev) begin
      if (exp_restart.size() == 0 || cyc - exp_restart[0] > SLACK)
        fail("restart_o with no restart in the clocks before");
      else void'(exp_restart.pop_front());
    end
    if (exp_restart.size() > 0 && cyc - exp_restart[0] > SLACK) begin
      fail($sformatf("no restart_o for the pulse in %0d", exp_restart[0]));
      void'(exp_restart.pop_front());
    end
    if (nocfo_ev) begin
      if (exp_nocfo.size() == 0 || cyc - exp_nocfo[0] > SLACK)
        fail("nocfo_o with no pulse without cfo_valid_i in the clocks before");
      else void'(exp_nocfo.pop_front());
    end
    if (exp_nocfo.size() > 0 && cyc - exp_nocfo[0] > SLACK) begin
      fail($sformatf("no nocfo_o for the pulse in %0d", exp_nocfo[0]));
      void'(exp_nocfo.pop_front());
    end
  endtask

  // Samples to the derotator: the window's samples in order with their phases.
  task automatic check_rot();
    win_ref_t w;
    int n;
    if (!rot.valid) return;
    if (rot_q.size() == 0) begin
      fail("rot_o valid with no window sent");
      return;
    end
    w = rot_q[0];
    n = (w.start + rot_m) % IDX_MOD;
    if (int'(rot.i) != hist_i[n] || int'(rot.q) != hist_q[n] || int'(rot.phase) != phase_of(
            w.cfo, w.o + rot_m
        ) || rot.first != (rot_m == 0) || rot.last != (rot_m == N - 1) ||
            int'(rot.meta.kind) != w.kind || int'(rot.meta.index) != wrap16(
            w.index
        ) || rot.meta.inverse != w.inverse)
      fail($sformatf(
           "rot_o sample %0d of %s: i %0d q %0d phase %0d first %0d last %0d, expected i %0d q %0d phase %0d",
           rot_m,
           wname(
               w
           ),
           rot.i,
           rot.q,
           rot.phase,
           rot.first,
           rot.last,
           hist_i[n],
           hist_q[n],
           phase_of(
               w.cfo, w.o + rot_m
           )
           ));
    rot_m++;
    if (rot_m == N) begin
      rot_m = 0;
      ld_q.push_back(rot_q.pop_front());
    end
  endtask

  // Derotated values: the rotator of "Bit-true arithmetic" on the expected samples.
  task automatic check_ld();
    win_ref_t w;
    int n;
    int yi;
    int yq;
    if (ld_last !== (ld.valid && ld.last)) fail("last_o differs from ld_o.valid && ld_o.last");
    if (!ld.valid) return;
    if (ld_q.size() == 0 && rot_q.size() > 0 && rot_m > 0) w = rot_q[0];
    else if (ld_q.size() > 0) w = ld_q[0];
    else begin
      fail("ld_o valid with no window sent");
      return;
    end
    n = (w.start + ld_m) % IDX_MOD;
    ffm_rotate(hist_i[n], hist_q[n], phase_of(w.cfo, w.o + ld_m), yi, yq);
    n_values++;
    if (int'(ld.i) != yi || int'(ld.q) != yq || ld.first != (ld_m == 0) ||
        ld.last != (ld_m == N - 1) || int'(ld.meta.kind) != w.kind ||
        int'(ld.meta.index) != wrap16(
            w.index
        ) || ld.meta.inverse != w.inverse)
      fail($sformatf(
           "ld_o value %0d of %s: %0d %0d first %0d last %0d, expected %0d %0d",
           ld_m,
           wname(
               w
           ),
           ld.i,
           ld.q,
           ld.first,
           ld.last,
           yi,
           yq
           ));
    ld_m++;
    if (ld_m == N) begin
      ld_m = 0;
      if (ld_q.size() > 0) void'(ld_q.pop_front());
      if (cyc - win_cyc_q[0] > max_load_clocks) max_load_clocks = int'(cyc - win_cyc_q[0]);
      if (cyc - win_cyc_q[0] > 560)
        fail($sformatf("last value %0d clocks after win_o (limit 560)", cyc - win_cyc_q[0]));
      void'(win_cyc_q.pop_front());
      load_end = cyc + 1;  // SETTLE
    end
  endtask

  // The first ring read of the first window: 5 clocks after the pulse, 6 after a write.
  task automatic check_ring_read();
    if (first_read_pulse < 0) return;
    if (ring_req.valid && !ring_req.write) begin
      if (cyc == first_read_pulse + 5) n_read5++;
      else if (cyc == first_read_pulse + 6 && written_by(cyc) != written_by(cyc - 1)) n_read6++;
      else fail($sformatf("first ring read %0d clocks after the pulse", cyc - first_read_pulse));
      first_read_pulse = -1;
    end else if (cyc > first_read_pulse + 6) begin
      fail("no ring read within 6 clocks of the pulse");
      first_read_pulse = -1;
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

  // A decision the framer could take must not wait more than LIVE clocks.
  task automatic check_liveness();
    if (!list_active || old_valid) begin
      send_wait = 0;
      drop_wait = 0;
      return;
    end
    if (sendable_at(pending, cyc) && ld_ready && !loading && !loader_busy) send_wait++;
    else send_wait = 0;
    // drops are decided in WAIT only: a load in progress (old list) completes first
    if (too_old_at(pending, cyc) && !loading) drop_wait++;
    else drop_wait = 0;
    if (send_wait > LIVE) begin
      fail($sformatf(
           "%s ready, not too old, port free: not sent for %0d clocks", wname(pending), send_wait));
      send_wait = -100000;
    end
    if (drop_wait > LIVE) begin
      fail($sformatf(
           "%s too old (D = %0d): not dropped for %0d clocks",
           wname(
               pending
           ),
           d_at(
               pending, cyc
           ),
           drop_wait
           ));
      drop_wait = -100000;
    end
  endtask

  // ---------------------------------------------------------------- engine stand-in
  always @(posedge clk) begin : engine
    if (!rst_n) begin
      ld_ready <= 1'b0;
      ready_pending = 1'b1;
      ready_at = cyc + 2;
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

  // Wait until the list has ended and every sent window has been loaded.
  task automatic wait_idle(input int max_samples);
    int target;
    target = n_since_reset + max_samples;
    while ((list_active || loading || rot_q.size() > 0) && n_since_reset < target) @(negedge clk);
    if (list_active || loading) fail("list not finished in time");
    repeat (4) @(negedge clk);
    if (framer_busy) fail("busy_o high with the list ended and no load in progress");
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
    list_active = 1'b0;
    loading = 1'b0;
    old_valid = 1'b0;
    rot_q = {};
    ld_q = {};
    rot_m = 0;
    ld_m = 0;
    win_cyc_q = {};
    exp_restart = {};
    exp_nocfo = {};
    first_pulse = -1;
    first_read_pulse = -1;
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
      phase_cycle = ffm_rng_range(1, PACE);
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
    $display("sym_count 0: payload windows so far %0d, lists ended %0d", n_sent[1], n_lists_ended);

    // 6. Restarts: a pulse while waiting for a real-time payload window, and while loading
    for (int k = 0; k < 12; k++) begin
      wait_cycle(1);
      pulse(1'b1, 1'b1, rand_cfo(), ffm_rng_range(0, 2), ffm_rng_range(2, 5), 1'b0);
      if (k % 2 == 0) begin
        // while WAIT (a payload window not yet ready)
        wait_samples(ffm_rng_range(10, SYM));
        wait_cycle(ffm_rng_range(2, 12));
      end else begin
        // in the middle of a load
        while (!loading) @(negedge clk);
        repeat (ffm_rng_range(20, 400)) @(negedge clk);
      end
      pulse(1'b1, 1'(ffm_rng_range(0, 1)), rand_cfo(), ffm_rng_range(0, 3), ffm_rng_range(1, 3),
            1'(ffm_rng_range(0, 1)));
      wait_idle(6 * SYM + 4000);
    end
    $display("restarts: %0d", n_restarts);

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
    $display("reference 0 dropped past the deadline %0d times", n_drop_ref0_old);
    if (n_sent_ref[1] < 10 || n_sent[1] < 50 || n_drop_old < 3 || n_restarts < 10 ||
        n_nocfo < 3 || n_lat3 < 10)
      fail("coverage of the directed cases not reached");
    // reference 0 is kept while 1536 + cp_len + b <= 2032 (specification, "Configuration")
    if (REF0_D <= D_MAX && n_sent_ref[0] < 10) fail("reference 0 sent fewer than 10 times");
    if (REF0_D > D_MAX && (n_sent_ref[0] != 0 || n_drop_ref0_old < 10))
      fail($sformatf(
           "cp_len + b = %0d > 496: reference 0 sent %0d times, dropped old %0d times (always dropped)",
           CP_LEN + B_OFF,
           n_sent_ref[0],
           n_drop_ref0_old
           ));
    if (REF0_D == D_MAX && max_d_decided != D_MAX)
      fail("reference 0 at cp_len + b = 496 never sent at D = 2032");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

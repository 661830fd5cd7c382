// Classes of the volley_sync top-level bench: acceptance predictor, sample and
// pin drivers, event scoreboard, readout host and the environment that the tests
// (tb_top_tests_pkg, tb_top_transient_pkg) run on. Expected values come from the C
// reference model over DPI-C and from the bench's own record of what it sent.

// Every delay below is a phase of 1 to 12499 ps inside the clock, never zero.
// verilator lint_off ZERODLY
package tb_top_pkg;
  import vs_pkg::*;
  import vsm_dpi_pkg::*;

  // ---------------------------------------------------------------- constants
  localparam int unsigned CLKS_PER_SAMPLE = VS_CFG_DEFAULT.clks_per_sample;
  localparam int unsigned RING_DEPTH = VS_CFG_DEFAULT.depth;
  localparam int unsigned HIST = 65536;  // bench records kept per index, modulo
  // The header of the specification, "Readout", byte map (format 0x02), written
  // here rather than taken from the design's package.
  localparam int unsigned HDR_BYTES = 33;
  localparam int unsigned HDR_FORMAT = 8'h02;

  // Frame cycles of the specification, "Interface", timing reference. The value
  // of an output in frame cycle c of a strobe sampled at edge T is seen at
  // edge T + 1 + c.
  localparam int unsigned CYC_CLIP = 0;
  localparam int unsigned CYC_SYM = 1;
  localparam int unsigned CYC_FREEZE = 5;
  localparam int unsigned CYC_RESULT = 18;
  localparam int unsigned CYC_DET = 36;
  localparam int unsigned CYC_CFO = 70;

  // The arm pulse comes three clocks after the clock in which arm_i rises when the
  // first synchronizer flop samples it cleanly (specification, "Interface": two
  // synchronizer flops and the registered edge detector); the bench's rises never
  // meet a sampling edge. With
  // the rise inside the clock after edge R, the pulse is the clock after edge
  // R + 3 and the outputs are cleared at its end: they keep their old value
  // through edge R + ARM_OLD_LAST and are cleared from edge R + ARM_NEW_FROM on.
  localparam int unsigned ARM_OLD_LAST = 4;
  localparam int unsigned ARM_NEW_FROM = 5;
  localparam int unsigned ARM_PULSE_SEEN = 4;  // the arm-pulse clock is seen at edge R + 4
  localparam int unsigned CLK_HALF_PS = 6250;  // half a clock period in ps
  localparam int unsigned ARM_KEEPOUT = 8;  // clocks between arm_i rising and any strobe
  localparam int unsigned ARM_HIGH_MIN = 4;  // arm_i high at least this long
  localparam int unsigned ARM_LOW_MIN = 4;  // and low this long before the next rise
  localparam int unsigned THRESH_SETUP = 2;  // thresh_i stable before arm_i rises (spec: 1)
  localparam int unsigned THRESH_HOLD = 8;  // and after (spec: 6)

  localparam int unsigned RO_WAIT = 64;  // clocks the host waits on ro_valid_o
  localparam int unsigned RO_CLEAR_WAIT = 8;  // clocks for ro_data_o, ro_last_o to return to 0
  localparam int unsigned SETTLE_WAIT = 200000;  // clocks any settle or freeze wait may take
  localparam int unsigned MAX_PRINTED_ERRORS = 40;

  localparam real SPACING_LSB = 65536.0;  // cfo_o LSB per subcarrier spacing
  localparam real SNR_DB = 30.0;
  localparam real FRAME_RMS = 300.0;  // rms of I and of Q at the ADC, LSB
  localparam real NOISE_RMS = FRAME_RMS / 31.6228;  // receiver noise alone at 30 dB
  localparam int unsigned N_PAYLOAD = 2;

  // Output changes scheduled at an edge.
  localparam int unsigned CH_DET_RISE = 32'h01;
  localparam int unsigned CH_DET_FALL = 32'h02;
  localparam int unsigned CH_CFO = 32'h04;
  localparam int unsigned CH_FREEZE = 32'h08;
  localparam int unsigned CH_SYM = 32'h10;
  localparam int unsigned CH_CLIP = 32'h20;
  localparam int unsigned CH_OVERRUN = 32'h40;

  // Full-scale samples {Q, I} on one rail each: I = 2047, I = -2048, Q = 2047, Q = -2048.
  localparam int CLIP_RAILS[4] = '{32'h005_7FF, 32'hFFD_800, 32'h7FF_007, 32'h800_FF7};

  typedef enum int {
    RO_FAST,
    RO_SLOW,
    RO_IRREGULAR
  } ro_mode_e;

  // Where a partial readout stops, for an arm to follow (the byte is byte n).
  typedef enum int {
    RO_HOLD_VALID,      // byte n on offer, ro_next_i low
    RO_HOLD_NEXT_RISE,  // ro_next_i just raised for byte n
    RO_HOLD_NEXT_HIGH,  // ro_next_i high, ro_valid_o fallen for byte n
    RO_HOLD_NEXT_FALL   // byte n taken, ro_next_i just dropped
  } ro_hold_e;

  typedef enum int {
    GAP_EXACT,   // every strobe 16 clocks after the previous accepted one
    GAP_RANDOM,  // some strobes later, at random
    GAP_EARLY    // also early strobes at 15 clocks, strobes at 17 and a 15-clock burst
  } gap_mode_e;

  typedef enum int {
    STOP_NONE,  // the whole stream
    STOP_FROZEN,  // a few samples after frozen_o is seen
    STOP_SYM,  // a few samples after the model's symbol-start sample
    STOP_FINE  // a few hundred samples into the fine search
  } stop_e;

  // ---------------------------------------------------------------- shared state
  // Written by the bench and by the bind checker vs_top_checker.
  int unsigned n_errors;
  string first_error = "";

  typedef struct {
    int              idx;       // model index of a frame that runs
    longint unsigned edge_num;  // edge at which its result must be seen (cycle 18)
  } exp_result_t;

  exp_result_t exp_results[$];  // in index order, as the results come
  longint unsigned n_results;  // results compared by the bind checker
  longint unsigned n_ran;  // samples the model reports as RAN
  longint unsigned n_ran_cancelled;  // RAN samples whose frames a reset or an arm cancelled

  // The arm pulse as the bind checker sees it inside the block, against the edge
  // the arm driver expects it at; the checker also watches the engine stay idle
  // from the clock after the pulse to the first sample of the new capture.
  longint unsigned arm_pulse_expected;
  longint unsigned n_arm_pulses;
  longint unsigned n_quiet_edges;  // edges checked idle after an arm pulse
  longint unsigned n_cancelled_in_flight;  // results an arm cancelled in flight

  function automatic void fail(string msg);
    if (n_errors == 0) first_error = msg;
    n_errors++;
    if (n_errors <= MAX_PRINTED_ERRORS) $display("[%0t] ERROR: %s", $time, msg);
    if (n_errors == MAX_PRINTED_ERRORS) $display("further errors are counted, not printed");
  endfunction

  // A failure after which the run cannot go on (watchdog, limit, broken setup).
  function automatic void abort(string msg);
    fail(msg);
    $display("TEST FAILED: %s", first_error);
    $fatal(1, "%s", msg);
  endfunction

  function automatic int sext12(int value);
    return (value & 32'h800) != 0 ? (value | 32'hFFFF_F000) : (value & 32'hFFF);
  endfunction

  function automatic int word_i(int word);
    return sext12(word & 32'hFFF);
  endfunction

  function automatic int word_q(int word);
    return sext12((word >> 12) & 32'hFFF);
  endfunction

  function automatic bit is_full_scale(int word);
    int i_val = word_i(word);
    int q_val = word_q(word);
    return i_val == -2048 || i_val == 2047 || q_val == -2048 || q_val == 2047;
  endfunction

  function automatic real spacings_of(int cfo);
    return real'(cfo) / SPACING_LSB;
  endfunction

  // Signed text with an explicit sign: spacings with four decimals, integers.
  function automatic string sp_text(real value);
    return $sformatf("%s%.4f", value < 0.0 ? string'("") : string'("+"), value);
  endfunction

  function automatic string int_text(int value);
    return $sformatf("%s%0d", value < 0 ? string'("") : string'("+"), value);
  endfunction

  function automatic real abs_real(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // ---------------------------------------------------------------- bench PRNG
  // splitmix64: the bench's own stimulus choices (phases, delays, gaps), fixed seed.
  class tb_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed;
    endfunction

    function longint unsigned next64();
      longint unsigned mix;
      state = state + 64'h9E37_79B9_7F4A_7C15;
      mix   = state;
      mix   = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      mix   = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
      return mix ^ (mix >> 31);
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + int'(next64() % longint'(high - low + 1));
    endfunction

    function bit chance(int unsigned one_in);
      return range(1, one_in) == 1;
    endfunction

    // A phase inside the clock in ps, never on the rising edge half a period after
    // the falling edge the callers start from.
    function int unsigned phase_ps();
      int unsigned phase = range(1, 12498);
      if (phase >= 6250) phase++;
      return phase;
    endfunction
  endclass

  // ---------------------------------------------------------------- stimulus
  // The truth of one mains switching transient of a stream (specification,
  // "Reference model", mains switching transients).
  typedef struct {
    int cls;  // VSM_TR_IMPULSE, VSM_TR_RINGING, VSM_TR_BURST
    int start;  // stream index of its first sample
    int len;
    real level_db;
    real tau;
    real freq;
  } tb_transient_t;

  function automatic string class_name(int cls);
    case (cls)
      VSM_TR_IMPULSE: return "impulse";
      VSM_TR_RINGING: return "ringing";
      VSM_TR_BURST: return "burst";
      VSM_TR_NONE: return "noise";
      default: return "?";
    endcase
  endfunction

  function automatic string transient_text(tb_transient_t tr);
    string text = $sformatf(
        "%s at %0d, %0d samples, %.1f dB", class_name(tr.cls), tr.start, tr.len, tr.level_db
    );
    if (tr.cls == VSM_TR_RINGING)
      text = {text, $sformatf(", tau %.1f, f %s cycles per sample", tr.tau, sp_text(tr.freq))};
    return text;
  endfunction

  // One generated stream and its truth, copied out of the model so that the model's
  // generator is free for the next stream.
  class tb_frame;
    string name;
    string kind;  // frame, noise, tone, short
    real cfo_set;
    real rms;
    int lead_in;
    int n_taps;

    int words[$];  // {Q, I} per sample
    tb_transient_t transients[$];  // in stream order
    int gap;  // frame after a transient: its last sample to the short section
    int truth_b;  // first sample after element C, stream index; -1 if none
    real truth_cfo;
    bit score_found;
    real score_b;
    real score_cfo;

    function void fetch(int length);
      words.delete();
      for (int k = 0; k < length; k++) words.push_back(vsm_gen_sample(k));
      truth_b   = vsm_gen_boundary();
      truth_cfo = vsm_gen_cfo();
      transients.delete();
      for (int k = 0;; k++) begin
        tb_transient_t tr;
        tr.cls = vsm_gen_transient_info(k, tr.start, tr.len, tr.level_db, tr.tau, tr.freq);
        if (tr.cls < 0) break;
        transients.push_back(tr);
      end
    endfunction
  endclass

  // ---------------------------------------------------------------- scoreboard
  // Expected output levels from the model's events, compared at every edge; the
  // bench's record of the capture; the readout invariants.
  class tb_event_sb;
    virtual tb_top_if vif;
    bit enabled;  // from the first reset on
    bit armed;  // an arm since the last reset

    int unsigned sched[longint unsigned];  // changes per edge
    int sched_cfo[longint unsigned];  // cfo_o value with a CH_CFO change
    longint unsigned settle_edge;  // every event of the samples sent so far is seen by then

    // expected levels and their values before the last arm
    bit exp_det, exp_cfo_valid, exp_frozen, exp_clip, exp_overrun;
    int exp_cfo;
    bit old_det, old_cfo_valid, old_frozen, old_clip, old_overrun, old_ro_valid;
    int old_cfo;
    bit arm_window;
    longint unsigned arm_rise_edge;
    bit moved[8];

    // readout monitor
    bit prev_ro_valid, prev_ro_last;
    logic [7:0] prev_ro_data;
    bit ro_done;
    longint unsigned ro_done_edge;
    bit ro_idle;  // from an arm to the next freeze: the readout outputs stay at 0

    // the capture since the last arm, as the bench sent it and the model reported it
    int book_word[HIST];
    int book_idx[HIST];
    int cap_n_ran;
    bit cap_clip, cap_overrun;
    int cap_n_timeout, cap_n_reject, cap_n_edge;
    int cap_n_rise;  // det_o rises the model predicts since the last arm
    int cap_det_rise_idx, cap_det_fall_idx, cap_cfo_idx, cap_freeze_idx, cap_sym_idx;
    int cap_n_ran_at_freeze;
    bit cap_clip_at_freeze, cap_overrun_at_freeze;
    int cap_boundary, cap_peak, cap_cfo;
    bit cap_cfo_seen;  // cfo_valid_o seen with the expected cfo_o
    int cap_cfo_seen_value;
    bit cap_frozen_seen;
    int cap_n_det_events;
    int cap_n_sym_seen;

    // totals over the run
    longint unsigned n_edges_checked;
    int n_overrun_seen;
    longint unsigned n_det_rises_seen;  // rising edges of det_o on the pin
    bit prev_det;

    function new(virtual tb_top_if vif);
      this.vif = vif;
      clear_capture();
    endfunction

    function void clear_capture();
      cap_n_ran = 0;
      cap_clip = 0;
      cap_overrun = 0;
      cap_n_timeout = 0;
      cap_n_reject = 0;
      cap_n_edge = 0;
      cap_n_rise = 0;
      cap_det_rise_idx = -1;
      cap_det_fall_idx = -1;
      cap_cfo_idx = -1;
      cap_freeze_idx = -1;
      cap_sym_idx = -1;
      cap_n_ran_at_freeze = 0;
      cap_clip_at_freeze = 0;
      cap_overrun_at_freeze = 0;
      cap_boundary = -1;
      cap_peak = -1;
      cap_cfo = 0;
      cap_cfo_seen = 0;
      cap_cfo_seen_value = 0;
      cap_frozen_seen = 0;
      cap_n_det_events = 0;
      cap_n_sym_seen = 0;
      for (int k = 0; k < HIST; k++) book_idx[k] = -1;
    endfunction

    function void schedule(longint unsigned at, int unsigned change, int cfo = 0);
      if (sched.exists(at)) sched[at] = sched[at] | change;
      else sched[at] = change;
      if ((change & CH_CFO) != 0) sched_cfo[at] = cfo;
      if (at > settle_edge) settle_edge = at;
    endfunction

    function void settle_at(longint unsigned at);
      if (at > settle_edge) settle_edge = at;
    endfunction

    // An accepted strobe, sampled at edge `at`, with the model's index and events.
    function void accepted(int idx, longint unsigned at, int word, int unsigned events);
      longint unsigned cycle0 = at + 1;
      bit full = is_full_scale(word);
      if (full != ((events & VSM_EV_CLIP) != 0))
        fail($sformatf(
             "model CLIP event of index %0d (%0d) disagrees with the sample 0x%06x",
             idx,
             (events & VSM_EV_CLIP) != 0,
             word
             ));
      if (!armed && events != 0 && events != VSM_EV_CLIP)
        fail($sformatf("model reports events 0x%03x for index %0d before any arm", events, idx));
      book_word[idx%HIST] = word;
      book_idx[idx%HIST]  = idx;
      settle_at(cycle0 + CYC_SYM + 1);
      if (full && armed) begin
        cap_clip = 1;
        schedule(cycle0 + CYC_CLIP, CH_CLIP);
      end
      if ((events & VSM_EV_SYM) != 0) begin
        cap_sym_idx = idx;
        schedule(cycle0 + CYC_SYM, CH_SYM);
      end
      if ((events & VSM_EV_RAN) != 0) begin
        exp_result_t expected;
        expected.idx = idx;
        expected.edge_num = cycle0 + CYC_RESULT;
        exp_results.push_back(expected);
        n_ran++;
        cap_n_ran++;
        // the decision on this result is made in cycle 35, seen in 36
        settle_at(cycle0 + CYC_DET + 1);
      end
      if ((events & VSM_EV_DET_RISE) != 0) begin
        cap_det_rise_idx = idx;
        cap_n_det_events++;
        cap_n_rise++;
        schedule(cycle0 + CYC_DET, CH_DET_RISE);
      end
      if ((events & VSM_EV_DET_FALL) != 0) begin
        cap_det_fall_idx = idx;
        cap_n_det_events++;
        schedule(cycle0 + CYC_DET, CH_DET_FALL);
      end
      if ((events & VSM_EV_TIMEOUT) != 0 && cap_n_timeout < 255) cap_n_timeout++;
      if ((events & VSM_EV_REJECT) != 0 && cap_n_reject < 255) cap_n_reject++;
      if ((events & VSM_EV_EDGE) != 0 && cap_n_edge < 255) cap_n_edge++;
      // a rejection of either kind ends the fine search: det_o falls with it
      if (((events & (VSM_EV_REJECT | VSM_EV_EDGE)) != 0) != ((events & VSM_EV_DET_FALL) != 0))
        fail($sformatf(
             "model events 0x%03x of index %0d: a rejection without det_o falling", events, idx));
      if ((events & VSM_EV_CFO) != 0) begin
        cap_cfo_idx = idx;
        cap_cfo = vsm_est_cfo();
        cap_boundary = vsm_est_boundary();
        cap_peak = vsm_est_peak();
        schedule(cycle0 + CYC_CFO, CH_CFO, cap_cfo);
      end
      if ((events & VSM_EV_FREEZE) != 0) begin
        cap_freeze_idx = idx;
        cap_n_ran_at_freeze = cap_n_ran;
        cap_clip_at_freeze = cap_clip;
        cap_overrun_at_freeze = cap_overrun;
        schedule(cycle0 + CYC_FREEZE, CH_FREEZE);
      end
    endfunction

    // An early strobe sampled at edge `at`: discarded, overrun_o set in the next clock.
    function void early(longint unsigned at);
      if (!armed) abort("bench: early strobe before any arm");
      cap_overrun = 1;
      schedule(at + 1, CH_OVERRUN);
    endfunction

    function int word_of(int idx);
      if (idx < 0 || book_idx[idx%HIST] != idx) begin
        fail($sformatf("bench has no record of index %0d", idx));
        return 0;
      end
      return book_word[idx%HIST];
    endfunction

    function void arm_begin(longint unsigned rise_edge);
      if (sched.size() != 0) fail("bench: arm while output events are still pending");
      start_capture(rise_edge);
    endfunction

    // An arm with work in flight, called in the clock after the arm-pulse clock,
    // once its edge rise_edge + ARM_PULSE_SEEN has been checked: every output
    // change and result of the old capture up to the arm-pulse clock was checked
    // as the model says; every later one is cancelled (specification,
    // "Interface", the arm edge). Returns the number of results cancelled.
    function void arm_abort_begin(longint unsigned rise_edge, output int n_dropped);
      longint unsigned pulse_edge = rise_edge + ARM_PULSE_SEEN;
      n_dropped = 0;
      foreach (sched[at])
      if (at <= pulse_edge) fail($sformatf("bench: output change at edge %0d left unchecked", at));
      foreach (exp_results[k]) begin
        if (exp_results[k].edge_num > pulse_edge) n_dropped++;
        else
          fail($sformatf(
               "no result for index %0d at edge %0d (frame cycle %0d), before the arm pulse",
               exp_results[k].idx,
               exp_results[k].edge_num,
               CYC_RESULT
               ));
      end
      exp_results.delete();
      n_ran_cancelled += n_dropped;
      n_cancelled_in_flight += n_dropped;
      settle_edge = rise_edge + ARM_NEW_FROM;
      start_capture(rise_edge);
    endfunction

    function void start_capture(longint unsigned rise_edge);
      sched.delete();
      sched_cfo.delete();
      old_det = exp_det;
      old_cfo_valid = exp_cfo_valid;
      old_frozen = exp_frozen;
      old_clip = exp_clip;
      old_overrun = exp_overrun;
      old_cfo = exp_cfo;
      old_ro_valid = vif.ro_valid_o;
      exp_det = 0;
      exp_cfo_valid = 0;
      exp_frozen = 0;
      exp_clip = 0;
      exp_overrun = 0;
      exp_cfo = 0;
      foreach (moved[k]) moved[k] = 0;
      arm_window = 1;
      arm_rise_edge = rise_edge;
      ro_done = 0;
      ro_idle = 1;
      armed = 1;
      clear_capture();
    endfunction

    // rst_n has fallen: everything in flight is cancelled.
    function void reset_begin();
      sched.delete();
      sched_cfo.delete();
      n_ran_cancelled += exp_results.size();
      exp_results.delete();
      exp_det = 0;
      exp_cfo_valid = 0;
      exp_frozen = 0;
      exp_clip = 0;
      exp_overrun = 0;
      exp_cfo = 0;
      arm_window = 0;
      ro_done = 0;
      ro_idle = 0;
      armed = 0;
      enabled = 1;
      clear_capture();
    endfunction

    function void readout_done(longint unsigned at);
      ro_done = 1;
      ro_done_edge = at;
    endfunction

    function void check_level(string name, int slot, int actual, int expected, int old,
                              longint unsigned at);
      if (!arm_window) begin
        if (actual != expected)
          fail($sformatf("%s = %0d at edge %0d, expected %0d", name, actual, at, expected));
        return;
      end
      if (at <= arm_rise_edge + ARM_OLD_LAST) begin
        if (actual != old)
          fail($sformatf(
               "%s = %0d at edge %0d, changed before the arm pulse can exist (rise after edge %0d)",
               name,
               actual,
               at,
               arm_rise_edge
               ));
        return;
      end
      if (actual == expected) moved[slot] = 1;
      else if (moved[slot] || actual != old)
        fail($sformatf("%s = %0d at edge %0d while the arm clears it", name, actual, at));
    endfunction

    // Called by the bench monitor at every rising edge, with the values the block
    // drove in the clock before it.
    function void on_edge(longint unsigned at);
      int unsigned change = 0;
      bit exp_sym = 0;
      if (!enabled) return;
      n_edges_checked++;
      if (!vif.rst_n) begin
        if (vif.det_o || vif.sym_start_o || vif.cfo_o != 0 || vif.cfo_valid_o || vif.frozen_o ||
            vif.clip_o || vif.overrun_o || vif.ro_data_o != 0 || vif.ro_valid_o || vif.ro_last_o)
          fail($sformatf("an output is not at its reset value in reset, edge %0d", at));
        prev_ro_valid = 0;
        prev_ro_last  = 0;
        prev_ro_data  = 0;
        prev_det      = 0;
        return;
      end
      if (sched.exists(at)) begin
        change = sched[at];
        sched.delete(at);
        if ((change & CH_CLIP) != 0) exp_clip = 1;
        if ((change & CH_OVERRUN) != 0) exp_overrun = 1;
        if ((change & CH_SYM) != 0) exp_sym = 1;
        if ((change & CH_FREEZE) != 0) begin
          exp_frozen = 1;
          ro_idle = 0;
        end
        if ((change & CH_DET_RISE) != 0) exp_det = 1;
        if ((change & CH_DET_FALL) != 0) exp_det = 0;
        if ((change & CH_CFO) != 0) begin
          exp_cfo_valid = 1;
          exp_cfo = sched_cfo[at];
          sched_cfo.delete(at);
        end
      end
      if (arm_window && at >= arm_rise_edge + ARM_NEW_FROM) begin
        // the arm pulse drops ro_valid_o in the next clock, like the other outputs
        if (vif.ro_valid_o) fail($sformatf("ro_valid_o still high after the arm, edge %0d", at));
        arm_window = 0;
      end
      check_level("det_o", 0, vif.det_o, exp_det, old_det, at);
      check_level("cfo_valid_o", 1, vif.cfo_valid_o, exp_cfo_valid, old_cfo_valid, at);
      check_level("frozen_o", 2, vif.frozen_o, exp_frozen, old_frozen, at);
      check_level("clip_o", 3, vif.clip_o, exp_clip, old_clip, at);
      check_level("overrun_o", 4, vif.overrun_o, exp_overrun, old_overrun, at);
      check_level("cfo_o", 5, int'(vif.cfo_o), exp_cfo, old_cfo, at);
      check_level("sym_start_o", 6, vif.sym_start_o, exp_sym, 0, at);
      if (vif.overrun_o) n_overrun_seen++;
      if (vif.det_o && !prev_det) n_det_rises_seen++;
      prev_det = vif.det_o;
      if (exp_sym && vif.sym_start_o) cap_n_sym_seen++;
      if ((change & CH_CFO) != 0 && vif.cfo_valid_o && int'(vif.cfo_o) == exp_cfo) begin
        cap_cfo_seen = 1;
        cap_cfo_seen_value = int'(vif.cfo_o);
      end
      if ((change & CH_FREEZE) != 0 && vif.frozen_o) cap_frozen_seen = 1;
      check_readout(at);
      // a result the checker has not seen one edge after its time never came
      while (exp_results.size() > 0 && exp_results[0].edge_num + 1 < at) begin
        fail($sformatf(
             "no result for index %0d at edge %0d (frame cycle %0d)",
             exp_results[0].idx,
             exp_results[0].edge_num,
             CYC_RESULT
             ));
        void'(exp_results.pop_front());
      end
    endfunction

    function void check_readout(longint unsigned at);
      if (vif.ro_valid_o && !vif.frozen_o)
        fail($sformatf("ro_valid_o high without frozen_o at edge %0d", at));
      if (prev_ro_valid && vif.ro_valid_o &&
          (vif.ro_data_o != prev_ro_data || vif.ro_last_o != prev_ro_last))
        fail($sformatf("ro_data_o or ro_last_o changed while ro_valid_o was high, edge %0d", at));
      if (!prev_ro_valid && vif.ro_valid_o &&
          (vif.ro_data_o != prev_ro_data || vif.ro_last_o != prev_ro_last))
        fail($sformatf("ro_valid_o rose in the clock ro_data_o or ro_last_o changed, edge %0d", at
             ));
      // the arm clears the readout outputs; nothing is offered before the next freeze
      if (ro_idle && !arm_window && !vif.frozen_o &&
          (vif.ro_valid_o || vif.ro_last_o || vif.ro_data_o != 0))
        fail($sformatf(
             "readout outputs not at 0 between the arm and the freeze (valid %0d last %0d data 0x%02x), edge %0d",
             vif.ro_valid_o,
             vif.ro_last_o,
             vif.ro_data_o,
             at
             ));
      if (ro_done && vif.ro_valid_o)
        fail($sformatf("ro_valid_o high after the last byte was taken, edge %0d", at));
      if (ro_done && at >= ro_done_edge + RO_CLEAR_WAIT && (vif.ro_data_o != 0 || vif.ro_last_o))
        fail($sformatf("ro_data_o or ro_last_o not back to 0 after the last byte, edge %0d", at));
      if (arm_window && vif.ro_last_o && !prev_ro_last)
        fail($sformatf("ro_last_o rose while an arm aborts the readout, edge %0d", at));
      prev_ro_valid = vif.ro_valid_o;
      prev_ro_last  = vif.ro_last_o;
      prev_ro_data  = vif.ro_data_o;
    endfunction
  endclass

  // ---------------------------------------------------------------- predictor
  // The acceptance rule of the specification: a strobe is accepted if it is the
  // first since reset or arm, or at least clks_per_sample clocks after the last
  // accepted one; an early strobe is discarded and does not move the reference.
  class tb_predictor;
    tb_event_sb sb;
    bit have_last;
    longint unsigned last_accept_edge;
    longint unsigned n_strobes, n_accepted, n_early;

    function new(tb_event_sb sb);
      this.sb = sb;
    endfunction

    function bit accepts(longint unsigned at);
      return !have_last || at - last_accept_edge >= CLKS_PER_SAMPLE;
    endfunction

    function int strobe(longint unsigned at, int word);
      int idx;
      n_strobes++;
      if (!accepts(at)) begin
        n_early++;
        vsm_est_overrun();
        sb.early(at);
        return -1;
      end
      have_last = 1;
      last_accept_edge = at;
      n_accepted++;
      idx = vsm_est_push(word_i(word), word_q(word));
      sb.accepted(idx, at, word, vsm_est_events(idx));
      return idx;
    endfunction

    function void restart();
      have_last = 0;
    endfunction
  endclass

  // ---------------------------------------------------------------- sample driver
  localparam int STROBE_CANCELLED = -2;

  // Drives smp_valid_i and the sample for one clock; the data are random junk
  // whenever smp_valid_i is low.
  class tb_sample_driver;
    virtual tb_top_if vif;
    tb_predictor pred;
    tb_rng rng;
    bit any_strobe;
    longint unsigned last_strobe_edge;
    longint unsigned n_other_gaps;  // strobes not 16 clocks after the previous one
    longint unsigned max_gap;
    longint unsigned earliest_edge;  // keep-out after an arm_i rise
    bit cancel;  // a strobe not yet driven is dropped (STROBE_CANCELLED)

    function new(virtual tb_top_if vif, tb_predictor pred, tb_rng rng);
      this.vif  = vif;
      this.pred = pred;
      this.rng  = rng;
    endfunction

    // The edge a strobe asked for at `at` really gets: not inside the keep-out
    // after an arm, not before or on the previous strobe, not in the past.
    function longint unsigned edge_for(longint unsigned at);
      if (at < earliest_edge) at = earliest_edge;
      if (any_strobe && at <= last_strobe_edge) at = last_strobe_edge + 1;
      if (at < vif.edge_num + 1) at = vif.edge_num + 1;
      return at;
    endfunction

    // A strobe sampled at edge `at`; idx is the model index, -1 for an early strobe,
    // STROBE_CANCELLED if `cancel` was set before it was driven.
    task strobe_at(longint unsigned at, int word, output int idx);
      int unsigned waited = 0;
      if (at < earliest_edge) at = earliest_edge;
      if (any_strobe && at <= last_strobe_edge) at = last_strobe_edge + 1;
      idx = STROBE_CANCELLED;
      if (cancel) return;
      while (vif.edge_num + 1 < at) begin
        @(negedge vif.clk);
        if (cancel) return;
        if (++waited > SETTLE_WAIT) abort("watchdog: sample driver waiting for its edge");
      end
      if (vif.edge_num + 1 != at)
        abort($sformatf("bench: strobe for edge %0d driven after edge %0d", at, vif.edge_num));
      vif.smp_valid_i = 1'b1;
      vif.smp_i_i = SAMPLE_W'(word);
      vif.smp_q_i = SAMPLE_W'(word >> SAMPLE_W);
      idx = pred.strobe(at, word);
      if (any_strobe && at - last_strobe_edge != CLKS_PER_SAMPLE) begin
        n_other_gaps++;
        if (at - last_strobe_edge > max_gap) max_gap = at - last_strobe_edge;
      end
      any_strobe = 1;
      last_strobe_edge = at;
      while (vif.edge_num < at) @(negedge vif.clk);
      vif.smp_valid_i = 1'b0;
      vif.smp_i_i = SAMPLE_W'(rng.next64());
      vif.smp_q_i = SAMPLE_W'(rng.next64());
    endtask

    // A sample `gap` clocks after the last accepted strobe (as soon as allowed
    // after a reset or an arm).
    task send(int word, int unsigned gap, output int idx);
      longint unsigned at = vif.edge_num + 1;
      if (pred.have_last && pred.last_accept_edge + gap > at) at = pred.last_accept_edge + gap;
      strobe_at(at, word, idx);
    endtask

    // A strobe with junk data `gap` clocks after the last accepted one.
    task send_junk(int unsigned gap, output int idx);
      longint unsigned at = vif.edge_num + 1;
      if (pred.have_last && pred.last_accept_edge + gap > at) at = pred.last_accept_edge + gap;
      strobe_at(at, int'(rng.next64() & 64'hFF_FFFF), idx);
    endtask
  endclass

  // ---------------------------------------------------------------- arm driver
  // arm_i is an asynchronous pin: it rises at a random phase, at least ARM_KEEPOUT
  // clocks away from any strobe on both sides, with thresh_i held around it.
  class tb_arm_driver;
    virtual tb_top_if vif;
    tb_event_sb sb;
    tb_predictor pred;
    tb_sample_driver smp;
    tb_rng rng;
    longint unsigned low_since;
    longint unsigned thresh_set_edge;
    longint unsigned arm_rise_edge;
    int n_arms;
    int n_pulse_strobes;  // strobes in the arm-pulse clock itself
    bit pulse_ro_next;

    function new(virtual tb_top_if vif, tb_event_sb sb, tb_predictor pred, tb_sample_driver smp,
                 tb_rng rng);
      this.vif  = vif;
      this.sb   = sb;
      this.pred = pred;
      this.smp  = smp;
      this.rng  = rng;
    endfunction

    task arm(int thresh);
      longint unsigned rise_edge;
      int unsigned waited = 0;
      @(negedge vif.clk);
      while (vif.arm_i) begin
        @(negedge vif.clk);
        if (++waited > SETTLE_WAIT) abort("watchdog: arm_i never fell");
      end
      if (vif.thresh_i != 8'(thresh)) begin
        vif.thresh_i = 8'(thresh);
        thresh_set_edge = vif.edge_num;
      end
      while (vif.edge_num < sb.settle_edge || (smp.any_strobe &&
             vif.edge_num < smp.last_strobe_edge + ARM_KEEPOUT) ||
             vif.edge_num < low_since + ARM_LOW_MIN ||
             vif.edge_num < thresh_set_edge + THRESH_SETUP) begin
        @(negedge vif.clk);
        if (++waited > SETTLE_WAIT) abort("watchdog: waiting for a quiet point to arm");
      end
      #(rng.phase_ps());
      vif.arm_i = 1'b1;
      rise_edge = vif.edge_num;
      arm_pulse_expected = rise_edge + ARM_PULSE_SEEN;
      vsm_est_arm(thresh);
      pred.restart();
      sb.arm_begin(rise_edge);
      smp.earliest_edge = rise_edge + ARM_KEEPOUT + 1;
      n_arms++;
      arm_rise_edge = rise_edge;
      release_later(rise_edge);
    endtask

    // thresh_i for the next arm, THRESH_SETUP clocks before arm_i rises.
    function void set_thresh(int thresh);
      if (vif.thresh_i != 8'(thresh)) begin
        vif.thresh_i = 8'(thresh);
        thresh_set_edge = vif.edge_num;
      end
    endfunction

    // thresh_i moves away once the block has latched it, arm_i falls later.
    task release_later(longint unsigned rise_edge);
      fork
        begin
          int unsigned high_clocks = rng.range(ARM_HIGH_MIN, 16);
          if (high_clocks <= THRESH_HOLD) high_clocks = THRESH_HOLD + 1;
          while (vif.edge_num < rise_edge + THRESH_HOLD) @(negedge vif.clk);
          // the block latched thresh_i with the arm pulse: move it away
          vif.thresh_i = 8'(rng.next64());
          thresh_set_edge = vif.edge_num;
          while (vif.edge_num < rise_edge + high_clocks) @(negedge vif.clk);
          #(rng.phase_ps());
          vif.arm_i = 1'b0;
          low_since = vif.edge_num + 1;
        end
      join_none
    endtask

    // An arm with work in flight: arm_i rises at a random phase inside the clock
    // after edge rise_edge, so the arm pulse is seen at edge rise_edge +
    // ARM_PULSE_SEEN. Strobes of the old capture may go on, from the caller's own
    // process, up to the clock before the arm-pulse clock (frame cycle 0 of the last
    // of them is then the arm-pulse clock). With pulse_strobe, this task drives the
    // strobe of pulse_word in the arm-pulse clock itself: the first sample of the new
    // capture, index 0 (specification, "Interface", the arm edge); else the first
    // strobe of the new capture comes first_gap clocks after the pulse or later.
    // The model and the scoreboard are re-armed in the clock after the arm-pulse
    // clock: everything up to that clock is still checked against the old capture.
    // Returns the number of results cancelled and the index of the pulse strobe (-1
    // without one); pulse_ro_next is ro_next_i in the arm-pulse clock.
    task arm_at(int thresh, longint unsigned rise_edge, bit pulse_strobe, int pulse_word,
                int unsigned first_gap, output int n_dropped, output int pulse_idx);
      int unsigned phase = rng.phase_ps();
      longint unsigned start_edge = phase < CLK_HALF_PS ? rise_edge : rise_edge - 1;
      longint unsigned pulse_edge = rise_edge + ARM_PULSE_SEEN;
      pulse_idx = -1;
      @(negedge vif.clk);
      if (vif.arm_i) abort("bench: arm planned while arm_i is still high");
      set_thresh(thresh);
      if (vif.edge_num > start_edge || rise_edge < low_since + ARM_LOW_MIN ||
          rise_edge < thresh_set_edge + THRESH_SETUP)
        abort($sformatf(
              "bench: arm_i cannot rise after edge %0d (now %0d, last strobe %0d)",
              rise_edge,
              vif.edge_num,
              smp.last_strobe_edge
              ));
      while (vif.edge_num < start_edge) @(negedge vif.clk);
      #(phase);
      vif.arm_i = 1'b1;
      if (vif.edge_num != rise_edge)
        abort($sformatf("bench: arm_i rose after edge %0d, planned %0d", vif.edge_num, rise_edge));
      arm_pulse_expected = pulse_edge;
      n_arms++;
      arm_rise_edge = rise_edge;
      release_later(rise_edge);
      while (vif.edge_num < pulse_edge - 1) @(negedge vif.clk);
      // inside the arm-pulse clock, after any strobe of the caller was driven or released
      #(1);
      pulse_ro_next = vif.ro_next_i;
      if (smp.any_strobe && smp.last_strobe_edge >= pulse_edge)
        abort($sformatf(
              "bench: a strobe of the old capture at edge %0d, in or after the arm-pulse clock",
              smp.last_strobe_edge
              ));
      if (pulse_strobe) begin
        vif.smp_valid_i = 1'b1;
        vif.smp_i_i = SAMPLE_W'(pulse_word);
        vif.smp_q_i = SAMPLE_W'(pulse_word >> SAMPLE_W);
      end
      @(negedge vif.clk);
      if (pulse_strobe) begin
        vif.smp_valid_i = 1'b0;
        vif.smp_i_i = SAMPLE_W'(rng.next64());
        vif.smp_q_i = SAMPLE_W'(rng.next64());
      end
      sb.arm_abort_begin(rise_edge, n_dropped);
      vsm_est_arm(thresh);
      pred.restart();
      if (pulse_strobe) begin
        // sampled at the edge that ends the arm-pulse clock: the new capture's first
        pulse_idx = pred.strobe(pulse_edge, pulse_word);
        if (pulse_idx != 0)
          fail($sformatf("model index %0d for the strobe in the arm-pulse clock", pulse_idx));
        smp.any_strobe = 1;
        smp.last_strobe_edge = pulse_edge;
        smp.earliest_edge = pulse_edge + 1;
        n_pulse_strobes++;
      end else smp.earliest_edge = pulse_edge + (first_gap > 0 ? first_gap : 1);
    endtask
  endclass

  // ---------------------------------------------------------------- readout host
  typedef struct {
    int format_id;
    bit clip;
    bit overrun;
    bit edge_rej;
    bit short_cap;
    int n_cap;
    int b_pos;
    int p_pos;
    int thc;
    int thf;
    int thr;
    int cfo;
    longint cmag;
    longint cr;
    longint fmag;
    int n_timeout;
    int n_reject;
    int n_edge;
    int check;
  } tb_header_t;

  // Four-phase handshake on ro_next_i (an asynchronous pin), polled on falling
  // edges; every byte against the model's stream and the bench's own record.
  class tb_readout_host;
    virtual tb_top_if vif;
    tb_event_sb sb;
    tb_rng rng;
    logic [7:0] bytes[$];
    bit complete;
    bit header_valid;
    tb_header_t header;
    int n_readouts;
    int n_stray_pulses;

    function new(virtual tb_top_if vif, tb_event_sb sb, tb_rng rng);
      this.vif = vif;
      this.sb  = sb;
      this.rng = rng;
    endfunction

    function int unsigned delay_of(ro_mode_e mode);
      case (mode)
        RO_FAST: return 0;
        RO_SLOW: return rng.range(3, 12);
        default: begin
          if (rng.chance(20)) return rng.range(20, 80);
          if (rng.chance(4)) return rng.range(2, 8);
          return rng.range(0, 1);
        end
      endcase
    endfunction

    task wait_valid(bit level, string what);
      int unsigned waited = 0;
      while (vif.ro_valid_o != level) begin
        @(negedge vif.clk);
        if (++waited > RO_WAIT) abort($sformatf("watchdog: readout host waiting for %s", what));
      end
    endtask

    task set_next(bit level, int unsigned delay);
      repeat (delay) @(negedge vif.clk);
      #(rng.phase_ps());
      vif.ro_next_i = level;
    endtask

    // A pulse on ro_next_i while no byte is on offer (before the freeze or after
    // the last byte): the block ignores it.
    task stray_pulse();
      int unsigned waited = 0;
      if (vif.ro_valid_o) abort("bench: stray ro_next_i pulse while a byte is on offer");
      set_next(1'b1, 0);
      set_next(1'b0, rng.range(4, 10));
      // until the block has seen it low again
      while (waited < 4) begin
        @(negedge vif.clk);
        waited++;
      end
      n_stray_pulses++;
    endtask

    // Read up to max_bytes bytes (0: all); complete is set when ro_last_o was taken.
    task read(ro_mode_e mode, int max_bytes = 0);
      int n_total = vsm_est_nbytes();
      int n_cap_book, first_idx;
      bytes.delete();
      complete = 0;
      header_valid = 0;
      n_readouts++;
      if (n_total <= 0) begin
        fail("readout: frozen_o is high but the model has no readout stream");
        return;
      end
      n_cap_book = sb.cap_n_ran_at_freeze < RING_DEPTH ? sb.cap_n_ran_at_freeze : RING_DEPTH;
      first_idx  = sb.cap_freeze_idx - n_cap_book + 1;
      if (n_total != HDR_BYTES + 3 * n_cap_book)
        fail($sformatf(
             "model stream length %0d, bench expects %0d", n_total, HDR_BYTES + 3 * n_cap_book));
      @(negedge vif.clk);
      for (int k = 0; k < n_total; k++) begin
        bit last;
        if (max_bytes > 0 && k >= max_bytes) return;
        wait_valid(1'b1, $sformatf("byte %0d", k));
        take_byte(k, n_total, first_idx, last);
        set_next(1'b1, delay_of(mode));
        wait_valid(1'b0, $sformatf("ro_valid_o to fall after byte %0d", k));
        if (last) begin
          complete = 1;
          sb.readout_done(vif.edge_num);
        end
        set_next(1'b0, delay_of(mode));
        if (last) break;
      end
      if (!complete) fail("readout ended without ro_last_o");
    endtask

    // The byte on offer against the model's stream and the bench's own record.
    function void take_byte(int k, int n_total, int first_idx, output bit last);
      logic [7:0] data = vif.ro_data_o;
      int expected = vsm_est_byte(k);
      last = vif.ro_last_o;
      if (data != 8'(expected))
        fail($sformatf("readout byte %0d = 0x%02x, model 0x%02x", k, data, expected));
      if (last != (k == n_total - 1))
        fail($sformatf("ro_last_o = %0d on byte %0d of %0d", last, k, n_total));
      if (k >= HDR_BYTES) begin
        int sample = (k - HDR_BYTES) / 3;
        int word = sb.word_of(first_idx + sample);
        int bench_byte = (word >> (8 * ((k - HDR_BYTES) % 3))) & 8'hFF;
        if (expected != bench_byte)
          fail($sformatf(
               "model byte %0d (sample index %0d) = 0x%02x, the bench sent 0x%02x",
               k,
               first_idx + sample,
               expected,
               bench_byte
               ));
      end
      bytes.push_back(data);
      if (k == HDR_BYTES - 1) decode_header();
    endfunction

    // Take bytes 0 .. n_bytes-1 as read() does and stop at byte n_bytes in the given
    // phase of its handshake, leaving ro_next_i as it is: an arm follows.
    task read_part(ro_mode_e mode, int n_bytes, ro_hold_e hold);
      int n_total = vsm_est_nbytes();
      int n_cap_book = sb.cap_n_ran_at_freeze < RING_DEPTH ? sb.cap_n_ran_at_freeze : RING_DEPTH;
      int first_idx = sb.cap_freeze_idx - n_cap_book + 1;
      bytes.delete();
      complete = 0;
      header_valid = 0;
      n_readouts++;
      if (n_total <= 0) begin
        fail("readout: frozen_o is high but the model has no readout stream");
        return;
      end
      if (n_bytes >= n_total - 1) abort("bench: a partial readout as long as the stream");
      @(negedge vif.clk);
      for (int k = 0; k <= n_bytes; k++) begin
        bit last;
        wait_valid(1'b1, $sformatf("byte %0d", k));
        if (k == n_bytes && hold == RO_HOLD_VALID) return;
        take_byte(k, n_total, first_idx, last);
        set_next(1'b1, delay_of(mode));
        if (k == n_bytes && hold == RO_HOLD_NEXT_RISE) return;
        wait_valid(1'b0, $sformatf("ro_valid_o to fall after byte %0d", k));
        if (k == n_bytes && hold == RO_HOLD_NEXT_HIGH) return;
        set_next(1'b0, delay_of(mode));
      end
    endtask

    function void decode_header();
      logic [7:0] check_xor = 0;
      header.format_id = bytes[0];
      header.clip = bytes[1][0];
      header.overrun = bytes[1][1];
      header.edge_rej = bytes[1][2];
      header.short_cap = bytes[1][3];
      header.n_cap = {bytes[3], bytes[2]};
      header.b_pos = {bytes[5], bytes[4]};
      header.p_pos = {bytes[7], bytes[6]};
      header.thc = 32'(signed'({bytes[9], bytes[8]}));
      header.thf = 32'(signed'({bytes[11], bytes[10]}));
      header.thr = 32'(signed'({bytes[13], bytes[12]}));
      header.cfo = 32'(signed'({bytes[16], bytes[15], bytes[14]}));
      header.cmag = {bytes[20], bytes[19], bytes[18], bytes[17]};
      header.cr = {bytes[24], bytes[23], bytes[22], bytes[21]};
      header.fmag = {bytes[28], bytes[27], bytes[26], bytes[25]};
      header.n_timeout = bytes[29];
      header.n_reject = bytes[30];
      header.n_edge = bytes[31];
      header.check = bytes[32];
      for (int k = 0; k < HDR_BYTES - 1; k++) check_xor ^= bytes[k];
      header_valid = 1;
      $display(
          "  header: format 0x%02x flags clip %0d overrun %0d edge %0d short %0d, n_cap %0d, b_pos %0d, p_pos %0d",
          header.format_id, header.clip, header.overrun, header.edge_rej, header.short_cap,
          header.n_cap, header.b_pos, header.p_pos);
      $display(
          "          thc %0d thf %0d thr %0d cfo %0d, cmag %0d cr %0d fmag %0d, time-outs %0d rejects %0d edges %0d, check 0x%02x",
          header.thc, header.thf, header.thr, header.cfo, header.cmag, header.cr, header.fmag,
          header.n_timeout, header.n_reject, header.n_edge, header.check);
      check_header(check_xor);
    endfunction

    // The header against the bench's own record of the capture (the model's bytes
    // are compared byte for byte as they arrive).
    function void check_header(logic [7:0] check_xor);
      int n_cap_book = sb.cap_n_ran_at_freeze < RING_DEPTH ? sb.cap_n_ran_at_freeze : RING_DEPTH;
      int first_idx = sb.cap_freeze_idx - n_cap_book + 1;
      if (header.format_id != HDR_FORMAT) fail($sformatf("header format 0x%02x", header.format_id));
      if (header.check != check_xor)
        fail($sformatf(
             "header check byte 0x%02x, XOR of bytes 0..%0d is 0x%02x",
             header.check,
             HDR_BYTES - 2,
             check_xor
             ));
      if (header.n_cap != n_cap_book)
        fail($sformatf("header N_CAP %0d, the bench counts %0d", header.n_cap, n_cap_book));
      if (header.short_cap != (header.n_cap < RING_DEPTH))
        fail("header short-capture flag disagrees with N_CAP");
      if (header.clip != sb.cap_clip_at_freeze)
        fail($sformatf(
             "header clip flag %0d, the bench sent full scale: %0d",
             header.clip,
             sb.cap_clip_at_freeze
             ));
      if (header.overrun != sb.cap_overrun_at_freeze)
        fail($sformatf(
             "header overrun flag %0d, the bench sent early strobes: %0d",
             header.overrun,
             sb.cap_overrun_at_freeze
             ));
      if (header.b_pos + first_idx != sb.cap_boundary)
        fail($sformatf("header boundary %0d, model %0d", header.b_pos + first_idx, sb.cap_boundary
             ));
      if (header.p_pos + first_idx != sb.cap_peak)
        fail($sformatf("header coarse peak %0d, model %0d", header.p_pos + first_idx, sb.cap_peak));
      if (header.cfo != sb.cap_cfo)
        fail($sformatf("header cfo %0d, model %0d", header.cfo, sb.cap_cfo));
      if (header.n_timeout != sb.cap_n_timeout)
        fail($sformatf(
             "header time-out count %0d, model events %0d", header.n_timeout, sb.cap_n_timeout));
      if (header.n_reject != sb.cap_n_reject)
        fail($sformatf(
             "header rejection count %0d, model events %0d", header.n_reject, sb.cap_n_reject));
      // the edge flag is sticky from the first edge rejection to the next arm; every
      // rejection comes before the estimate, so the counts at the freeze are final
      if (header.n_edge != sb.cap_n_edge)
        fail($sformatf(
             "header edge rejection count %0d, model events %0d", header.n_edge, sb.cap_n_edge));
      if (header.edge_rej != (sb.cap_n_edge > 0))
        fail($sformatf(
             "header edge-rejection flag %0d, model counted %0d edge rejections",
             header.edge_rej,
             sb.cap_n_edge
             ));
    endfunction
  endclass

  // ---------------------------------------------------------------- environment
  class tb_env;
    virtual tb_top_if vif;
    tb_rng rng;
    tb_event_sb sb;
    tb_predictor pred;
    tb_sample_driver smp;
    tb_arm_driver arm_drv;
    tb_readout_host host;
    string cases_dir;
    string case_names[$];
    bit streaming;
    int stream_idx0;  // model index of the first sample of the current stream

    function new(virtual tb_top_if vif, string cases_dir, longint unsigned seed);
      tb_rng smp_rng = new(seed ^ 64'h5A5A_0001);
      tb_rng arm_rng = new(seed ^ 64'h5A5A_0002);
      tb_rng host_rng = new(seed ^ 64'h5A5A_0003);
      this.vif = vif;
      this.cases_dir = cases_dir;
      rng = new(seed);
      sb = new(vif);
      pred = new(sb);
      smp = new(vif, pred, smp_rng);
      arm_drv = new(vif, sb, pred, smp, arm_rng);
      host = new(vif, sb, host_rng);
    endfunction

    // -------------------------------------------------------------- seed names
    // The names of a file in the seed-name folder, into case_names ('#' starts a
    // comment).
    function void read_names(string file);
      string path = {cases_dir, "/", file};
      string line;
      int fd = $fopen(path, "r");
      case_names.delete();
      if (fd == 0) abort($sformatf("cannot open the seed-name file %s", path));
      while ($fgets(
          line, fd
      ) > 0) begin
        string name = "";
        for (int k = 0; k < line.len(); k++) begin
          byte ch = line.getc(k);
          if (ch == "#") break;
          if (ch > " ") name = {name, string'(ch)};
        end
        if (name.len() > 0) case_names.push_back(name);
      end
      $fclose(fd);
      if (case_names.size() == 0) abort($sformatf("no seed names in %s", path));
    endfunction

    function string find_name(string prefix);
      foreach (case_names[k])
      if (case_names[k].len() >= prefix.len() && case_names[k].substr(
              0, prefix.len() - 1
          ) == prefix)
        return case_names[k];
      abort($sformatf("no seed name starting with %s", prefix));
      return "";
    endfunction

    // The offset written into a seed name: "...-plus-1p30..." is +1.30 spacings.
    function real cfo_of_name(string name);
      for (int k = 0; k + 5 < name.len(); k++) begin
        real sign = 0.0;
        int  pos;
        real value = 0.0;
        real scale = 0.1;
        if (name.substr(k, k + 4) == "plus-") begin
          sign = 1.0;
          pos  = k + 5;
        end else if (k + 6 < name.len() && name.substr(k, k + 5) == "minus-") begin
          sign = -1.0;
          pos  = k + 6;
        end else continue;
        while (pos < name.len() && name.getc(
            pos
        ) >= "0" && name.getc(
            pos
        ) <= "9") begin
          value = value * 10.0 + real'(name.getc(pos) - "0");
          pos++;
        end
        if (pos >= name.len() || name.getc(pos) != "p") break;
        pos++;
        while (pos < name.len() && name.getc(
            pos
        ) >= "0" && name.getc(
            pos
        ) <= "9") begin
          value = value + scale * real'(name.getc(pos) - "0");
          scale = scale / 10.0;
          pos++;
        end
        return sign * value;
      end
      abort($sformatf("seed name %s carries no offset (plus-XpYY or minus-XpYY)", name));
      return 0.0;
    endfunction

    function bit has_tag(string name, string tag);
      for (int k = 0; k + tag.len() <= name.len(); k++)
      if (name.substr(k, k + tag.len() - 1) == tag) return 1;
      return 0;
    endfunction

    // Derived choices of a seed name, so that a frame is the same in any order.
    function int lead_in_of(string name);
      return 300 + int'(vsm_seed({name, "/lead-in"}) % 1201);
    endfunction

    function int taps_of(string name);
      return 2 + int'(vsm_seed({name, "/taps"}) % 2);
    endfunction

    // -------------------------------------------------------------- generators
    function tb_frame gen_frame(string name, real cfo, real rms, int lead_in, int n_taps,
                                int thresh);
      tb_frame frame = new;
      int length;
      frame.name = name;
      frame.kind = "frame";
      frame.cfo_set = cfo;
      frame.rms = rms;
      frame.lead_in = lead_in;
      frame.n_taps = n_taps;
      length = vsm_gen_frame(vsm_seed(name), SNR_DB, cfo, rms, lead_in, N_PAYLOAD, n_taps);
      if (length <= 0) abort($sformatf("model generated no frame for %s", name));
      frame.fetch(length);
      frame.score_found = 1'(vsm_score(thresh, frame.score_b, frame.score_cfo));
      return frame;
    endfunction

    // The frame of the seed name starting with prefix, at the offset in that name.
    function tb_frame gen_named(string prefix, int lead_in, int n_taps, int thresh);
      string name = find_name(prefix);
      return gen_frame(name, cfo_of_name(name), FRAME_RMS, lead_in, n_taps, thresh);
    endfunction

    function tb_frame gen_named_short(string prefix, int lead_in, int tail);
      string name = find_name(prefix);
      return gen_short_only(name, cfo_of_name(name), FRAME_RMS, lead_in, tail);
    endfunction

    // A train of count transients of class cls on receiver noise of rms per
    // component, after lead_in samples of noise (cls VSM_TR_NONE: the same length of
    // plain noise).
    function tb_frame gen_transients(string name, int cls, int count, real rms, int lead_in);
      tb_frame frame = new;
      int length;
      frame.name = name;
      frame.kind = class_name(cls);
      frame.rms = rms;
      frame.lead_in = lead_in;
      length = vsm_gen_transients(vsm_seed(name), cls, count, rms, lead_in);
      if (length <= 0) abort($sformatf("model generated no transient train for %s", name));
      frame.fetch(length);
      if (frame.truth_b != -1)
        abort($sformatf(
              "model reports a boundary %0d for the transient train %s", frame.truth_b, name));
      if (cls != VSM_TR_NONE && frame.transients.size() != count)
        abort($sformatf(
              "model reports %0d transients in %s, %0d asked for",
              frame.transients.size(),
              name,
              count
              ));
      foreach (frame.transients[k])
      if (frame.transients[k].cls != cls)
        abort($sformatf("transient %0d of %s is of class %0d", k, name, frame.transients[k].cls));
      return frame;
    endfunction

    // A frame whose short section starts gap samples after the last sample of one
    // transient of class cls.
    function tb_frame gen_frame_after(string name, real cfo, real rms, int lead_in, int n_taps,
                                      int cls, int gap, int thresh);
      tb_frame frame = new;
      int length;
      frame.name = name;
      frame.kind = "frame";
      frame.cfo_set = cfo;
      frame.rms = rms;
      frame.lead_in = lead_in;
      frame.n_taps = n_taps;
      frame.gap = gap;
      length = vsm_gen_frame_after(vsm_seed(name), SNR_DB, cfo, rms, lead_in, N_PAYLOAD, n_taps,
                                   cls, gap);
      if (length <= 0) abort($sformatf("model generated no frame for %s", name));
      frame.fetch(length);
      if (frame.transients.size() != 1 || frame.transients[0].cls != cls)
        abort($sformatf(
              "model reports %0d transients before the frame %s, one of class %0d asked for",
              frame.transients.size(),
              name,
              cls
              ));
      frame.score_found = 1'(vsm_score(thresh, frame.score_b, frame.score_cfo));
      return frame;
    endfunction

    function tb_frame gen_noise(string name, real rms, int length);
      tb_frame frame = new;
      frame.name = name;
      frame.kind = "noise";
      frame.rms  = rms;
      if (vsm_gen_noise(vsm_seed(name), rms, length) != length)
        abort($sformatf("model generated no noise for %s", name));
      frame.fetch(length);
      return frame;
    endfunction

    function tb_frame gen_tone(string name, real cfo, real rms, int length);
      tb_frame frame = new;
      frame.name = name;
      frame.kind = "tone";
      frame.cfo_set = cfo;
      frame.rms = rms;
      if (vsm_gen_tone(cfo, rms, length) != length) abort("model generated no tone");
      frame.fetch(length);
      return frame;
    endfunction

    function tb_frame gen_short_only(string name, real cfo, real rms, int lead_in, int tail);
      tb_frame frame = new;
      int length;
      frame.name = name;
      frame.kind = "short";
      frame.cfo_set = cfo;
      frame.rms = rms;
      frame.lead_in = lead_in;
      length = vsm_gen_short_only(vsm_seed(name), SNR_DB, cfo, rms, lead_in, tail);
      if (length <= 0) abort($sformatf("model generated no short section for %s", name));
      frame.fetch(length);
      return frame;
    endfunction

    // -------------------------------------------------------------- pins
    task reset_dut(int unsigned low_clocks);
      int unsigned waited = 0;
      while (vif.arm_i) begin
        @(negedge vif.clk);
        if (++waited > SETTLE_WAIT) abort("watchdog: arm_i never fell before reset");
      end
      vif.ro_next_i = 1'b0;
      @(negedge vif.clk);
      #(rng.phase_ps());
      vif.rst_n = 1'b0;  // asserted asynchronously
      vsm_est_reset();
      pred.restart();
      sb.reset_begin();
      smp.any_strobe = 0;
      smp.earliest_edge = 0;
      repeat (low_clocks) @(negedge vif.clk);
      vif.rst_n = 1'b1;  // released between rising edges, as a reset controller does
      repeat (4) @(negedge vif.clk);
    endtask

    // Power-on: rst_n is low from time 0, so every flop leaves its random initial
    // state at the first edge; released between rising edges.
    task power_on_reset(int unsigned low_clocks);
      vsm_est_reset();
      pred.restart();
      sb.reset_begin();
      repeat (low_clocks) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      repeat (4) @(negedge vif.clk);
    endtask

    // Arm and return once the outputs of the last capture are cleared (the first
    // strobe is later anyway).
    task arm(int thresh);
      arm_drv.arm(thresh);
      while (vif.edge_num < arm_drv.arm_rise_edge + ARM_NEW_FROM) @(negedge vif.clk);
      stream_idx0 = 0;
      host.header_valid = 0;
      host.complete = 0;
    endtask

    // Arm with work in flight, arm_i rising in the clock after edge rise_edge; with
    // pulse_strobe, pulse_word is strobed in the arm-pulse clock as index 0.
    task arm_abort(int thresh, longint unsigned rise_edge, output int n_dropped,
                   input bit pulse_strobe = 0, input int pulse_word = 0,
                   input int unsigned first_gap = ARM_KEEPOUT + 1 - ARM_PULSE_SEEN);
      int pulse_idx;
      arm_drv.arm_at(thresh, rise_edge, pulse_strobe, pulse_word, first_gap, n_dropped, pulse_idx);
      stream_idx0 = 0;
      host.header_valid = 0;
      host.complete = 0;
    endtask

    task wait_settled();
      int unsigned waited = 0;
      @(negedge vif.clk);
      while (vif.edge_num <= sb.settle_edge + 1) begin
        @(negedge vif.clk);
        if (++waited > SETTLE_WAIT) abort("watchdog: waiting for the last events");
      end
    endtask

    // Wait for frozen_o; returns 0 if the stream ended and settled without it.
    task wait_frozen(output bit frozen);
      int unsigned waited = 0;
      frozen = 0;
      forever begin
        @(negedge vif.clk);
        if (vif.frozen_o) begin
          frozen = 1;
          return;
        end
        if (!streaming && vif.edge_num > sb.settle_edge + 1) return;
        if (++waited > 4 * SETTLE_WAIT) abort("watchdog: waiting for frozen_o");
      end
    endtask

    // -------------------------------------------------------------- streaming
    function int unsigned gap_of(gap_mode_e mode);
      if (mode == GAP_RANDOM && rng.chance(10)) return rng.range(17, 64);
      return CLKS_PER_SAMPLE;
    endfunction

    // Stream words[from .. to-1]; returns the number of samples sent.
    task stream(tb_frame frame, gap_mode_e mode, stop_e stop = STOP_NONE, int from = 0, int to = -1,
                int stop_extra = 3, output int n_sent);
      int idx;
      int countdown = -1;
      int last = to < 0 ? frame.words.size() : to;
      n_sent = 0;
      for (int k = from; k < last; k++) begin
        if (mode == GAP_EARLY && k > 0 && k % 97 == 0) begin
          // an early strobe 15 clocks after the last accepted one, then the sample
          smp.send_junk(CLKS_PER_SAMPLE - 1, idx);
          if (idx >= 0) fail("predictor accepted a strobe at 15 clocks");
        end
        if (mode == GAP_EARLY && k > 0 && k % 1500 == 0) begin
          // strobes every 15 clocks: every second one is accepted, 30 clocks apart
          for (int burst = 0; burst < 8 && k < last - 1; burst++) begin
            longint unsigned at = smp.edge_for(smp.last_strobe_edge + CLKS_PER_SAMPLE - 1);
            if (pred.accepts(at)) begin
              smp.strobe_at(at, frame.words[k], idx);
              if (idx < 0) fail("bench: a burst strobe predicted accepted was discarded");
              if (k == from) stream_idx0 = idx - from;
              k++;
              n_sent++;
            end else smp.strobe_at(at, int'(rng.next64() & 64'hFF_FFFF), idx);
          end
        end
        if (mode == GAP_EARLY && k % 89 == 0) smp.send(frame.words[k], CLKS_PER_SAMPLE + 1, idx);
        else smp.send(frame.words[k], gap_of(mode), idx);
        if (idx < 0) fail($sformatf("bench: sample %0d of %s was not accepted", k, frame.name));
        if (k == from) stream_idx0 = idx - from;
        n_sent++;
        if (countdown < 0) begin
          case (stop)
            STOP_FROZEN: if (vif.frozen_o) countdown = stop_extra;
            STOP_SYM: if (sb.cap_sym_idx >= 0) countdown = stop_extra;
            STOP_FINE:
            if (vsm_est_state() == int'(ST_FINE) && sb.cap_det_rise_idx >= 0 &&
                idx > sb.cap_det_rise_idx + 600)
              countdown = stop_extra;
            default: ;
          endcase
        end
        if (countdown == 0) break;
        if (countdown > 0) countdown--;
      end
    endtask

    // -------------------------------------------------------------- captures
    // Arm, stream the frame, read the whole capture out while the stream goes on.
    task capture(tb_frame frame, int thresh, gap_mode_e gaps, ro_mode_e ro_mode, bit read_out = 1,
                 stop_e stop = STOP_NONE);
      int n_sent;
      arm(thresh);
      streaming = 1;
      fork
        begin
          stream(frame, gaps, stop, 0, -1, 3, n_sent);
          streaming = 0;
        end
        begin
          bit frozen;
          if (read_out) begin
            host.stray_pulse();
            wait_frozen(frozen);
            if (frozen) begin
              host.read(ro_mode);
              if (host.complete) host.stray_pulse();
            end
          end
        end
      join
      wait_settled();
    endtask

    // Print one capture against the truth and the scorer; returns timing and
    // offset errors (timing -1 if no estimate).
    function void report(tb_frame frame, int idx0, string tag, output bit detected,
                         output int b_err, output real cfo_err);
      string line;
      detected = sb.cap_cfo_idx >= 0;
      b_err = 0;
      cfo_err = 0.0;
      line = $sformatf("%s %s: truth B %0d cfo %s sp", tag, frame.name, frame.truth_b,
                       sp_text(frame.truth_cfo));
      if (detected) begin
        int block_b = sb.cap_boundary - idx0;
        b_err = block_b - frame.truth_b;
        cfo_err = spacings_of(sb.cap_cfo_seen_value) - frame.truth_cfo;
        line = {
          line,
          $sformatf(
              " | block B %0d (%s) cfo_o %0d = %s sp (%s)",
              block_b,
              int_text(
                  b_err
              ),
              sb.cap_cfo_seen_value,
              sp_text(
                  spacings_of(sb.cap_cfo_seen_value)
              ),
              sp_text(
                  cfo_err
              )
          )
        };
        if (host.header_valid) begin
          int first_idx = sb.cap_freeze_idx - host.header.n_cap + 1;
          line = {line, $sformatf(", header B %0d", host.header.b_pos + first_idx - idx0)};
        end
      end else line = {line, " | block: no estimate"};
      if (frame.score_found)
        line = {
          line,
          $sformatf(" | scorer B %0d cfo %s sp", int'(frame.score_b), sp_text(frame.score_cfo))
        };
      else line = {line, " | scorer: none"};
      $display("%s", line);
    endfunction
  endclass

endpackage

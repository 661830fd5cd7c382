// The transient tests of the volley_sync top-level bench: trains of mains switching
// transients with no preamble (transients), and frames that follow one transient
// (after_transient), against the model at every clock as in every top-level test.

package tb_top_transient_pkg;
  import vs_pkg::*;
  import vsm_dpi_pkg::*;
  import tb_top_pkg::*;
  import tb_top_tests_pkg::*;

  // Rows of the transient table: the classes, ringing split at tau = 32 samples
  // (specification, "Verification", transient targets).
  typedef enum int {
    ROW_IMPULSE,
    ROW_RINGING_SHORT,
    ROW_RINGING_LONG,
    ROW_BURST,
    ROW_NOISE,
    ROW_LEAD_IN  // the noise before the first transient of a train
  } tr_row_e;

  localparam int unsigned N_ROWS = 6;

  typedef struct {
    int n_transients;
    longint unsigned n_samples;
    int n_rises;
    int n_rejects;
    int n_edges;
    int n_timeouts;
    int n_captures;
    int n_hit;  // transients with at least one det_o rise
    int n_searched;  // transients that began while the detector was searching
  } tr_count_t;

  class tb_transient_tests extends tb_tests;
    localparam int unsigned TRAIN_LEN = 100;  // transients per train
    localparam int unsigned TRAIN_LEAD_IN = 512;  // noise before the first transient
    // each transient class of a run has at least a third of the 2,000 transients
    // of the specification, so that the three classes together reach them
    localparam int unsigned CLASS_MIN = 667;
    localparam real RINGING_TAU_SPLIT = 32.0;
    localparam int unsigned MAX_LISTED = 60;
    // from the first short-section sample to the boundary: four short symbols and
    // three copies of element C (specification, "Detection", the preamble)
    localparam int unsigned PREAMBLE_TO_B = 4 * 64 + 3 * 512;

    tr_count_t rows[N_ROWS];
    longint unsigned class_samples[4];  // samples streamed per class, lead-ins included
    int class_rises[4];  // det_o rises per class over its whole streams
    int class_trains[4];
    int n_listed;

    function new(tb_env env);
      super.new(env);
    endfunction

    function string row_name(int row);
      case (row)
        ROW_IMPULSE: return "impulse";
        ROW_RINGING_SHORT: return "ringing, tau <= 32";
        ROW_RINGING_LONG: return "ringing, tau > 32";
        ROW_BURST: return "burst";
        ROW_NOISE: return "plain noise";
        default: return "lead-in noise";
      endcase
    endfunction

    function int row_of(tb_frame frame, int owner);
      if (frame.kind == "noise") return ROW_NOISE;
      if (owner < 0) return ROW_LEAD_IN;
      case (frame.transients[owner].cls)
        VSM_TR_IMPULSE: return ROW_IMPULSE;
        VSM_TR_RINGING:
        return frame.transients[owner].tau <= RINGING_TAU_SPLIT ? ROW_RINGING_SHORT :
            ROW_RINGING_LONG;
        default: return ROW_BURST;
      endcase
    endfunction

    function int class_of_name(string name);
      case (name)
        "impulse": return VSM_TR_IMPULSE;
        "ringing": return VSM_TR_RINGING;
        "burst": return VSM_TR_BURST;
        "noise": return VSM_TR_NONE;
        default:
        abort($sformatf("unknown transient class %s (impulse, ringing, burst, noise)", name));
      endcase
      return -1;
    endfunction

    function void list_event(tb_frame frame, int owner, string what);
      if (owner < 0 || n_listed >= MAX_LISTED) return;
      n_listed++;
      $display("  %s: %s transient %0d: %s", what, frame.name, owner, transient_text(
               frame.transients[owner]));
    endfunction

    // Stream one train at 16 clocks per sample from an arm at thresh_i = 128. Every
    // event the model gives is charged to the transient whose MAXSEARCH it came
    // from: the crossing's owner is the last transient started at the crossing. A
    // capture is left by a re-arm, and the train goes on.
    task run_train(tb_frame frame);
      int owner = -1;  // the last transient started at the current sample
      int cross_owner = -1;  // the transient of the current MAXSEARCH and fine search
      int prev_state = int'(ST_SEARCH);
      int cls = class_of_name(frame.kind);
      bit hit[int];
      env.arm(thresh_default);
      for (int k = 0; k < frame.words.size(); k++) begin
        int idx, events, state, row;
        while (owner + 1 < frame.transients.size() && frame.transients[owner+1].start <= k) begin
          owner++;
          // a reaction to the transient before may still run (up to p + 1799)
          if (prev_state == int'(ST_SEARCH)) rows[row_of(frame, owner)].n_searched++;
        end
        env.smp.send(frame.words[k], CLKS_PER_SAMPLE, idx);
        if (idx < 0) begin
          fail($sformatf("transients %s: sample %0d was not accepted", frame.name, k));
          continue;
        end
        events = vsm_est_events(idx);
        state  = vsm_est_state();
        if (prev_state == int'(ST_SEARCH) && state != int'(ST_SEARCH)) cross_owner = owner;
        row = row_of(frame, cross_owner);
        if ((events & VSM_EV_DET_RISE) != 0) begin
          rows[row].n_rises++;
          class_rises[cls]++;
          if (cross_owner >= 0 && !hit.exists(cross_owner)) begin
            hit[cross_owner] = 1;
            rows[row].n_hit++;
          end
          list_event(frame, cross_owner, "det_o rise");
        end
        if ((events & VSM_EV_REJECT) != 0) rows[row].n_rejects++;
        if ((events & VSM_EV_EDGE) != 0) rows[row].n_edges++;
        if ((events & VSM_EV_TIMEOUT) != 0) rows[row].n_timeouts++;
        if ((events & VSM_EV_CFO) != 0) begin
          rows[row].n_captures++;
          list_event(frame, cross_owner, "capture");
        end
        prev_state = state;
        if (state == int'(ST_FROZEN)) begin
          // the ring froze on a transient: every event is checked, then a re-arm
          env.wait_settled();
          if (!env.sb.cap_frozen_seen)
            fail($sformatf("transients %s: frozen_o not seen", frame.name));
          env.arm(thresh_default);
          prev_state = int'(ST_SEARCH);
        end
      end
      env.wait_settled();
      class_samples[cls] += frame.words.size();
      class_trains[cls]++;
      for (int j = 0; j < frame.transients.size(); j++) begin
        int row = row_of(frame, j);
        rows[row].n_transients++;
        rows[row].n_samples += frame.transients[j].len;
      end
      if (frame.kind == "noise") rows[ROW_NOISE].n_samples += frame.words.size();
      $display(
          "transients: %s train %s: %0d samples, %0d transients, det_o rises so far %0d (model), %0d (pin)",
          frame.kind, frame.name, frame.words.size(), frame.transients.size(), class_rises[cls],
          env.sb.n_det_rises_seen);
    endtask

    // ------------------------------------------------------------ transients
    // classes: a comma-separated list of impulse, ringing, burst, noise (burst needs
    // noise in the same run: its target is the plain-noise count).
    task test_transients(string classes);
      string wanted[$];
      string part = "";
      int total_rises = 0;
      int n_transients = 0;
      bit run_cls[4];
      for (int k = 0; k <= classes.len(); k++) begin
        if (k == classes.len() || classes.getc(k) == ",") begin
          if (part.len() > 0) wanted.push_back(part);
          part = "";
        end else part = {part, string'(classes.getc(k))};
      end
      if (wanted.size() == 0) abort("transients: no class given (+classes=impulse,ringing,...)");
      foreach (wanted[k]) run_cls[class_of_name(wanted[k])] = 1;
      if (run_cls[VSM_TR_BURST] && !run_cls[VSM_TR_NONE])
        abort("transients: bursts are measured against plain noise in the same run");
      env.read_names("top_transients.txt");
      foreach (wanted[w]) begin
        string prefix = train_prefix(wanted[w]);
        foreach (env.case_names[k]) begin
          string name = env.case_names[k];
          if (name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix)
            n_parts_planned++;
        end
      end
      $display("transients: classes %s, %0d trains of %0d, thresh_i %0d, noise rms %.2f LSB",
               classes, n_parts_planned, TRAIN_LEN, thresh_default, NOISE_RMS);
      foreach (wanted[w]) begin
        int cls = class_of_name(wanted[w]);
        string prefix = train_prefix(wanted[w]);
        foreach (env.case_names[k]) begin
          string   name = env.case_names[k];
          tb_frame frame;
          if (!(name.len() > prefix.len() && name.substr(0, prefix.len() - 1) == prefix)) continue;
          frame = env.gen_transients(name, cls, TRAIN_LEN, NOISE_RMS, TRAIN_LEAD_IN);
          run_train(frame);
          part_done(name);
        end
      end
      // the table; samples: inside the transients of the row (plain noise: the whole
      // stream); searched: transients that began while the detector was searching
      $display("transients: %s", table_line(
               "row", "transients", "searched", "samples", "hit", "rises", "fine-rej", "edge-rej",
               "time-outs", "captures"));
      for (int row = 0; row < N_ROWS; row++) begin
        bit shown = row == ROW_LEAD_IN ? rows[row].n_rises + rows[row].n_timeouts > 0 :
            (row == ROW_NOISE ? run_cls[VSM_TR_NONE] : rows[row].n_transients > 0);
        bit none = row == ROW_NOISE || row == ROW_LEAD_IN;
        if (!shown) continue;
        $display("transients: %s", table_line(
                 row_name(row), none ? "-" : $sformatf("%0d", rows[row].n_transients),
                 none ? "-" : $sformatf("%0d", rows[row].n_searched),
                 $sformatf("%0d", rows[row].n_samples), none ? "-" : $sformatf
                 ("%0d", rows[row].n_hit), $sformatf("%0d", rows[row].n_rises),
                 $sformatf("%0d", rows[row].n_rejects), $sformatf("%0d", rows[row].n_edges),
                 $sformatf("%0d", rows[row].n_timeouts), $sformatf("%0d", rows[row].n_captures)));
        total_rises += rows[row].n_rises;
      end
      for (int cls = 0; cls < 4; cls++)
        if (run_cls[cls])
          $display(
              "transients: %s streams: %0d trains, %0d samples, %0d det_o rises",
              class_name(
                  cls
              ),
              class_trains[cls],
              class_samples[cls],
              class_rises[cls]
          );
      $display("transients: det_o rises: %0d from the model's events, %0d seen on the pin",
               total_rises, env.sb.n_det_rises_seen);
      if (longint'(total_rises) != env.sb.n_det_rises_seen)
        fail("transients: det_o rises on the pin differ from the model's");
      // the targets
      for (int cls = 0; cls < 3; cls++) begin
        int n_cls = 0;
        if (!run_cls[cls]) continue;
        for (int row = 0; row < ROW_NOISE; row++)
        if (row_class(row) == cls) n_cls += rows[row].n_transients;
        n_transients += n_cls;
        if (n_cls < int'(CLASS_MIN))
          fail($sformatf(
               "transients: %0d %s transients, %0d needed", n_cls, class_name(cls), CLASS_MIN));
      end
      if (run_cls[VSM_TR_IMPULSE])
        report_target("impulse: no det_o rise", class_rises[VSM_TR_IMPULSE] == 0, $sformatf(
                      "%0d rises", class_rises[VSM_TR_IMPULSE]));
      if (run_cls[VSM_TR_RINGING]) begin
        report_target("ringing, tau <= 32: no det_o rise", rows[ROW_RINGING_SHORT].n_rises == 0,
                      $sformatf("%0d rises", rows[ROW_RINGING_SHORT].n_rises));
        $display("transients: ringing, tau > 32: %0d rises on %0d of %0d transients (printed only)",
                 rows[ROW_RINGING_LONG].n_rises, rows[ROW_RINGING_LONG].n_hit,
                 rows[ROW_RINGING_LONG].n_transients);
      end
      if (run_cls[VSM_TR_BURST]) begin
        if (class_samples[VSM_TR_NONE] < class_samples[VSM_TR_BURST])
          fail($sformatf(
               "transients: %0d samples of plain noise for %0d of bursts",
               class_samples[VSM_TR_NONE],
               class_samples[VSM_TR_BURST]
               ));
        report_target(
            "burst: no more det_o rises than plain noise",
            class_rises[VSM_TR_BURST] <= class_rises[VSM_TR_NONE], $sformatf(
            "%0d rises, plain noise %0d", class_rises[VSM_TR_BURST], class_rises[VSM_TR_NONE]));
      end
      $display("transients: %0d transients in this run", n_transients);
    endtask

    // Plain noise runs on the burst trains' names: with the same name and count the
    // model gives exactly the burst train's length (specification, "Reference model").
    function string train_prefix(string cls_name);
      return cls_name == "noise" ? "tr-burst-" : {"tr-", cls_name, "-"};
    endfunction

    function int row_class(int row);
      case (row)
        ROW_IMPULSE: return VSM_TR_IMPULSE;
        ROW_RINGING_SHORT, ROW_RINGING_LONG: return VSM_TR_RINGING;
        ROW_BURST: return VSM_TR_BURST;
        default: return VSM_TR_NONE;
      endcase
    endfunction

    function string table_line(string row, string transients, string searched, string samples,
                               string hit, string rises, string rejects, string edges,
                               string timeouts, string captures);
      return {
        pad_cell(row, -20),
        pad_cell(transients, 11),
        pad_cell(searched, 9),
        pad_cell(samples, 10),
        pad_cell(hit, 5),
        pad_cell(rises, 7),
        pad_cell(rejects, 9),
        pad_cell(edges, 9),
        pad_cell(timeouts, 10),
        pad_cell(captures, 9)
      };
    endfunction

    // A table cell: text padded to width, right-aligned (left-aligned if negative).
    function string pad_cell(string text, int width);
      string padded = text;
      int size = width < 0 ? -width : width;
      while (padded.len() < size) padded = width < 0 ? {padded, " "} : {" ", padded};
      return padded;
    endfunction

    function void report_target(string target, bit met, string figure);
      $display("transients: target %s: %s (%s)", target, met ? string'("met") : string'("MISSED"),
               figure);
      if (!met) fail($sformatf("transient target missed: %s (%s)", target, figure));
    endfunction

    // ------------------------------------------------------------ after_transient
    task test_after_transient();
      localparam int unsigned N_FRAMES = 200;
      localparam int unsigned TIMING_TOL = 8;
      localparam real CFO_TOL = 0.02;
      localparam int unsigned NEEDED = 190;  // 95 % of 200
      localparam int unsigned GAP_MIN = 64;
      localparam int unsigned GAP_MAX = 2000;
      string prefix;
      string misses [$];
      int n_ok = 0, n_detected = 0, n_score_ok = 0;
      int n_frames_cls[3], n_ok_cls[3];
      int n_extra_rises = 0;
      int n_edge_headers = 0;
      real sum_abs_b = 0.0, max_abs_cfo = 0.0;
      env.read_names("top_after_transient.txt");
      prefix = env.case_names[0];
      n_parts_planned = N_FRAMES;
      for (int n = 0; n < N_FRAMES; n++) begin
        string name = $sformatf("%s-%03d", prefix, n);
        int cls = int'(vsm_seed({name, "/class"}) % 3);
        int gap = int'(GAP_MIN) + int'(vsm_seed({name, "/gap"}) % (GAP_MAX - GAP_MIN + 1));
        real cfo = -3.5 + 7.0 * real'(vsm_seed({name, "/cfo"})) / 4294967296.0;
        tb_frame frame = env.gen_frame_after(
            name, cfo, FRAME_RMS, env.lead_in_of(name), env.taps_of(name), cls, gap, thresh_default
        );
        tb_transient_t tr = frame.transients[0];
        bit detected, ok;
        int b_err;
        real cfo_err;
        string reason = "";
        int short_start = frame.truth_b - int'(PREAMBLE_TO_B);
        // the transient's last sample is gap samples before the short section
        // (specification, "Reference model", mains switching transients)
        if (tr.start + tr.len - 1 != short_start - gap)
          fail($sformatf(
               "%s: the transient ends at %0d, the short section starts at %0d, gap %0d",
               name,
               tr.start + tr.len - 1,
               short_start,
               gap
               ));
        env.capture(frame, thresh_default, GAP_EXACT, RO_FAST, n == 0,
                    n == 0 ? STOP_NONE : STOP_SYM);
        // a capture after an edge rejection is read out: its header carries the edge
        // flag and count
        if (n != 0 && env.sb.cap_n_edge > 0 && env.vif.frozen_o) begin
          env.host.read(RO_FAST);
          if (env.host.complete && env.host.header.edge_rej) n_edge_headers++;
        end
        env.report(frame, env.stream_idx0, "after", detected, b_err, cfo_err);
        $display(
            "  after the %s, gap %0d (short section at %0d), rises %0d, time-outs %0d, fine rejections %0d, edge rejections %0d",
            transient_text(tr), gap, short_start, env.sb.cap_n_rise, env.sb.cap_n_timeout,
            env.sb.cap_n_reject, env.sb.cap_n_edge);
        if (detected && !env.sb.cap_cfo_seen) fail($sformatf("%s: cfo_valid_o not seen", name));
        if (env.sb.cap_n_rise > 1) n_extra_rises += env.sb.cap_n_rise - 1;
        n_frames_cls[cls]++;
        ok = 0;
        if (!detected) reason = "no estimate";
        else begin
          n_detected++;
          sum_abs_b += real'(b_err < 0 ? -b_err : b_err);
          if (abs_real(cfo_err) > max_abs_cfo) max_abs_cfo = abs_real(cfo_err);
          if (b_err > int'(TIMING_TOL) || b_err < -int'(TIMING_TOL))
            reason = $sformatf("timing %s samples", int_text(b_err));
          if (abs_real(cfo_err) > CFO_TOL)
            reason = {
              reason, reason.len() > 0 ? ", " : "", $sformatf("offset %s sp", sp_text(cfo_err))
            };
          ok = reason.len() == 0;
        end
        if (ok) begin
          n_ok++;
          n_ok_cls[cls]++;
        end else
          misses.push_back($sformatf(
                           "%s: %s; after the %s, gap %0d; truth B %0d cfo %s, estimate B %0d; rises %0d, time-outs %0d, fine rejections %0d, edge rejections %0d",
                           name,
                           reason,
                           transient_text(
                               tr
                           ),
                           gap,
                           frame.truth_b,
                           sp_text(
                               frame.truth_cfo
                           ),
                           detected ? frame.truth_b + b_err : -1,
                           env.sb.cap_n_rise,
                           env.sb.cap_n_timeout,
                           env.sb.cap_n_reject,
                           env.sb.cap_n_edge
                           ));
        if (frame.score_found) begin
          int score_b_err = int'(frame.score_b) - frame.truth_b;
          if (score_b_err <= int'(TIMING_TOL) && score_b_err >= -int'(TIMING_TOL) && abs_real(
                  frame.score_cfo - frame.truth_cfo
              ) <= CFO_TOL)
            n_score_ok++;
        end
        part_done(name);
      end
      $display(
          "after_transient: %0d frames, %0d with an estimate, %0d within %0d samples and %.2f sp (target %0d)",
          N_FRAMES, n_detected, n_ok, TIMING_TOL, CFO_TOL, NEEDED);
      for (int cls = 0; cls < 3; cls++)
        $display(
            "after_transient: after a%s %s: %0d of %0d within the tolerances",
            cls == VSM_TR_IMPULSE ? string'("n") : string'(""),
            class_name(
                cls
            ),
            n_ok_cls[cls],
            n_frames_cls[cls]
        );
      if (n_detected > 0)
        $display(
            "after_transient: mean |B err| %.2f samples, max |cfo err| %.5f sp",
            sum_abs_b / n_detected,
            max_abs_cfo
        );
      $display("after_transient: det_o rises beyond one per frame: %0d", n_extra_rises);
      $display("after_transient: scorer %0d within the tolerances", n_score_ok);
      $display("after_transient: %0d headers read with the edge-rejection flag", n_edge_headers);
      if (n_edge_headers == 0)
        fail("after_transient: no capture after an edge rejection was read out");
      $display("after_transient: misses (%0d):", misses.size());
      foreach (misses[k]) $display("  miss %s", misses[k]);
      if (n_ok < int'(NEEDED))
        fail($sformatf(
             "target missed: %0d of %0d frames after a transient within %0d samples and %.2f sp, %0d needed",
             n_ok,
             N_FRAMES,
             TIMING_TOL,
             CFO_TOL,
             NEEDED
             ));
    endtask
  endclass

endpackage

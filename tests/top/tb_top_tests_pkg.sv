// The tests of the volley_sync top-level bench: e2e, corners, stream, targets and
// arm, on the environment of tb_top_pkg. Expected values come from the C reference
// model over DPI-C and from the bench's own record of what it sent.

package tb_top_tests_pkg;
  import vs_pkg::*;
  import vsm_dpi_pkg::*;
  import tb_top_pkg::*;

  // ---------------------------------------------------------------- arm test plan
  // Where the arm test aborts a capture with work in flight.
  typedef enum int {
    AB_SEARCH,         // receiver noise before the preamble, frames running
    AB_MAXSEARCH,      // on the plateau of the coarse metric
    AB_MAX_DECISION,   // in cycle 35 .. 47 of the result that ends MAXSEARCH (from 37
                       // on, its restart of the sums is pending in the scheduler)
    AB_FINE_BEFORE,    // fine sums running, before the candidate window
    AB_FINE_INSIDE,    // inside the candidate window
    AB_FINE_DECISION,  // in cycle 35 of E, the clock of the window-end decision
    AB_ESTIMATE,       // between the result of E and cfo_valid_o (cycles 36 .. 69 of E)
    AB_POST,           // writing the samples after the estimate
    AB_POST_LAST       // after sample F - 1, before F is written
  } abort_point_e;

  // How the arm test ends a complete capture.
  typedef enum int {
    END_FROZEN,  // frozen, no byte taken, samples still paced
    END_PART,    // mid-readout, in a phase of the handshake
    END_FULL,    // after the whole readout
    END_NONE     // the last capture: read out, no arm
  } end_point_e;

  typedef struct {
    abort_point_e point;
    int cycle;  // frame cycle of the reference sample in the arm-pulse clock; -1: random
    bit pulse;  // the next capture's first strobe in the arm-pulse clock itself
  } abort_plan_t;

  // ---------------------------------------------------------------- tests
  class tb_tests;
    tb_env env;
    int thresh_default = 128;  // |P| > R / 2
    int n_parts_planned, n_parts_run;

    function new(tb_env env);
      this.env = env;
    endfunction

    function void part_done(string what);
      n_parts_run++;
      $display("-- done: %s (errors so far: %0d)", what, n_errors);
    endfunction

    // Both exact and intended: the capture produced an estimate and a frozen ring.
    function void expect_capture(string what, bit need_readout);
      if (env.sb.cap_cfo_idx < 0) fail($sformatf("%s: no estimate (cfo_valid_o)", what));
      else if (!env.sb.cap_cfo_seen) fail($sformatf("%s: cfo_valid_o not seen", what));
      if (env.sb.cap_freeze_idx < 0) fail($sformatf("%s: no freeze", what));
      else if (!env.sb.cap_frozen_seen) fail($sformatf("%s: frozen_o not seen", what));
      if (need_readout && !env.host.complete) fail($sformatf("%s: readout incomplete", what));
    endfunction

    function void expect_accuracy(tb_frame frame, string what);
      bit  detected;
      int  b_err;
      real cfo_err;
      env.report(frame, env.stream_idx0, what, detected, b_err, cfo_err);
      if (!detected) return;
      if (b_err > 8 || b_err < -8)
        fail($sformatf("%s %s: boundary %s samples from truth", what, frame.name, int_text(b_err)));
      if (abs_real(cfo_err) > 0.02)
        fail($sformatf("%s %s: offset %s spacings from truth", what, frame.name, sp_text(cfo_err)));
    endfunction

    // ------------------------------------------------------------ e2e
    task test_e2e();
      string names[$];
      env.read_names("top_e2e.txt");
      names = env.case_names;
      if (names.size() < 10) abort("e2e needs at least ten seed names");
      n_parts_planned = names.size();
      foreach (names[k]) begin
        string name = names[k];
        int thresh = 112 + 8 * int'(vsm_seed({name, "/thresh"}) % 5);
        real cfo = env.cfo_of_name(name);
        gap_mode_e gaps = env.has_tag(name, "-gaps") ? GAP_RANDOM : GAP_EXACT;
        ro_mode_e mode = ro_mode_e'(k % 3);
        tb_frame frame = env.gen_frame(
            name, cfo, FRAME_RMS, env.lead_in_of(name), env.taps_of(name), thresh
        );
        $display("e2e %s: offset %s sp, lead-in %0d, %0d taps, thresh %0d, %s, readout %s", name,
                 sp_text(cfo), frame.lead_in, frame.n_taps, thresh, gaps.name(), mode.name());
        env.capture(frame, thresh, gaps, mode);
        expect_capture({"e2e ", name}, 1);
        expect_accuracy(frame, "e2e");
        part_done(name);
      end
    endtask

    // ------------------------------------------------------------ corners
    task corner_frame(string name, gap_mode_e gaps, ro_mode_e mode, real rms = FRAME_RMS,
                      bit accuracy = 1);
      tb_frame frame = env.gen_frame(
          name, env.cfo_of_name(name), rms, env.lead_in_of(name), env.taps_of(name), thresh_default
      );
      env.capture(frame, thresh_default, gaps, mode);
      expect_capture(name, 1);
      if (accuracy) expect_accuracy(frame, "corner");
      else begin
        bit  detected;
        int  b_err;
        real cfo_err;
        env.report(frame, env.stream_idx0, "corner", detected, b_err, cfo_err);
      end
    endtask

    task test_corners();
      int n_sent;
      tb_frame frame, second, tone, noise;
      env.read_names("top_corners.txt");
      n_parts_planned = 11;  // the part_done calls below

      // An offset near half a spacing: the raw fine angle wraps, the coarse
      // rotation must resolve it.
      corner_frame(env.find_name("corner-half-plus-0p49"), GAP_EXACT, RO_FAST);
      corner_frame(env.find_name("corner-half-minus-0p49"), GAP_EXACT, RO_FAST);
      corner_frame(env.find_name("corner-half-plus-0p50"), GAP_RANDOM, RO_FAST);
      part_done("offset near half a spacing");

      // The coarse angle near +-pi: 64 f close to half a cycle.
      corner_frame(env.find_name("corner-wrap-plus-3p90"), GAP_EXACT, RO_FAST);
      corner_frame(env.find_name("corner-wrap-minus-3p90"), GAP_EXACT, RO_FAST);
      part_done("coarse angle near +-pi");

      // Strobes at 15 clocks (discarded, overrun_o) and at 17 during the capture.
      corner_frame(env.find_name("corner-early-strobes"), GAP_EARLY, RO_IRREGULAR);
      if (env.pred.n_early == 0) fail("early-strobe corner sent no early strobe");
      if (!env.host.header.overrun) fail("early-strobe corner: header overrun flag not set");
      part_done("strobes at 15 and 17 clocks");

      // A full-scale frame: clip_o and the header flag; the samples are still used.
      corner_frame(env.find_name("corner-full-scale"), GAP_EXACT, RO_FAST, 1400.0, 0);
      if (!env.host.header.clip) fail("full-scale corner: header clip flag not set");
      part_done("full-scale frame");

      // clip_o on each rail alone, in cycle 0 of the sample: I = 2047, I = -2048,
      // Q = 2047, Q = -2048 (the other component small).
      foreach (CLIP_RAILS[rail]) begin
        frame = new;
        frame.name = $sformatf("clip-rail-%0d", rail);
        frame.kind = "rail";
        for (int k = 0; k < 40; k++) begin
          frame.words.push_back(k == 20 ? CLIP_RAILS[rail] : 32'h003_005);
        end
        env.arm(thresh_default);
        env.streaming = 1;
        env.stream(frame, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
        env.streaming = 0;
        env.wait_settled();
        if (!env.sb.cap_clip || !env.vif.clip_o)
          fail($sformatf(
               "rail %0d: full-scale sample 0x%06x did not set clip_o", rail, CLIP_RAILS[rail]));
      end
      part_done("full scale on each rail");

      // A frame arriving during readout: not detected, the readout intact.
      frame  = env.gen_named("corner-readout-first", 600, 2, thresh_default);
      second = env.gen_named("corner-readout-second", 300, 3, thresh_default);
      env.arm(thresh_default);
      env.streaming = 1;
      env.stream(frame, GAP_EXACT, STOP_FROZEN, 0, -1, 2, n_sent);
      begin
        longint unsigned ran_before = n_ran;
        int det_before = env.sb.cap_n_det_events;
        fork
          begin
            env.stream(second, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
            env.streaming = 0;
          end
          env.host.read(RO_SLOW);
        join
        env.wait_settled();
        if (n_ran != ran_before) fail("a frame ran while the ring was frozen");
        if (env.sb.cap_n_det_events != det_before) fail("a detection event while frozen");
        expect_capture("frame during readout", 1);
      end
      part_done("frame arriving during readout");

      // Arm mid-readout: ro_valid_o falls without ro_last_o; the next capture works.
      frame = env.gen_named("corner-arm-mid-readout", 500, 2, thresh_default);
      env.arm(thresh_default);
      env.streaming = 1;
      env.stream(frame, GAP_EXACT, STOP_FROZEN, 0, -1, 2, n_sent);
      env.streaming = 0;
      env.host.read(RO_FAST, 100);
      if (env.host.bytes.size() != 100) fail("arm mid-readout: the host read too few bytes");
      corner_frame(env.find_name("corner-after-arm"), GAP_EXACT, RO_FAST);
      part_done("arm mid-readout");

      // A search time-out: a tone holds the compare; the count shows in the header
      // of the frame that follows.
      tone = env.gen_tone("tone", env.cfo_of_name(env.find_name("corner-timeout-tone")), FRAME_RMS,
                          1000);
      noise = env.gen_noise(env.find_name("corner-timeout-noise"), NOISE_RMS, 2500);
      frame = env.gen_named("corner-timeout-frame", 600, 2, thresh_default);
      env.arm(thresh_default);
      env.streaming = 1;
      env.stream(tone, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
      env.stream(noise, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
      fork
        begin
          env.stream(frame, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
          env.streaming = 0;
        end
        begin
          bit frozen;
          env.wait_frozen(frozen);
          if (frozen) env.host.read(RO_FAST);
        end
      join
      env.wait_settled();
      expect_capture("search time-out", 1);
      expect_accuracy(frame, "corner");
      if (env.sb.cap_n_timeout < 1) fail("time-out corner: the model counted no search time-out");
      if (env.host.header.n_timeout < 1) fail("time-out corner: header shows no time-out");
      part_done("search time-out");

      // A fine rejection: the short section alone, then a real frame.
      frame  = env.gen_named_short("corner-reject-short", 500, 2500);
      second = env.gen_named("corner-reject-frame", 600, 2, thresh_default);
      env.arm(thresh_default);
      env.streaming = 1;
      env.stream(frame, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
      fork
        begin
          env.stream(second, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
          env.streaming = 0;
        end
        begin
          bit frozen;
          env.wait_frozen(frozen);
          if (frozen) env.host.read(RO_FAST);
        end
      join
      env.wait_settled();
      expect_capture("fine rejection", 1);
      expect_accuracy(second, "corner");
      // the short section's fine window holds no element C: one rejection, of the
      // kind the model gives (a failed compare or a maximum on the window edge); the
      // header counts are compared with the model's in the readout
      $display("rejection corner: %0d fine rejections, %0d edge rejections", env.sb.cap_n_reject,
               env.sb.cap_n_edge);
      if (env.sb.cap_n_reject + env.sb.cap_n_edge != 1)
        fail($sformatf(
             "rejection corner: %0d fine and %0d edge rejections, expected one",
             env.sb.cap_n_reject,
             env.sb.cap_n_edge
             ));
      if (env.host.header.n_reject + env.host.header.n_edge != 1)
        fail("rejection corner: the header does not count one rejection");
      part_done("fine rejection");

      // All-zero input for a long time never triggers.
      frame = new;
      frame.name = "all-zero";
      frame.kind = "zero";
      for (int k = 0; k < 20000; k++) frame.words.push_back(0);
      env.arm(thresh_default);
      env.streaming = 1;
      env.stream(frame, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
      env.streaming = 0;
      env.wait_settled();
      if (env.sb.cap_n_det_events != 0 || env.sb.cap_n_timeout != 0)
        fail("all-zero input triggered the detector");
      if (vsm_est_state() != int'(ST_SEARCH)) fail("all-zero input left SEARCH");
      part_done("all-zero input");

      // Reset in operation: rst_n low mid-capture, then a normal capture.
      frame = env.gen_named("corner-reset-mid-capture", 400, 2, thresh_default);
      env.arm(thresh_default);
      env.streaming = 1;
      env.stream(frame, GAP_EXACT, STOP_FINE, 0, -1, 3, n_sent);
      env.streaming = 0;
      if (vsm_est_state() != int'(ST_FINE)) fail("reset corner: the capture did not reach FINE");
      repeat (env.rng.range(2, 30)) @(negedge env.vif.clk);
      env.reset_dut(env.rng.range(3, 12));
      // a few samples before the arm: counted, nothing runs
      noise = env.gen_noise(env.find_name("corner-idle-after-reset"), NOISE_RMS, 40);
      env.stream(noise, GAP_EXACT, STOP_NONE, 0, -1, 3, n_sent);
      env.wait_settled();
      corner_frame(env.find_name("corner-after-reset"), GAP_EXACT, RO_FAST);
      part_done("reset in operation");
    endtask

    // ------------------------------------------------------------ stream
    task test_stream();
      localparam int unsigned N_TOTAL = 1_000_000;
      localparam int unsigned NOISE_CHUNK = 50_000;
      string names[$];
      string frame_names[$];
      string noise_base;
      tb_frame segment;
      tb_frame last_frame;
      int last_frame_idx0 = 0;
      int n_sent_total = 0;
      int n_frames_sent = 0;
      int n_freezes = 0;
      int n_rearms = 0;
      int chunk = 0;
      int spacing;
      bit readout_started = 0;
      bit readout_running = 0;
      bit first_readout_complete = 0;
      bit detected;
      int b_err;
      real cfo_err;
      env.read_names("top_stream.txt");
      names = env.case_names;
      foreach (names[k])
        if (names[k].len() > 13 && names[k].substr(0, 12) == "stream-frame-")
          frame_names.push_back(names[k]);
      noise_base = env.find_name("stream-noise");
      if (frame_names.size() == 0) abort("stream: no frame names");
      n_parts_planned = 1;
      spacing = N_TOTAL / (frame_names.size() + 1);
      env.arm(thresh_default);
      env.streaming = 1;
      while (n_sent_total < N_TOTAL) begin
        bit is_frame = n_frames_sent < frame_names.size() &&
            n_sent_total >= spacing * (n_frames_sent + 1);
        if (is_frame) begin
          string name = frame_names[n_frames_sent];
          segment = env.gen_frame(
              name,
              env.cfo_of_name(
                  name
              ),
              FRAME_RMS,
              env.lead_in_of(
                  name
              ),
              env.taps_of(
                  name
              ),
              thresh_default
          );
          last_frame = segment;
          n_frames_sent++;
          $display("stream: frame %s from sample %0d, offset %s sp", name, n_sent_total, sp_text(
                   segment.cfo_set));
        end else begin
          int length = N_TOTAL - n_sent_total;
          if (length > NOISE_CHUNK) length = NOISE_CHUNK;
          segment = env.gen_noise($sformatf("%s-%0d", noise_base, chunk), NOISE_RMS, length);
          chunk++;
        end
        for (int k = 0; k < segment.words.size() && n_sent_total < N_TOTAL; k++) begin
          int idx;
          env.smp.send(segment.words[k], CLKS_PER_SAMPLE, idx);
          if (idx < 0) fail($sformatf("stream: strobe %0d discarded", n_sent_total));
          if (is_frame && k == 0) last_frame_idx0 = idx;
          n_sent_total++;
          // Frozen and every event of the samples sent is out: leave the capture.
          if (env.sb.cap_freeze_idx >= 0 && env.vif.frozen_o && !readout_running &&
              env.sb.settle_edge <= env.smp.last_strobe_edge + ARM_KEEPOUT) begin
            if (!readout_started) begin
              // the first capture is read out while the samples keep coming
              readout_started = 1;
              readout_running = 1;
              fork
                begin
                  env.host.read(RO_FAST);
                  first_readout_complete = env.host.complete;
                  readout_running = 0;
                end
              join_none
            end else begin
              n_freezes++;
              n_rearms++;
              if (last_frame != null)
                env.report(last_frame, last_frame_idx0, "stream", detected, b_err, cfo_err);
              env.arm(thresh_default);
            end
          end
        end
      end
      env.streaming = 0;
      env.wait_settled();
      if (env.sb.cap_freeze_idx >= 0) n_freezes++;
      $display("stream: samples: %0d, strobes %0d, accepted %0d, early %0d, re-arms %0d",
               n_sent_total, env.pred.n_strobes, env.pred.n_accepted, env.pred.n_early, n_rearms);
      $display("stream: %0d gaps other than %0d clocks (the re-arms), the longest %0d clocks",
               env.smp.n_other_gaps, CLKS_PER_SAMPLE, env.smp.max_gap);
      $display("stream: results compared %0d, frames run %0d, captures %0d for %0d frames",
               n_results, n_ran - n_ran_cancelled, n_freezes, frame_names.size());
      if (env.pred.n_accepted != N_TOTAL || env.pred.n_early != 0 || env.sb.n_overrun_seen != 0 ||
          n_results != n_ran - n_ran_cancelled)
        fail("stream: a sample was dropped");
      else $display("drops: 0");
      if (n_freezes < frame_names.size()) fail("stream: a frame was not captured");
      if (!first_readout_complete) fail("stream: the first readout did not complete");
      part_done("stream");
    endtask

    // ------------------------------------------------------------ targets
    task test_targets();
      localparam int unsigned N_FRAMES = 200;
      localparam int unsigned TIMING_TOL = 8;
      localparam real CFO_TOL = 0.02;
      localparam int unsigned TIMING_NEEDED = 190;  // 95 % of 200
      string prefix;
      string misses [$];
      int n_detected = 0, n_timing_ok = 0, n_cfo_ok = 0, n_cfo_bad = 0;
      int n_score_found = 0, n_score_timing_ok = 0, n_score_cfo_ok = 0;
      int n_same_b = 0, n_both = 0;
      real sum_abs_diff_cfo = 0.0;
      real sum_abs_b = 0.0, sum_abs_cfo = 0.0, max_abs_cfo = 0.0;
      real score_sum_abs_b = 0.0, score_sum_abs_cfo = 0.0, score_max_abs_cfo = 0.0;
      env.read_names("top_targets.txt");
      prefix = env.case_names[0];
      n_parts_planned = N_FRAMES;
      for (int n = 0; n < N_FRAMES; n++) begin
        string name = $sformatf("%s-%03d", prefix, n);
        real cfo = -3.5 + 7.0 * real'(vsm_seed({name, "/cfo"})) / 4294967296.0;
        tb_frame frame = env.gen_frame(
            name, cfo, FRAME_RMS, env.lead_in_of(name), env.taps_of(name), thresh_default
        );
        bit detected;
        int b_err;
        real cfo_err;
        string reason = "";
        // the first capture is read out; the others stop at the symbol start
        env.capture(frame, thresh_default, GAP_EXACT, RO_FAST, n == 0,
                    n == 0 ? STOP_NONE : STOP_SYM);
        env.report(frame, env.stream_idx0, "target", detected, b_err, cfo_err);
        if (detected && !env.sb.cap_cfo_seen) fail($sformatf("%s: cfo_valid_o not seen", name));
        if (!detected) reason = "no estimate";
        else begin
          n_detected++;
          sum_abs_b += real'(b_err < 0 ? -b_err : b_err);
          sum_abs_cfo += abs_real(cfo_err);
          if (abs_real(cfo_err) > max_abs_cfo) max_abs_cfo = abs_real(cfo_err);
          if (b_err <= int'(TIMING_TOL) && b_err >= -int'(TIMING_TOL)) n_timing_ok++;
          else reason = $sformatf("timing %s samples", int_text(b_err));
          if (abs_real(cfo_err) <= CFO_TOL) n_cfo_ok++;
          else begin
            n_cfo_bad++;
            reason = {
              reason, reason.len() > 0 ? ", " : "", $sformatf("offset %s sp", sp_text(cfo_err))
            };
          end
        end
        if (reason.len() > 0)
          misses.push_back($sformatf(
                           "%s truth B %0d cfo %s, estimate B %0d cfo %s: %s",
                           name,
                           frame.truth_b,
                           sp_text(
                               frame.truth_cfo
                           ),
                           detected ? frame.truth_b + b_err : -1,
                           sp_text(
                               detected ? frame.truth_cfo + cfo_err : 0.0
                           ),
                           reason
                           ));
        if (frame.score_found && detected) begin
          if (int'(frame.score_b) == frame.truth_b + b_err) n_same_b++;
          sum_abs_diff_cfo += abs_real(frame.score_cfo - (frame.truth_cfo + cfo_err));
          n_both++;
        end
        if (frame.score_found) begin
          int  score_b_err = int'(frame.score_b) - frame.truth_b;
          real score_cfo_err = abs_real(frame.score_cfo - frame.truth_cfo);
          n_score_found++;
          score_sum_abs_b += real'(score_b_err < 0 ? -score_b_err : score_b_err);
          score_sum_abs_cfo += score_cfo_err;
          if (score_cfo_err > score_max_abs_cfo) score_max_abs_cfo = score_cfo_err;
          if (score_b_err <= int'(TIMING_TOL) && score_b_err >= -int'(TIMING_TOL))
            n_score_timing_ok++;
          if (score_cfo_err <= CFO_TOL) n_score_cfo_ok++;
        end
        part_done(name);
      end
      $display(
          "targets: %0d frames, %0d with an estimate, %0d within %0d samples, %0d within %.2f sp",
          N_FRAMES, n_detected, n_timing_ok, TIMING_TOL, n_cfo_ok, CFO_TOL);
      if (n_detected > 0)
        $display(
            "targets: block mean |B err| %.2f samples, mean |cfo err| %.5f sp, max %.5f sp",
            sum_abs_b / n_detected,
            sum_abs_cfo / n_detected,
            max_abs_cfo
        );
      $display("targets: scorer %0d found, %0d within %0d samples, %0d within %.2f sp",
               n_score_found, n_score_timing_ok, TIMING_TOL, n_score_cfo_ok, CFO_TOL);
      if (n_score_found > 0)
        $display(
            "targets: scorer mean |B err| %.2f samples, mean |cfo err| %.5f sp, max %.5f sp",
            score_sum_abs_b / n_score_found,
            score_sum_abs_cfo / n_score_found,
            score_max_abs_cfo
        );
      if (n_both > 0)
        $display(
            "targets: block and scorer: same boundary in %0d of %0d, mean |cfo diff| %.6f sp",
            n_same_b,
            n_both,
            sum_abs_diff_cfo / n_both
        );
      $display("targets: misses (%0d):", misses.size());
      foreach (misses[k]) $display("  miss %s", misses[k]);
      if (n_timing_ok < TIMING_NEEDED)
        fail($sformatf(
             "target missed: %0d of %0d frames within %0d samples, %0d needed",
             n_timing_ok,
             N_FRAMES,
             TIMING_TOL,
             TIMING_NEEDED
             ));
      if (n_cfo_bad > 0)
        fail($sformatf(
             "target missed: %0d estimates off by more than %.2f spacings", n_cfo_bad, CFO_TOL));
    endtask

    // ------------------------------------------------------------ arm
    // The current capture of the arm test, per index: the strobe edge, the model's
    // detector state after the push and the model's events.
    longint unsigned trk_edge[$];
    int trk_state[$];
    int trk_events[$];
    bit pacing_busy;

    // what the arms hit
    int arm_n_state[int];  // arms per detector state in the arm-pulse clock
    bit arm_cycle_hit[int];  // frame cycles of the last frame that ran, in the arm-pulse clock
    int arm_n_pulse_state[int];  // strobes in the arm-pulse clock, per detector state
    int arm_n_fine_before, arm_n_fine_inside;
    int arm_n_frozen_idle, arm_n_mid_readout, arm_n_next_high, arm_n_after_full;
    int arm_n_full_readouts, arm_n_complete;

    // a string, not a literal: a shorter literal would be padded with spaces
    string pulse_note = ", strobe in the arm-pulse clock";

    function int thresh_of(string name);
      return 112 + 8 * int'(vsm_seed({name, "/thresh"}) % 5);
    endfunction

    function tb_frame arm_frame(string name);
      return env.gen_frame(
          name,
          env.cfo_of_name(
              name
          ),
          FRAME_RMS,
          env.lead_in_of(
              name
          ),
          env.taps_of(
              name
          ),
          thresh_of(
              name)
      );
    endfunction

    function void track_clear();
      trk_edge.delete();
      trk_state.delete();
      trk_events.delete();
    endfunction

    function void track_push(int idx);
      if (idx != trk_edge.size()) abort("bench: arm test index bookkeeping");
      trk_edge.push_back(env.smp.last_strobe_edge);
      trk_state.push_back(vsm_est_state());
      trk_events.push_back(vsm_est_events(idx));
    endfunction

    // One sample at 16 clocks, recorded with the model's state and events after it.
    task send_tracked(int word, output int idx);
      env.smp.send(word, CLKS_PER_SAMPLE, idx);
      if (idx == STROBE_CANCELLED) return;
      if (idx < 0) begin
        fail("arm test: a strobe at 16 clocks was discarded");
        return;
      end
      track_push(idx);
    endtask

    // The detector state in the clock seen at edge pulse_edge, from the model's
    // decisions and the latencies of the specification: a decision on result(n) is
    // made in cycle 35 of n and holds from cycle 36; ESTIMATE lasts from cycle 36 of
    // E to cycle 69; the ring is frozen from cycle 5 of F.
    function int state_at_pulse(longint unsigned pulse_edge);
      int e_idx = -1;
      for (int n = 0; n < trk_edge.size(); n++) begin
        if ((trk_events[n] & VSM_EV_FREEZE) != 0 && pulse_edge >= trk_edge[n] + 1 + CYC_FREEZE)
          return int'(ST_FROZEN);
        if ((trk_events[n] & VSM_EV_CFO) != 0) e_idx = n;
      end
      if (e_idx >= 0) begin
        if (pulse_edge >= trk_edge[e_idx] + 1 + CYC_CFO) return int'(ST_POST);
        if (pulse_edge >= trk_edge[e_idx] + 1 + CYC_DET) return int'(ST_ESTIMATE);
      end
      for (int n = trk_edge.size() - 1; n >= 0; n--)
      if (trk_edge[n] + 1 + CYC_DET <= pulse_edge) return trk_state[n];
      return int'(ST_SEARCH);
    endfunction

    function string state_name(int state);
      vs_state_e named = vs_state_e'(state);
      return named.name();
    endfunction

    // The arm pulse of the next capture, seen at edge pulse_edge: arm_i rises four
    // clocks before, while this capture's frames keep coming at 16 clocks from
    // words[from] on (at most max_more of them, none in or after the arm-pulse
    // clock). With pulse, the first sample of next is strobed in the arm-pulse clock.
    // Records what the arm hit; returns the state in the arm-pulse clock.
    task arm_with_frames(tb_frame frame, int from, int max_more, longint unsigned pulse_edge,
                         int next_thresh, bit pulse, tb_frame next, output int state,
                         output int last_cycle, output int n_dropped);
      longint unsigned rise_edge = pulse_edge - ARM_PULSE_SEEN;
      int unsigned first_gap = env.rng.range(1, 8);
      int last;
      int next_word = next != null ? next.words[0] : 0;
      fork
        env.arm_abort(next_thresh, rise_edge, n_dropped, pulse, next_word, first_gap);
        begin
          int idx;
          for (
              int k = from;
              k < frame.words.size() && k < from + max_more &&
              env.smp.last_strobe_edge + CLKS_PER_SAMPLE < pulse_edge;
              k++
          ) begin
            send_tracked(frame.words[k], idx);
          end
        end
      join
      last = trk_edge.size() - 1;
      last_cycle = int'(pulse_edge - trk_edge[last] - 1);
      state = state_at_pulse(pulse_edge);
      if ((trk_events[last] & VSM_EV_RAN) != 0 && last_cycle <= int'(CYC_DET) - 1)
        arm_cycle_hit[last_cycle] = 1;
      if (arm_n_state.exists(state)) arm_n_state[state]++;
      else arm_n_state[state] = 1;
      if (pulse) begin
        if (arm_n_pulse_state.exists(state)) arm_n_pulse_state[state]++;
        else arm_n_pulse_state[state] = 1;
        // the new capture's index 0, strobed in the arm-pulse clock
        track_clear();
        track_push(0);
      end else track_clear();
    endtask

    // Stream the frame until the planned point, then arm with the next capture's
    // threshold so that the arm pulse lands in the planned frame cycle. Away from a
    // decision the cycle is that of one more sample, sent at 16 clocks while arm_i
    // rises: the last frame in flight. With plan.pulse the next frame's first sample
    // is strobed in the arm-pulse clock (next_first_sent).
    task arm_run_abort(int n, tb_frame frame, bit first_sent, abort_plan_t plan, tb_frame next,
                       int next_thresh, output bit next_first_sent);
      int idx = first_sent ? 0 : -1;
      int ws = -1;
      int e_plan = -1;
      int ms_first = -1;
      int ms_len = env.rng.range(2, 60);
      int target = -1;
      int ref_idx = -1;
      int cycle = plan.cycle;
      int want, state, last_cycle, n_dropped, max_more;
      bit stop = 0;
      bit decision = plan.point inside {AB_MAX_DECISION, AB_FINE_DECISION, AB_ESTIMATE};
      longint unsigned pulse_edge;
      next_first_sent = 0;
      if (!first_sent) track_clear();
      if (plan.point == AB_SEARCH) target = env.rng.range(70, frame.lead_in - 40);
      for (int k = first_sent ? 1 : 0; k < frame.words.size() && !stop; k++) begin
        int events;
        send_tracked(frame.words[k], idx);
        if (idx < 0) break;
        events = trk_events[idx];
        if ((events & VSM_EV_DET_RISE) != 0) begin
          ws = vsm_est_peak() + int'(VS_CFG_DEFAULT.fine_cand_start);
          e_plan = ws + int'(VS_CFG_DEFAULT.fine_cand_len) - 1;
          if (plan.point == AB_FINE_BEFORE) target = env.rng.range(idx + 2, ws - 3);
          if (plan.point == AB_FINE_INSIDE) target = env.rng.range(ws + 2, e_plan - 2);
          if (plan.point == AB_FINE_DECISION) target = e_plan;
        end
        if ((events & VSM_EV_CFO) != 0) begin
          if (plan.point == AB_POST) target = env.rng.range(idx + 3, vsm_est_last() - 2);
          if (plan.point == AB_POST_LAST) target = vsm_est_last() - 1;
        end
        case (plan.point)
          AB_MAXSEARCH: begin
            if (trk_state[idx] == int'(ST_MAXSEARCH) && ms_first < 0) ms_first = idx;
            stop = ms_first >= 0 &&
                (idx - ms_first >= ms_len || trk_state[idx] != int'(ST_MAXSEARCH));
          end
          AB_MAX_DECISION: stop = (events & VSM_EV_DET_RISE) != 0;
          AB_ESTIMATE: stop = (events & VSM_EV_CFO) != 0;
          default: stop = target >= 0 && idx == target;
        endcase
        if (stop) ref_idx = idx;
      end
      if (!stop) begin
        fail($sformatf("arm test %s: the frame never reached %s", frame.name, plan.point.name()));
        env.wait_settled();
        env.arm(next_thresh);
        track_clear();
        return;
      end
      if (cycle < 0)
        case (plan.point)
          AB_ESTIMATE: cycle = env.rng.range(37, 68);
          AB_POST_LAST: cycle = env.rng.range(int'(ARM_KEEPOUT) + 3, int'(CYC_DET) - 1);
          default: cycle = env.rng.range(0, int'(CYC_DET) - 1);
        endcase
      if (decision) begin
        // the decision sample is the reference; the frames keep running up to the pulse
        pulse_edge = trk_edge[ref_idx] + 1 + cycle;
        max_more   = frame.words.size();
      end else if (plan.point == AB_POST_LAST) begin
        // sample F is never sent: the arm comes before it is written
        pulse_edge = trk_edge[ref_idx] + 1 + cycle;
        max_more   = 0;
      end else begin
        pulse_edge = trk_edge[ref_idx] + CLKS_PER_SAMPLE + 1 + cycle;
        max_more   = 1;
      end
      arm_with_frames(frame, ref_idx + 1, max_more, pulse_edge, next_thresh, plan.pulse, next,
                      state, last_cycle, n_dropped);
      next_first_sent = plan.pulse;
      case (plan.point)
        AB_SEARCH: want = int'(ST_SEARCH);
        AB_MAXSEARCH: want = int'(ST_MAXSEARCH);
        AB_MAX_DECISION: want = cycle >= int'(CYC_DET) ? int'(ST_FINE) : int'(ST_MAXSEARCH);
        AB_FINE_BEFORE, AB_FINE_INSIDE, AB_FINE_DECISION: want = int'(ST_FINE);
        AB_ESTIMATE: want = int'(ST_ESTIMATE);
        default: want = int'(ST_POST);
      endcase
      $display(
          "arm %0d: %s aborted at %s: pulse in cycle %0d of index %0d, last strobe in its cycle %0d, state %s, %0d results cancelled%s",
          n, frame.name, plan.point.name(), cycle,
          decision || plan.point == AB_POST_LAST ? ref_idx : ref_idx + 1, last_cycle, state_name(
          state), n_dropped, plan.pulse ? pulse_note : "");
      if (!decision && plan.point != AB_POST_LAST && last_cycle != cycle)
        fail($sformatf(
             "arm test %s: the last frame is in cycle %0d at the pulse, planned %0d",
             frame.name,
             last_cycle,
             cycle
             ));
      if (state != want)
        fail($sformatf(
             "arm test %s: the arm pulse landed in %s, planned %s",
             frame.name,
             state_name(
                 state
             ),
             state_name(
                 want
             )
             ));
      if (plan.point == AB_FINE_BEFORE && ws >= 0 && ref_idx + 1 < ws) arm_n_fine_before++;
      if (plan.point == AB_FINE_INSIDE && ws >= 0 && ref_idx + 1 >= ws + 1) arm_n_fine_inside++;
    endtask

    // Stream the frame, which must be detected, estimated and frozen as the model
    // says, then end the capture as planned with an arm for the next one (whose
    // first sample comes in the arm-pulse clock with pulse).
    task arm_run_complete(int n, tb_frame frame, bit first_sent, end_point_e how, ro_hold_e hold,
                          int n_bytes, ro_mode_e mode, int next_thresh, tb_frame next, bit pulse,
                          output bit next_first_sent);
      int idx = first_sent ? 0 : -1;
      int k;
      int extra = how == END_FROZEN ? env.rng.range(1, 40) : env.rng.range(1, 3);
      int n_dropped = 0;
      int n_taken = 0;
      int state, last_cycle;
      bit detected;
      int b_err;
      real cfo_err;
      longint unsigned pulse_edge;
      next_first_sent = 0;
      if (!first_sent) track_clear();
      for (k = first_sent ? 1 : 0; k < frame.words.size(); k++) begin
        send_tracked(frame.words[k], idx);
        if (idx < 0) break;
        if (env.sb.cap_freeze_idx >= 0 && env.vif.frozen_o) begin
          if (extra == 0) break;
          extra--;
        end
      end
      env.report(frame, 0, "arm", detected, b_err, cfo_err);
      if (env.sb.cap_freeze_idx < 0 || !env.vif.frozen_o) begin
        fail($sformatf("arm test %s: the capture after the arm did not freeze", frame.name));
        env.wait_settled();
        if (how != END_NONE) env.arm(next_thresh);
        track_clear();
        return;
      end
      expect_capture({"arm test ", frame.name}, 0);
      if (env.sb.cap_cfo_seen && env.sb.cap_frozen_seen) arm_n_complete++;
      if (how == END_FROZEN) begin
        // the pulse in a frame cycle of the last sample, which is frozen out; arm_i
        // rises two clocks from now at the earliest, thresh_i is set now
        env.arm_drv.set_thresh(next_thresh);
        pulse_edge = env.smp.last_strobe_edge + 1 + env.rng.range(ARM_PULSE_SEEN + 1, CYC_DET - 1);
      end else begin
        // the rest of the frame keeps coming at 16 clocks while the host reads
        pacing_busy = 1;
        fork
          begin
            int pace_idx;
            for (int j = k + 1; j < frame.words.size(); j++) begin
              send_tracked(frame.words[j], pace_idx);
              if (pace_idx < 0) break;
            end
            pacing_busy = 0;
          end
        join_none
        if (how == END_PART) begin
          env.host.read_part(mode, n_bytes, hold);
          n_taken = env.host.bytes.size();
        end else begin
          env.host.read(mode);
          if (!env.host.complete) fail($sformatf("arm test %s: readout incomplete", frame.name));
          else arm_n_full_readouts++;
          n_taken = env.host.bytes.size();
        end
        env.smp.cancel = how != END_NONE;
        while (pacing_busy) @(negedge env.vif.clk);
        env.smp.cancel = 0;
        if (how == END_NONE) begin
          env.wait_settled();
          return;
        end
        env.arm_drv.set_thresh(next_thresh);
        pulse_edge = env.vif.edge_num + 1 + THRESH_SETUP + env.rng.range(0, 5) + ARM_PULSE_SEEN;
        if (pulse_edge < env.smp.last_strobe_edge + 1 + ARM_PULSE_SEEN)
          pulse_edge = env.smp.last_strobe_edge + 1 + ARM_PULSE_SEEN;
      end
      arm_with_frames(frame, 0, 0, pulse_edge, next_thresh, pulse, next, state, last_cycle,
                      n_dropped);
      next_first_sent = pulse;
      $display(
          "arm %0d: %s ended %s%s: %0d bytes taken, ro_next_i %0d in the arm-pulse clock, pulse in cycle %0d of the last sample, state %s%s",
          n, frame.name, how.name(), how == END_PART ? {" ", hold.name()} : "", n_taken,
          env.arm_drv.pulse_ro_next, last_cycle, state_name(state), pulse ? pulse_note : "");
      if (state != int'(ST_FROZEN))
        fail(
            $sformatf(
            "arm test %s: the arm pulse landed in %s, planned FROZEN", frame.name, state_name(state)
            ));
      if (how == END_FULL) arm_n_after_full++;
      else if (n_taken == 0) arm_n_frozen_idle++;
      else arm_n_mid_readout++;
      if (env.arm_drv.pulse_ro_next) arm_n_next_high++;
      // the host lets go of ro_next_i at its own pace, the new capture is running
      if (env.vif.ro_next_i)
        fork
          env.host.set_next(1'b0, env.rng.range(0, 20));
        join_none
    endtask

    task test_arm();
      string abort_names[$];
      string next_names[$];
      abort_plan_t plan[$];
      abort_plan_t entry;
      // every other point after the sweep, some on the clock of a decision, some with
      // a strobe in the arm-pulse clock
      abort_plan_t mixed[24] = '{
          '{AB_MAXSEARCH, -1, 1'b0},
          '{AB_FINE_BEFORE, -1, 1'b1},
          '{AB_ESTIMATE, 36, 1'b0},
          '{AB_POST, -1, 1'b0},
          '{AB_SEARCH, -1, 1'b0},
          '{AB_MAX_DECISION, 35, 1'b1},
          '{AB_FINE_INSIDE, -1, 1'b0},
          '{AB_ESTIMATE, 69, 1'b0},
          '{AB_POST_LAST, -1, 1'b0},
          '{AB_MAXSEARCH, -1, 1'b1},
          '{AB_FINE_BEFORE, -1, 1'b0},
          '{AB_MAX_DECISION, 36, 1'b0},
          '{AB_FINE_INSIDE, -1, 1'b1},
          '{AB_ESTIMATE, -1, 1'b1},
          '{AB_POST, -1, 1'b1},
          '{AB_FINE_DECISION, 35, 1'b0},
          '{AB_SEARCH, -1, 1'b0},
          '{AB_MAXSEARCH, -1, 1'b0},
          '{AB_FINE_BEFORE, -1, 1'b0},
          '{AB_FINE_INSIDE, -1, 1'b0},
          '{AB_ESTIMATE, -1, 1'b0},
          '{AB_POST, -1, 1'b0},
          '{AB_MAX_DECISION, 40, 1'b0},
          '{AB_MAX_DECISION, 46, 1'b1}
      };
      int n_pulse_states = 0;
      tb_frame abort_frame, next_frame;
      bit first_sent = 0;
      env.read_names("top_arm.txt");
      foreach (env.case_names[k]) begin
        string name = env.case_names[k];
        if (name.len() > 10 && name.substr(0, 9) == "arm-abort-") abort_names.push_back(name);
        else if (name.len() > 9 && name.substr(0, 8) == "arm-next-") next_names.push_back(name);
      end
      // SEARCH in every frame cycle 0 .. 35 of the last frame, every fourth with a
      // strobe in the arm-pulse clock
      for (int cycle = 0; cycle < int'(CYC_DET); cycle++) begin
        entry.point = AB_SEARCH;
        entry.cycle = cycle;
        entry.pulse = cycle % 4 == 1;
        plan.push_back(entry);
      end
      foreach (mixed[k]) plan.push_back(mixed[k]);
      if (abort_names.size() != plan.size() || next_names.size() != plan.size())
        abort($sformatf(
              "arm test: %0d abort and %0d next seed names for %0d planned arms",
              abort_names.size(),
              next_names.size(),
              plan.size()
              ));
      n_parts_planned = 2 * plan.size();
      env.arm(thresh_of(abort_names[0]));
      abort_frame = arm_frame(abort_names[0]);
      foreach (plan[n]) begin
        end_point_e how = END_FULL;
        ro_hold_e hold = ro_hold_e'(n % 4);
        ro_mode_e mode = ro_mode_e'((n / 6) % 3);
        bit pulse_after = n % 5 == 2;  // the next abort frame starts in the arm-pulse clock
        int n_bytes;
        case ((n / 6) % 3)
          0: n_bytes = env.rng.range(0, int'(HDR_BYTES) - 1);
          1: n_bytes = env.rng.range(int'(HDR_BYTES), 300);
          default: n_bytes = env.rng.range(300, 3000);
        endcase
        if (n == plan.size() - 1) how = END_NONE;
        else if (n % 6 == 0) how = END_FROZEN;
        else if (n % 6 != 5) begin
          how  = END_PART;
          hold = ro_hold_e'(n % 6 - 1);
        end
        next_frame = arm_frame(next_names[n]);
        arm_run_abort(n, abort_frame, first_sent, plan[n], next_frame, thresh_of(next_names[n]),
                      first_sent);
        part_done(abort_names[n]);
        abort_frame = n + 1 < plan.size() ? arm_frame(abort_names[n+1]) : null;
        arm_run_complete(n, next_frame, first_sent, how, hold, n_bytes, mode,
                         n + 1 < plan.size() ? thresh_of(abort_names[n+1]) : 0, abort_frame,
                         pulse_after && how != END_NONE, first_sent);
        part_done(next_names[n]);
      end
      // what the arms hit, against the plan
      $display("arm: %0d arms, %0d results cancelled in flight, %0d idle edges checked",
               env.arm_drv.n_arms, n_cancelled_in_flight, n_quiet_edges);
      foreach (arm_n_state[state])
        $display("arm: %0d arm pulses in %s", arm_n_state[state], state_name(state));
      foreach (arm_n_pulse_state[state]) begin
        $display("arm: %0d strobes in the arm-pulse clock in %s", arm_n_pulse_state[state],
                 state_name(state));
        n_pulse_states++;
      end
      $display("arm: %0d strobes in the arm-pulse clock, %0d frame cycles of the last frame hit",
               env.arm_drv.n_pulse_strobes, arm_cycle_hit.size());
      $display(
          "arm: FINE before the window %0d, inside %0d; FROZEN with no byte taken %0d, mid-readout %0d, after the readout %0d; ro_next_i high %0d",
          arm_n_fine_before, arm_n_fine_inside, arm_n_frozen_idle, arm_n_mid_readout,
          arm_n_after_full, arm_n_next_high);
      $display("arm: %0d complete captures after an arm, %0d full readouts", arm_n_complete,
               arm_n_full_readouts);
      for (int cycle = 0; cycle < int'(CYC_DET); cycle++)
        if (!arm_cycle_hit.exists(cycle))
          fail($sformatf("arm test: no arm pulse in frame cycle %0d of a frame in flight", cycle));
      if (env.arm_drv.n_arms < 60) fail("arm test: fewer than 60 arms");
      if (env.arm_drv.n_pulse_strobes < 15 || n_pulse_states < 5)
        fail($sformatf(
             "arm test: %0d strobes in the arm-pulse clock in %0d states, planned 15 in 5",
             env.arm_drv.n_pulse_strobes,
             n_pulse_states
             ));
      if (arm_n_fine_before < 2 || arm_n_fine_inside < 2)
        fail("arm test: too few arms before or inside the candidate window");
      if (arm_n_frozen_idle < 3 || arm_n_mid_readout < 10 || arm_n_next_high < 3 ||
          arm_n_after_full < 3)
        fail("arm test: too few arms in FROZEN, mid-readout or with ro_next_i high");
      if (arm_n_full_readouts < 4) fail("arm test: fewer than four full readouts");
      if (arm_n_complete != plan.size())
        fail($sformatf(
             "arm test: %0d of %0d captures after an arm were complete", arm_n_complete, plan.size()
             ));
      if (n_cancelled_in_flight < int'(CYC_RESULT))
        fail("arm test: too few results cancelled in flight");
      if (n_quiet_edges == 0) fail("arm test: no idle edge checked after an arm pulse");
    endtask
  endclass

endpackage

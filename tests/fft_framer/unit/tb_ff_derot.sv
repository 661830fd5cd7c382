// Unit bench of the derotator ff_derot against the fft_framer reference model (fft_framer
// specification, "Rotator", "Derotator"): random samples and phases, both rails, all
// quadrants, rounding boundaries, back to back and with gaps; every output exact, latency
// exactly DEROT_LAT, last_o, meta; abandons flushing the pipeline (nothing that entered in
// the abandon clock or the three before comes out); reset in operation.

module tb_ff_derot;
  import ff_pkg::*;
  import ffm_dpi_pkg::*;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned NUM_CLOCKS = 400_000;
  localparam int unsigned MAX_REPORTED = 30;
  localparam int unsigned PH_MOD = 1 << PH_W;
  localparam int unsigned RESETS = 4;

  logic    clk;
  logic    rst_n;
  ff_rot_t rot;
  ff_ld_t  ld;
  logic    last;
  logic    abandon;

  ff_derot #(
      .CFG  (FF_CFG_DEFAULT),
      .ROT_T(ff_rot_t),
      .LD_T (ff_ld_t)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .rot_i (rot),
      .abandon_i(abandon),
      .ld_o  (ld),
      .last_o(last)
  );

  ff_rot_t sent[DEROT_LAT+1];  // inputs of the last DEROT_LAT + 1 clocks, newest first
  bit ab_hist[DEROT_LAT];  // abandon_i of the last DEROT_LAT clocks, newest first
  int unsigned flushed;
  int unsigned errors;
  int unsigned checked;
  int unsigned win_n;  // position in the window of the next sample
  longint unsigned cycle;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", cycle, msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  function automatic int draw_rail();
    case (ffm_rng_range(
        0, 3
    ))
      0: return -2048;
      1: return 2047;
      default: return ffm_rng_range(-2048, 2047);
    endcase
  endfunction

  // A phase near a rounding boundary of the table index, or anywhere.
  function automatic int draw_phase();
    if (ffm_rng_range(0, 1) == 0)
      return int'((ffm_rng_u32() % 512 * 65536 + 32768 + ffm_rng_range(-2, 1)) % PH_MOD);
    return ffm_rng_range(0, int'(PH_MOD) - 1);
  endfunction

  // in_abandon: this clock is an abandon clock (its ld_o is not taken: not checked)
  task automatic check_output(input bit in_abandon);
    ff_rot_t src;
    bit gone;
    int yi;
    int yq;
    src  = sent[DEROT_LAT-1];
    gone = 1'b0;
    for (int k = 0; k < int'(DEROT_LAT); k++) gone |= ab_hist[k];
    if (in_abandon) return;
    if (src.valid && gone) flushed++;
    if (ld.valid != (src.valid && !gone)) begin
      fail($sformatf(
           "ld_o valid %0b, expected %0b (latency DEROT_LAT, flushed by an abandon %0b)",
           ld.valid,
           src.valid && !gone,
           gone
           ));
      return;
    end
    if (last != (ld.valid && ld.last)) fail("last_o differs from ld_o.valid && ld_o.last");
    if (!src.valid || gone) return;
    ffm_rotate(int'(src.i), int'(src.q), int'(src.phase), yi, yq);
    checked++;
    if (int'(ld.i) != yi || int'(ld.q) != yq || ld.first != src.first || ld.last != src.last ||
        ld.meta != src.meta)
      fail($sformatf(
           "x (%0d, %0d) phi %0d: got (%0d, %0d) first %0b last %0b, model (%0d, %0d) first %0b last %0b",
           int'(src.i),
           int'(src.q),
           int'(src.phase),
           int'(ld.i),
           int'(ld.q),
           ld.first,
           ld.last,
           yi,
           yq,
           src.first,
           src.last
           ));
  endtask

  initial begin
    string seed_name;
    int unsigned mode;
    int unsigned reset_at[RESETS];
    int unsigned next_reset;
    int ph;
    int cfo;
    bit ab_now;
    errors  = 0;
    flushed = 0;
    abandon = 1'b0;
    foreach (ab_hist[k]) ab_hist[k] = 1'b0;
    checked = 0;
    cycle = 0;
    win_n = 0;
    rot = '0;
    for (int k = 0; k <= int'(DEROT_LAT); k++) sent[k] = '0;
    if (!$value$plusargs("seed_name=%s", seed_name)) seed_name = "ff-unit-derot";
    ffm_rng_seed(ffm_seed(seed_name));
    for (int r = 0; r < int'(RESETS); r++) reset_at[r] = (r + 1) * NUM_CLOCKS / (RESETS + 1);
    next_reset = 0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    mode = 0;
    ph = 0;
    cfo = 0;
    for (int unsigned t = 0; t < NUM_CLOCKS; t++) begin
      @(negedge clk);
      cycle++;
      // abandons: single, and in consecutive clocks
      ab_now = (t / 20000 % 2 == 1) &&
          (ffm_rng_range(0, 299) == 0 || (abandon && ffm_rng_range(0, 3) == 0));
      check_output(ab_now);
      // reset in operation, asserted between edges, with samples in the pipeline
      if (next_reset < RESETS && t == reset_at[next_reset]) begin
        next_reset++;
        #(1);
        rst_n = 1'b0;
        @(negedge clk);
        if (ld.valid || last) fail("ld_o valid in reset");
        @(negedge clk);
        rst_n = 1'b1;
        win_n = 0;
        for (int k = 0; k <= int'(DEROT_LAT); k++) sent[k] = '0;
        foreach (ab_hist[k]) ab_hist[k] = 1'b0;
        rot = '0;
        abandon = 1'b0;
        continue;
      end
      if (t % 20000 == 0) mode = t / 20000 % 4;
      for (int k = int'(DEROT_LAT); k > 0; k--) sent[k] = sent[k-1];
      for (int k = int'(DEROT_LAT) - 1; k > 0; k--) ab_hist[k] = ab_hist[k-1];
      ab_hist[0] = ab_now;
      abandon = ab_now;
      rot = '0;
      // modes: back to back with a stepped phase, gaps, one in 16, random phases
      case (mode)
        0: rot.valid = 1'b1;
        1: rot.valid = ffm_rng_range(0, 2) != 0;
        2: rot.valid = (t % 16 == 0);
        default: rot.valid = ffm_rng_range(0, 1) != 0;
      endcase
      if (rot.valid) begin
        if (ffm_rng_range(0, 511) == 0) cfo = ffm_rng_range(-524288, 524287);
        ph = (mode == 0) ? ffm_phase_next(ph, cfo) : draw_phase();
        rot.i = SAMPLE_W'(draw_rail());
        rot.q = SAMPLE_W'(draw_rail());
        rot.phase = PH_W'(ph);
        // windows of fft_len values, first and last marked (the unit's contract)
        rot.first = (win_n == 0);
        rot.last = (win_n == FFM_N - 1);
        win_n = (win_n + 1) % FFM_N;
        rot.meta.kind = ff_kind_e'(ffm_rng_range(0, 1));
        rot.meta.index = IDX_W'(ffm_rng_range(0, 65535));
        rot.meta.inverse = ffm_rng_range(0, 1) != 0;
      end
      sent[0] = rot;
      // the loader's next window after an abandon starts with its first value
      if (ab_now) win_n = 0;
    end
    $display(
        "checked %0d samples over %0d clocks, %0d flushed by abandons, %0d resets in operation, %0d errors",
        checked, NUM_CLOCKS, flushed, RESETS, errors);
    if (checked < NUM_CLOCKS / 3) fail("too few samples checked");
    if (flushed < 100) fail("too few samples flushed by an abandon");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

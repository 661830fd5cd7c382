// Unit bench of ff_front against a pacing reference written from the fft_framer
// specification ("Interface", "Signals between units"): strobes at 15, 16 and 17
// clocks, continuous strobes, random gaps, index wrap, early_o in the strobe's clock,
// smp_o in the next clock with index and data, reset in operation; every clock checked.

module tb_ff_front;
  import ff_pkg::*;
  import ffm_dpi_pkg::*;
  import ff_tb_pkg::*;

  localparam ff_cfg_t CFG = FF_CFG_DEFAULT;
  localparam int PACE = int'(CFG.clks_per_sample);
  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 20;
  localparam longint MAX_CLOCKS = 64'd4_000_000;
  localparam int IDX_MOD = 1 << IDX_W;

  logic                       clk;
  logic                       rst_n;
  logic                       smp_valid;
  logic signed [SAMPLE_W-1:0] smp_i;
  logic signed [SAMPLE_W-1:0] smp_q;
  ff_smp_t                    smp_out;
  logic                       early;

  ff_front #(
      .CFG  (CFG),
      .SMP_T(ff_smp_t)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_i(smp_valid),
      .smp_i_i    (smp_i),
      .smp_q_i    (smp_q),
      .smp_o      (smp_out),
      .early_o    (early)
  );

  longint clock_count = 0;
  int errors = 0;
  // reference pacing
  bit have_last = 1'b0;
  longint last_accept = 0;
  int next_idx = 0;
  // the strobe of the previous clock, presented in this one
  bit expect_valid = 1'b0;
  int expect_idx = 0;
  int expect_i = 0;
  int expect_q = 0;
  // figures
  int n_accepted = 0;
  int n_early = 0;
  int n_gap[int];  // accepted-to-strobe gap histogram of the directed gaps
  int n_wraps = 0;
  int n_resets = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // cycle watchdog
  always @(posedge clk) begin
    if (clock_count > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", clock_count);
      $fatal(1, "watchdog");
    end
  end

  // One clock: check smp_o (the strobe of the previous clock), drive this clock's
  // strobe, check early_o against the reference, and let the edge take it.
  task automatic tick(input bit strobe, input int vi, input int vq);
    bit accept;
    if (smp_out.valid !== expect_valid) begin
      fail($sformatf("smp_o.valid %b, expected %b", smp_out.valid, expect_valid));
    end else if (expect_valid && (int'(smp_out.idx) != expect_idx ||
                                  int'(smp_out.i) != expect_i || int'(smp_out.q) != expect_q)) begin
      fail($sformatf(
           "smp_o idx %0d i %0d q %0d, expected idx %0d i %0d q %0d",
           smp_out.idx,
           smp_out.i,
           smp_out.q,
           expect_idx,
           expect_i,
           expect_q
           ));
    end
    smp_valid = strobe;
    smp_i = SAMPLE_W'(vi);
    smp_q = SAMPLE_W'(vq);
    accept = strobe && (!have_last || clock_count - last_accept >= PACE);
    #1;
    if (early !== (strobe && !accept)) begin
      fail($sformatf(
           "early_o %b for a strobe %0d clocks after the last accepted one (strobe %b)",
           early,
           clock_count - last_accept,
           strobe
           ));
    end
    if (strobe && have_last) begin
      int gap = int'(clock_count - last_accept);
      if (gap >= PACE - 1 && gap <= PACE + 1) n_gap[gap] = n_gap.exists(gap) ? n_gap[gap] + 1 : 1;
    end
    if (accept) begin
      have_last = 1'b1;
      last_accept = clock_count;
      expect_idx = next_idx;
      expect_i = vi;
      expect_q = vq;
      if (next_idx == IDX_MOD - 1) n_wraps++;
      next_idx = (next_idx + 1) % IDX_MOD;
      n_accepted++;
    end else if (strobe) begin
      n_early++;
    end
    expect_valid = accept;
    @(negedge clk);
    clock_count++;
  endtask

  function automatic int rail();
    case (ffm_rng_range(
        0, 5
    ))
      0: return -2048;
      1: return 2047;
      default: return ffm_rng_range(-2048, 2047);
    endcase
  endfunction

  // A strobe gap clocks after the previous strobe (idle clocks in between).
  task automatic strobe_after(input int gap);
    repeat (gap - 1) tick(1'b0, ffm_rng_range(-2048, 2047), ffm_rng_range(-2048, 2047));
    tick(1'b1, rail(), rail());
  endtask

  task automatic reset_in_operation();
    #(ffm_rng_range(1, 3));  // asynchronous assertion inside the clock
    rst_n = 1'b0;
    smp_valid = 1'b0;
    #1;
    if (smp_out.valid !== 1'b0) fail("smp_o.valid not 0 in reset");
    repeat (ffm_rng_range(
        1, 4
    )) begin
      @(negedge clk);
      clock_count++;
    end
    rst_n = 1'b1;  // released on a falling edge: synchronous to the next rising one
    have_last = 1'b0;
    next_idx = 0;
    expect_valid = 1'b0;
    n_resets++;
  endtask

  initial begin
    string names[$];
    read_cases("ff_unit_front", names);
    ffm_rng_seed(ffm_seed(names[0]));
    $display("seed name %s", names[0]);
    rst_n = 1'b0;
    smp_valid = 1'b0;
    smp_i = '0;
    smp_q = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // the first strobe after reset is accepted, then 15, 16, 17 in every order
    tick(1'b1, 5, -5);
    repeat (200) begin
      case (ffm_rng_range(
          0, 2
      ))
        0: strobe_after(PACE - 1);
        1: strobe_after(PACE);
        default: strobe_after(PACE + 1);
      endcase
    end
    // continuous strobes: one in 16 accepted, the others early
    repeat (2000) tick(1'b1, rail(), rail());
    // early strobes do not restart the pacing: strobes every 8 clocks
    repeat (400) strobe_after(PACE / 2);
    // a strobe at exactly 16 clocks for the whole index range and beyond (wrap)
    repeat (IDX_MOD + 300) strobe_after(PACE);
    // random gaps, short and long, with resets in operation
    for (int round = 0; round < 4; round++) begin
      repeat (20000) begin
        int choice;
        choice = ffm_rng_range(0, 9);
        if (choice < 3) strobe_after(PACE + ffm_rng_range(-1, 1));
        else if (choice < 6) strobe_after(ffm_rng_range(1, PACE - 1));
        else if (choice < 9) strobe_after(ffm_rng_range(PACE, 3 * PACE));
        else strobe_after(ffm_rng_range(40, 300));
      end
      reset_in_operation();
      tick(1'b1, rail(), rail());  // first strobe after reset
      strobe_after(ffm_rng_range(1, PACE - 1));  // early right after it
    end
    tick(1'b0, 0, 0);
    $display("accepted %0d, early %0d, index wraps %0d, resets %0d", n_accepted, n_early, n_wraps,
             n_resets);
    $display("strobes at 15/16/17 clocks: %0d / %0d / %0d", n_gap[PACE-1], n_gap[PACE],
             n_gap[PACE+1]);
    if (n_wraps < 1 || n_gap[PACE-1] < 100 || n_gap[PACE+1] < 100 || n_resets < 4)
      fail("coverage of the directed cases not reached");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

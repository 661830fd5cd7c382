// Unit bench of the serial divider ce_div (chan_est specification, "Bit-true
// arithmetic", Reference entries): done exactly DIV_CLKS clocks after start, quotients
// and exponent exact against the model, on powers of two, the largest and smallest
// non-zero magnitudes, every sign combination and random operands; back to back and
// with gaps; reset in operation. Zero entries never reach the divider (N is never 0):
// the top-level tests load them.

module tb_ce_div
  import cem_dpi_pkg::*;
;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;

  logic                            clk;
  logic                            rst_n;
  logic                            start;
  logic        [ce_pkg::NSQ_W-1:0] n_sq;
  logic signed [ce_pkg::REF_W-1:0] a_in;
  logic signed [ce_pkg::REF_W-1:0] b_in;
  logic                            done;
  logic signed [ ce_pkg::RQ_W-1:0] qi;
  logic signed [ ce_pkg::RQ_W-1:0] qq;
  logic        [ ce_pkg::RF_W-1:0] f_out;
  logic                            busy;

  ce_div dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .start_i(start),
      .n_i    (n_sq),
      .a_i    (a_in),
      .b_i    (b_in),
      .done_o (done),
      .qi_o   (qi),
      .qq_o   (qq),
      .f_o    (f_out),
      .busy_o (busy)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  int n_errors = 0;
  int n_div = 0;
  longint clock_count = 0;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  // One division: start in this clock, then done exactly DIV_CLKS clocks later with the
  // model's quotients; gap clocks of idle before the next.
  task automatic divide(input int a, input int b, input int gap);
    int want_qi, want_qq, want_f;
    int ti, tq, bad;
    longint start_clock;
    void'(cem_recip(a, b, want_qi, want_qq, want_f));
    @(negedge clk);
    start = 1'b1;
    n_sq = 32'(longint'(a) * longint'(a) + longint'(b) * longint'(b));
    a_in = 16'(a);
    b_in = 16'(b);
    start_clock = clock_count;
    @(negedge clk);
    clock_count++;
    start = 1'b0;
    // the operands are valid in the start clock only
    n_sq  = 32'(cem_rng_u32());
    a_in  = 16'(cem_rng_u32());
    b_in  = 16'(cem_rng_u32());
    if (busy !== 1'b1) fail("busy_o low in the clock after start");
    while (done !== 1'b1 && clock_count - start_clock < 2 * CEM_DIV_CLKS) begin
      @(negedge clk);
      clock_count++;
    end
    n_div++;
    if (clock_count - start_clock != CEM_DIV_CLKS)
      fail($sformatf(
           "(%0d, %0d): done_o %0d clocks after start, due %0d",
           a,
           b,
           clock_count - start_clock,
           CEM_DIV_CLKS
           ));
    else if (qi !== 14'(want_qi) || qq !== 14'(want_qq) || f_out !== 4'(want_f))
      fail($sformatf(
           "(%0d, %0d): q %0d %0d f %0d, model %0d %0d %0d",
           a,
           b,
           qi,
           qq,
           f_out,
           want_qi,
           want_qq,
           want_f
           ));
    repeat (gap) begin
      @(negedge clk);
      clock_count++;
      if (done === 1'b1) fail("done_o without a start");
    end
  endtask

  initial run();

  task automatic run();
    int ext[] = '{
        1,
        -1,
        2,
        -2,
        3,
        -3,
        181,
        -181,
        32767,
        -32767,
        -32768,
        16384,
        -16384,
        23170,
        -23171
    };
    rst_n = 1'b0;
    start = 1'b0;
    n_sq  = '0;
    a_in  = '0;
    b_in  = '0;
    begin
      string names[$];
      ce_tb_pkg::read_cases("ce_unit_div", names);
      cem_rng_seed(cem_seed(names[0]));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    // powers of two and their neighbours, every sign combination
    for (int e = 0; e <= 15; e++) begin
      int p2 = e == 15 ? 32767 : 1 << e;
      for (int sa = -1; sa <= 1; sa += 2)
      for (int sb = -1; sb <= 1; sb += 2) begin
        divide(sa * p2, sb * p2, 0);
        divide(sa * p2, 0, 1);
        divide(0, sb * p2, 0);
        divide(sa * p2, sb, 2);
        divide(sa * (p2 + (e < 15 ? 1 : 0)), sb * (p2 - 1), 0);
      end
    end
    // the largest magnitude (N = 2^31) and the smallest (N = 1, 2)
    divide(-32768, -32768, 0);
    divide(-32768, 0, 0);
    divide(0, -32768, 0);
    divide(32767, 32767, 0);
    foreach (ext[i]) foreach (ext[j]) divide(ext[i], ext[j], cem_rng_range(0, 2));
    // random: uniform over the 16-bit range, and log-uniform magnitudes
    for (int k = 0; k < 6000; k++) begin
      int a, b;
      if (k % 2 == 0) begin
        a = cem_rng_range(-32768, 32767);
        b = cem_rng_range(-32768, 32767);
      end else begin
        int ea = cem_rng_range(0, 15);
        int eb = cem_rng_range(0, 15);
        a = cem_rng_range(-(1 << ea), (1 << ea) - 1);
        b = cem_rng_range(-(1 << eb), (1 << eb) - 1);
      end
      if (a == 0 && b == 0) a = 1;
      divide(a, b, cem_rng_range(0, 3) == 0 ? cem_rng_range(1, 20) : 0);
    end
    // reset in operation: a division cut, no done_o from it, the next one exact
    for (int r = 0; r < 20; r++) begin
      int cut = cem_rng_range(1, CEM_DIV_CLKS - 1);
      @(negedge clk);
      start = 1'b1;
      n_sq  = 32'(1000 * 1000 + 77 * 77);
      a_in  = 16'(1000);
      b_in  = 16'(-77);
      @(negedge clk);
      start = 1'b0;
      repeat (cut - 1) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      repeat (2 * CEM_DIV_CLKS) begin
        @(negedge clk);
        if (done === 1'b1) fail("done_o after a reset cut the division");
      end
      divide(cem_rng_range(-32768, 32767), cem_rng_range(1, 32767), 0);
    end
    $display("ce_unit_div: %0d divisions checked", n_div);
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

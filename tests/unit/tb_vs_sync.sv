// Unit bench of vs_sync, the two-flop synchronizer with its registered rising-edge
// pulse, against a reference model written from the specification (sections
// "Interface" and "Units"): asynchronous changes at random phase, short pulses,
// reset value, reset in operation, outputs moving only on a clock edge or a reset.

module tb_vs_sync;
  import tb_rand_pkg::*;

  localparam int unsigned CLK_PERIOD = 12500;  // 80 MHz in the default 1 ps unit
  localparam int unsigned HALF_PERIOD = CLK_PERIOD / 2;
  localparam longint unsigned FIRST_EDGE = 64'(HALF_PERIOD);  // clk starts low
  localparam longint unsigned PERIOD_TIME = 64'(CLK_PERIOD);
  localparam int unsigned PHASE_MARGIN = 100;  // async changes keep clear of an edge
  localparam longint unsigned RUN_CLOCKS = 200_000;
  localparam int unsigned MAX_LEVEL_CLOCKS = 40;
  localparam int unsigned MAX_ERRORS = 20;
  localparam longint unsigned MAX_TIME = 64'd5_000_000_000;  // 5 ms
  localparam int unsigned MIN_RISE_PULSES = 2000;
  localparam int unsigned MIN_FALLS = 2000;
  localparam int unsigned MIN_SHORT_PULSES = 500;
  localparam int unsigned MIN_RESETS = 50;
  localparam int unsigned MIN_RESET_HIGH = 20;

  logic clk;
  logic rst_n;
  logic async_in;
  logic sync_out;
  logic rise_out;

  vs_sync dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(async_in),
      .sync_o (sync_out),
      .rise_o (rise_out)
  );

  // ---------------------------------------------------------------- random numbers
  tb_rand rng = new(64'h5EED_0000_0000_5C01);

  // ---------------------------------------------------------------- bookkeeping
  longint unsigned clock_count;
  int unsigned n_errors = 0;
  string first_error = "";
  int unsigned n_checks = 0;
  int unsigned n_rise_pulses = 0;  // expected pulses seen on rise_o
  int unsigned n_falls = 0;  // falling sync_o edges with rise_o checked low after them
  int unsigned n_short_pulses = 0;
  int unsigned n_resets = 0;
  int unsigned n_reset_checks = 0;
  int unsigned n_reset_high = 0;  // resets taken with async_i high
  int unsigned n_edge_moves;  // output changes checked against the clock edge

  function automatic void die(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors == 1) first_error = msg;
    $display("ERROR at clock %0d (t=%0t): %s", clock_count, $time, msg);
  endfunction

  // ---------------------------------------------------------------- clock
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    #(MAX_TIME);
    die("global time-out");
  end

  // ---------------------------------------------------------------- reference model
  // The specification's behaviour: sync_o is async_i as sampled two clock edges
  // earlier; rise_o is high for one clock, the clock after sync_o first reads 1.
  // Async changes never sit on an edge, so the sampled value is unambiguous.
  logic model_ff1;
  logic model_sync;
  logic model_sync_prev;
  logic model_rise;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_ff1 <= 1'b0;
      model_sync <= 1'b0;
      model_sync_prev <= 1'b0;
      model_rise <= 1'b0;
    end else begin
      model_rise <= model_sync & ~model_sync_prev;
      model_sync_prev <= model_sync;
      model_sync <= model_ff1;
      model_ff1 <= async_in;
    end
  end

  always @(posedge clk) clock_count <= clock_count + 1;

  // Compare in mid-period, when everything has settled; from the power-on reset on.
  logic checking = 1'b0;
  always @(negedge clk) begin
    if (checking) compare_outputs();
  end

  function automatic void compare_outputs();
    n_checks++;
    if (sync_out !== model_sync) begin
      fail($sformatf("sync_o %b, expected %b", sync_out, model_sync));
    end
    if (rise_out !== model_rise) begin
      fail($sformatf("rise_o %b, expected %b", rise_out, model_rise));
    end
    if (rise_out === 1'b1 && model_rise) n_rise_pulses++;
    if (!model_sync && model_sync_prev && rst_n) n_falls++;
    if (!rst_n) begin
      n_reset_checks++;
      if (sync_out !== 1'b0 || rise_out !== 1'b0) fail("outputs not 0 in reset");
    end
  endfunction

  always @(negedge clk) begin
    if (n_errors >= MAX_ERRORS) die($sformatf("%0d errors, first: %s", n_errors, first_error));
  end

  // Registered outputs move only right at a rising clock edge or on reset assertion.
  longint unsigned last_reset_fall = 0;
  always @(sync_out or rise_out) begin
    if (checking) begin
      n_edge_moves++;
      if (!(rst_n === 1'b0 && $time == last_reset_fall) &&
          (($time < FIRST_EDGE) || (($time - FIRST_EDGE) % PERIOD_TIME != 0))) begin
        fail($sformatf("output changed at t=%0t, not on a clock edge", $time));
      end
    end
  end

  // ---------------------------------------------------------------- stimulus
  // Move async_in to a new value at a random phase of the current clock period.
  task automatic change_async_in(input logic value);
    int unsigned offset;
    @(posedge clk);
    offset = rng.range(PHASE_MARGIN, CLK_PERIOD - PHASE_MARGIN);
    #(offset);
    async_in = value;
  endtask

  task automatic idle_clocks(input int unsigned clocks);
    repeat (clocks) @(posedge clk);
  endtask

  // Reset asserted at a random phase, held a few clocks, released just after
  // the falling clock edge (synchronous release, away from the rising edge).
  task automatic reset_in_operation();
    int unsigned offset;
    @(posedge clk);
    offset = rng.range(PHASE_MARGIN, CLK_PERIOD - PHASE_MARGIN);
    #(offset);
    if (async_in) n_reset_high++;
    rst_n = 1'b0;
    last_reset_fall = $time;
    n_resets++;
    #1;
    n_reset_checks++;
    if (sync_out !== 1'b0 || rise_out !== 1'b0) fail("outputs not 0 right after reset assertion");
    repeat (rng.range(3, 6)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned choice;
    clock_count  = 0;
    n_edge_moves = 0;
    if ($value$plusargs("seed=%d", seed)) rng = new(64'h5EED_0000_0000_0000 | 64'(seed));
    async_in = 1'(rng.next32());
    rst_n = 1'b1;
    // Power-on: the flops start random; reset is asserted before the first edge.
    #(PHASE_MARGIN);
    rst_n = 1'b0;
    last_reset_fall = $time;
    checking = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    n_resets++;

    while (clock_count < RUN_CLOCKS) begin
      choice = rng.range(0, 99);
      if (choice < 55) begin
        // A long level: the synchronized edge and its pulse in full view.
        change_async_in(~async_in);
        idle_clocks(rng.range(3, MAX_LEVEL_CLOCKS));
      end else if (choice < 85) begin
        // A short pulse or glitch of one to three clocks (or less than one).
        change_async_in(~async_in);
        idle_clocks(rng.range(0, 2));
        change_async_in(~async_in);
        n_short_pulses++;
        idle_clocks(rng.range(0, 4));
      end else if (choice < 98) begin
        // Several changes inside one period: only the value at the edge counts.
        int unsigned first_offset;
        int unsigned second_offset;
        @(posedge clk);
        first_offset  = rng.range(PHASE_MARGIN, CLK_PERIOD / 2);
        second_offset = rng.range(first_offset + 1, CLK_PERIOD - PHASE_MARGIN);
        #(first_offset);
        async_in = ~async_in;
        #(second_offset - first_offset);
        async_in = ~async_in;
        n_short_pulses++;
      end else begin
        reset_in_operation();
      end
    end
    // Reset with the input held high: after release the level rises through
    // the synchronizer like any other rising edge.
    while (n_reset_high < MIN_RESET_HIGH) begin
      change_async_in(1'b1);
      idle_clocks(rng.range(0, 5));
      reset_in_operation();
      idle_clocks(rng.range(4, 10));
    end
    idle_clocks(10);

    if (n_errors != 0) die($sformatf("%0d errors, first: %s", n_errors, first_error));
    if (n_rise_pulses < MIN_RISE_PULSES) die($sformatf("only %0d rise pulses", n_rise_pulses));
    if (n_falls < MIN_FALLS) die($sformatf("only %0d falling edges", n_falls));
    if (n_short_pulses < MIN_SHORT_PULSES) die($sformatf("only %0d short pulses", n_short_pulses));
    if (n_resets < MIN_RESETS) die($sformatf("only %0d resets", n_resets));
    if (n_reset_checks == 0 || n_edge_moves == 0) die("reset or edge checks did not run");
    $display("checks: %0d clocks compared, %0d rise pulses, %0d falls, %0d short pulses,",
             n_checks, n_rise_pulses, n_falls, n_short_pulses);
    $display("        %0d resets (%0d with async_i high), %0d output moves on clock edges",
             n_resets, n_reset_high, n_edge_moves);
    $display("TEST PASSED");
    $finish;
  end

endmodule

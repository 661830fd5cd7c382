// Gate-level reset check of a companion block from unknown state (Icarus, -gno-specify),
// on its pins through the generated wrapper gl_dut: every flop and input starts X; from
// the reset on, every control output is known, through idle clocks, random input on
// every pin, a reset in operation and random input again.

`timescale 1ns / 1ps
module tb_gl_reset_pins;
  `include "gl_ports.vh"  // IN_W, OUT_W, CTL_MASK and show_unknown, from the netlist

  localparam real CLK_HALF_NS = 6.25;
  localparam real ASYNC_PHASE_NS = 3.1;  // the reset pin changes inside a clock
  localparam int RESET_CLOCKS = 4;
  localparam int IDLE_CLOCKS = 64;
  localparam int RANDOM_CLOCKS = 3000;
  localparam string SEED_NAME = "tb_gl_reset_pins/stimulus";

  logic                    clk = 1'b0;
  logic                    rst_n = 1'bx;
  logic        [ IN_W-1:0] in_bus = 'x;
  wire         [OUT_W-1:0] out_bus;
  int                      errors = 0;
  int                      checks = 0;
  int unsigned             lfsr;  // the stimulus generator, seeded from SEED_NAME

  always #(CLK_HALF_NS) clk = ~clk;

  gl_dut dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_bus (in_bus),
      .out_bus(out_bus)
  );

  // Every control output known; the first errors name the unknown outputs.
  task automatic check_outputs(input string when);
    checks++;
    if ((^(out_bus & CTL_MASK)) === 1'bx) begin
      errors++;
      if (errors <= 10) begin
        $display("[%0t] ERROR: %s: a control output is unknown", $time, when);
        show_unknown(out_bus);
      end
    end
  endtask

  // The seed of a name is its 32-bit FNV-1a hash, as everywhere in the tests.
  function automatic int unsigned seed_of(input string name);
    int unsigned hash = 32'h811C_9DC5;
    for (int k = 0; k < name.len(); k++) hash = (hash ^ 32'(name[k])) * 32'h0100_0193;
    return hash;
  endfunction

  function automatic logic [IN_W-1:0] random_inputs();
    logic [IN_W-1:0] value;
    for (int k = 0; k < IN_W; k++) begin
      lfsr = lfsr ^ (lfsr << 13);
      lfsr = lfsr ^ (lfsr >> 17);
      lfsr = lfsr ^ (lfsr << 5);
      value[k] = lfsr[0];
    end
    return value;
  endfunction

  // One clock: new inputs at the falling edge, the check in the middle of the clock.
  task automatic tick(input string when, input bit random);
    @(negedge clk);
    in_bus = random ? random_inputs() : '0;
    #(CLK_HALF_NS / 2) check_outputs(when);
  endtask

  // Asynchronous assertion inside a clock, checked at once; synchronous release.
  task automatic apply_reset(input string what);
    @(negedge clk);
    #(ASYNC_PHASE_NS) rst_n = 1'b0;
    #1 check_outputs({what, ": asynchronous reset"});
    repeat (RESET_CLOCKS) tick({what, ": in reset"}, 0);
    @(negedge clk) rst_n = 1'b1;
    repeat (IDLE_CLOCKS) tick({what, ": idle after reset"}, 0);
  endtask

  initial begin
    lfsr = seed_of(SEED_NAME);
    $display("tb_gl_reset_pins: %0d input bits, %0d output bits, seed name %s (0x%08x)", IN_W,
             OUT_W, SEED_NAME, lfsr);
    // Power-up: inputs unknown for a few clocks, then known and idle.
    repeat (3) @(negedge clk);
    in_bus = '0;
    apply_reset("power-up");
    repeat (RANDOM_CLOCKS) tick("random input", 1);
    apply_reset("reset in operation");
    repeat (RANDOM_CLOCKS) tick("random input after the second reset", 1);
    $display("tb_gl_reset_pins: %0d output checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule

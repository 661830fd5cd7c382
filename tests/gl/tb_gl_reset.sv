// Gate-level reset check of volley_sync from unknown state (Icarus, -gno-specify):
// every flop and every input starts X; after rst_n every output must be known and
// at its reset value, and stay known through an arm, a sample stream with a clip
// and an early strobe, stray readout handshakes and a second reset in operation.

`timescale 1ns / 1ps
module tb_gl_reset;
  localparam real CLK_HALF_NS = 6.25;
  localparam real ASYNC_PHASE_NS = 3.1;  // pins that may change at any time, inside a clock
  localparam int RESET_CLOCKS = 4;
  localparam int IDLE_CLOCKS = 64;
  localparam int ARM_HIGH_CLOCKS = 8;
  localparam int CLKS_PER_SAMPLE = 16;
  localparam int STREAM_SAMPLES = 320;  // more than the coarse span L + W = 128
  localparam int CLIP_AT = 200;  // the stream's full-scale sample
  localparam int EARLY_AT = 260;  // a strobe 15 clocks after this sample
  localparam logic [7:0] THRESH = 8'd128;
  localparam string SEED_NAME = "tb_gl_reset/stream";

  logic               clk = 1'b0;
  logic               rst_n = 1'bx;
  logic               smp_valid_i = 1'bx;
  logic        [11:0] smp_i_i = 'x;
  logic        [11:0] smp_q_i = 'x;
  logic               arm_i = 1'bx;
  logic        [ 7:0] thresh_i = 'x;
  logic               ro_next_i = 1'bx;
  logic               det_o;
  logic               sym_start_o;
  logic        [19:0] cfo_o;
  logic               cfo_valid_o;
  logic               frozen_o;
  logic               clip_o;
  logic               overrun_o;
  logic        [ 7:0] ro_data_o;
  logic               ro_valid_o;
  logic               ro_last_o;
  int                 errors = 0;
  int                 checks = 0;
  int unsigned        lfsr;  // the stimulus generator, seeded from SEED_NAME
  logic        [11:0] first_i;  // the I sample of a strobe in the stream
  bit                 early;  // the early strobe of the stream, 15 clocks after a sample

  always #(CLK_HALF_NS) clk = ~clk;

  volley_sync dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .smp_valid_i(smp_valid_i),
      .smp_i_i    (smp_i_i),
      .smp_q_i    (smp_q_i),
      .arm_i      (arm_i),
      .thresh_i   (thresh_i),
      .ro_next_i  (ro_next_i),
      .det_o      (det_o),
      .sym_start_o(sym_start_o),
      .cfo_o      (cfo_o),
      .cfo_valid_o(cfo_valid_o),
      .frozen_o   (frozen_o),
      .clip_o     (clip_o),
      .overrun_o  (overrun_o),
      .ro_data_o  (ro_data_o),
      .ro_valid_o (ro_valid_o),
      .ro_last_o  (ro_last_o)
  );

  // Every output, concatenated; all of them reset to zero (specification, "Interface").
  wire [42:0] outputs = {
    det_o,
    sym_start_o,
    cfo_o,
    cfo_valid_o,
    frozen_o,
    clip_o,
    overrun_o,
    ro_data_o,
    ro_valid_o,
    ro_last_o
  };

  // The ring macro's pins, as the logic drives them: the enable is a control output
  // of the block's logic too; an access must have known controls and address, and a
  // write known data and mask, or the macro's contents are lost silently.
  wire macro_men = dut.\u_ring_ram.u_macro .A_MEN;
  wire [1:0] macro_ctl = {dut.\u_ring_ram.u_macro .A_WEN, dut.\u_ring_ram.u_macro .A_REN};
  wire [10:0] macro_addr = dut.\u_ring_ram.u_macro .A_ADDR;
  wire [127:0] macro_wdata = {dut.\u_ring_ram.u_macro .A_DIN, dut.\u_ring_ram.u_macro .A_BM};

  task automatic error(input string msg);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR: %s", $time, msg);
  endtask

  // Every output known; with at_zero, also at its reset value.
  task automatic check_outputs(input string when, input bit at_zero);
    checks++;
    if ((^outputs) === 1'bx) error($sformatf("%s: an output is unknown: %b", when, outputs));
    else if (at_zero && outputs !== '0)
      error($sformatf("%s: an output is not at its reset value 0: %b", when, outputs));
  endtask

  // Sampled just before the rising edge, where the macro takes its pins.
  task automatic check_macro(input string when, input bit idle);
    if (macro_men !== 1'b0 && macro_men !== 1'b1)
      error($sformatf("%s: ring macro enable A_MEN unknown", when));
    else if (idle && macro_men !== 1'b0) error($sformatf("%s: ring macro enabled", when));
    else if (macro_men === 1'b1) begin
      if ((^{macro_ctl, macro_addr}) === 1'bx)
        error($sformatf("%s: ring access with unknown control or address", when));
      else if (dut.\u_ring_ram.u_macro .A_WEN === 1'b1 && (^macro_wdata) === 1'bx)
        error($sformatf("%s: ring write with unknown data or mask", when));
    end
  endtask

  // Both checks once a clock: outputs in the middle of the clock, the macro's pins
  // just before the rising edge.
  task automatic check_clock(input string when, input bit at_zero, input bit idle);
    @(negedge clk);
    check_outputs(when, at_zero);
    #(CLK_HALF_NS - 0.5);
    check_macro(when, idle);
  endtask

  // The seed of a name is its 32-bit FNV-1a hash, as everywhere in the tests.
  function automatic int unsigned seed_of(input string name);
    int unsigned hash = 32'h811C_9DC5;
    for (int k = 0; k < name.len(); k++) hash = (hash ^ 32'(name[k])) * 32'h0100_0193;
    return hash;
  endfunction

  function automatic logic [11:0] next_value(input int amplitude_bits);
    lfsr = lfsr ^ (lfsr << 13);
    lfsr = lfsr ^ (lfsr >> 17);
    lfsr = lfsr ^ (lfsr << 5);
    return 12'($signed(lfsr[11:0]) >>> (12 - amplitude_bits));
  endfunction

  // Asynchronous assertion inside a clock, outputs at 0 at once; synchronous release.
  task automatic apply_reset(input string what);
    @(negedge clk);
    #(ASYNC_PHASE_NS) rst_n = 1'b0;
    #1 check_outputs({what, ": asynchronous reset"}, 1);
    repeat (RESET_CLOCKS) check_clock({what, ": in reset"}, 1, 1);
    @(negedge clk) rst_n = 1'b1;
    repeat (IDLE_CLOCKS) check_clock({what, ": after reset"}, 1, 1);
  endtask

  // One clock: at the falling edge, a strobe (or junk data with smp_valid_i low)
  // for the next rising edge, then the checks of check_clock.
  task automatic tick(input string when, input bit at_zero, input bit valid,
                      input logic [11:0] sample_i, input logic [11:0] sample_q);
    @(negedge clk);
    smp_valid_i = valid;
    smp_i_i = valid ? sample_i : next_value(12);
    smp_q_i = valid ? sample_q : next_value(12);
    check_outputs(when, at_zero);
    #(CLK_HALF_NS - 0.5);
    check_macro(when, 0);
  endtask

  initial begin
    lfsr = seed_of(SEED_NAME);
    $display("tb_gl_reset: seed name %s (0x%08x)", SEED_NAME, lfsr);
    // Power-up: every input unknown for a few clocks, then known and idle.
    repeat (3) @(negedge clk);
    smp_valid_i = 1'b0;
    smp_i_i = '0;
    smp_q_i = '0;
    arm_i = 1'b0;
    thresh_i = THRESH;
    ro_next_i = 1'b0;
    apply_reset("power-up");

    // Arm: arm_i rises inside a clock; thresh_i stays stable. Nothing can be
    // detected without samples, so every output stays at 0.
    #(ASYNC_PHASE_NS) arm_i = 1'b1;
    repeat (ARM_HIGH_CLOCKS) check_clock("arm", 1, 0);
    #(ASYNC_PHASE_NS) arm_i = 1'b0;
    repeat (IDLE_CLOCKS) check_clock("after arm", 1, 0);

    // A stream of known low-level samples, one full-scale sample and one early
    // strobe: the outputs stay known; clip_o and overrun_o rise and stay (sticky).
    for (int sample_num = 0; sample_num < STREAM_SAMPLES; sample_num++) begin
      if (sample_num == CLIP_AT) first_i = 12'h7FF;
      else first_i = next_value(6);
      tick("sample stream", 0, 1, first_i, next_value(6));
      for (int cycle = 1; cycle < CLKS_PER_SAMPLE; cycle++) begin
        early = sample_num == EARLY_AT && cycle == CLKS_PER_SAMPLE - 1;
        tick("sample stream", 0, early, next_value(6), next_value(6));
      end
      if (sample_num > CLIP_AT && clip_o !== 1'b1) error("clip_o not set by the full-scale sample");
      if (sample_num > EARLY_AT && overrun_o !== 1'b1)
        error("overrun_o not set by the early strobe");
    end
    tick("end of the stream", 0, 0, 0, 0);
    if (ro_valid_o !== 1'b0 || frozen_o !== 1'b0) error("readout or freeze without a frame");

    // Stray readout handshakes: nothing is on offer before a freeze.
    repeat (4) begin
      #(ASYNC_PHASE_NS) ro_next_i = 1'b1;
      repeat (6) check_clock("stray ro_next_i", 0, 0);
      #(ASYNC_PHASE_NS) ro_next_i = 1'b0;
      repeat (6) check_clock("stray ro_next_i", 0, 0);
      if (ro_valid_o !== 1'b0) error("ro_valid_o without frozen_o");
    end

    // Reset in operation, then a second arm and a short stream.
    apply_reset("reset in operation");
    #(ASYNC_PHASE_NS) arm_i = 1'b1;
    repeat (ARM_HIGH_CLOCKS) check_clock("second arm", 1, 0);
    #(ASYNC_PHASE_NS) arm_i = 1'b0;
    repeat (IDLE_CLOCKS) check_clock("after the second arm", 1, 0);
    repeat (IDLE_CLOCKS) begin
      for (int cycle = 0; cycle < CLKS_PER_SAMPLE; cycle++) begin
        tick("second stream", 0, cycle == 0, next_value(6), next_value(6));
      end
    end
    tick("end of the second stream", 0, 0, 0, 0);

    $display("tb_gl_reset: %0d output checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule

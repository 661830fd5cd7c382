// Unit bench of the RAM wrapper ce_ram (chan_est specification, "Schedule", RAM port):
// one access per clock from the request register, executed only with adv high; a write
// sets its half only; a read returns the whole word with its owner in the clock after it
// executes. The word and half mapping is checked through the macro model's array (word =
// bin, table half in bits 63..32, copy half in bits 31..0). Reset in operation.

module tb_ce_ram
  import cem_dpi_pkg::*;
;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;
  localparam int WORDS = 512;

  logic                clk;
  logic                rst_n;
  ce_pkg::ce_ram_req_t req;
  logic                adv;
  ce_pkg::ce_ram_rsp_t rsp;

  ce_ram dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(req),
      .adv_i(adv),
      .rsp_o(rsp)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  int n_errors = 0;
  int n_reads = 0;
  int n_writes = 0;
  // the bench's image: each half, and whether it was written since time 0
  logic [31:0] table_half[WORDS];
  logic [31:0] copy_half[WORDS];
  bit table_known[WORDS];
  bit copy_known[WORDS];
  // a read executed in the last clock: due on rsp_o now
  bit due = 1'b0;
  int due_addr;
  bit due_owner;

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) $display("ERROR at %0t: %s", $time, msg);
  endfunction

  function automatic void check_word(input int word);
    logic [63:0] got = dut.u_macro.store[word];
    if (table_known[word] && got[63:32] !== table_half[word])
      fail($sformatf(
           "macro word %0d bits 63..32 %h, table half %h", word, got[63:32], table_half[word]));
    if (copy_known[word] && got[31:0] !== copy_half[word])
      fail($sformatf("macro word %0d bits 31..0 %h, copy half %h", word, got[31:0], copy_half[word]
           ));
  endfunction

  // One clock: the response due, then the request and adv of this clock.
  task automatic step(input bit valid, input bit write, input bit half, input bit owner,
                      input int addr, input logic [31:0] wdata, input bit adv_now);
    @(negedge clk);
    if (due) begin
      if (rsp.valid !== 1'b1 || rsp.owner !== ce_pkg::ce_owner_e'(due_owner))
        fail($sformatf("read of word %0d: rsp valid %b owner %b", due_addr, rsp.valid, rsp.owner));
      else begin
        if (table_known[due_addr] && rsp.rdata[63:32] !== table_half[due_addr])
          fail($sformatf(
               "read of word %0d: table half %h, due %h",
               due_addr,
               rsp.rdata[63:32],
               table_half[due_addr]
               ));
        if (copy_known[due_addr] && rsp.rdata[31:0] !== copy_half[due_addr])
          fail($sformatf(
               "read of word %0d: copy half %h, due %h",
               due_addr,
               rsp.rdata[31:0],
               copy_half[due_addr]
               ));
      end
      n_reads++;
    end else if (rsp.valid !== 1'b0) fail("rsp_o valid without a read");
    req.valid = valid;
    req.write = write;
    req.half = ce_pkg::ce_half_e'(half);
    req.owner = ce_pkg::ce_owner_e'(owner);
    req.addr = 9'(addr);
    req.wdata = wdata;
    adv = adv_now;
    due = 1'b0;
    if (valid && adv_now) begin
      if (write) begin
        n_writes++;
        if (half) begin
          table_half[addr]  = wdata;
          table_known[addr] = 1'b1;
        end else begin
          copy_half[addr]  = wdata;
          copy_known[addr] = 1'b1;
        end
      end else begin
        due = 1'b1;
        due_addr = addr;
        due_owner = owner;
      end
    end
  endtask

  initial run();

  task automatic run();
    rst_n = 1'b0;
    req   = '0;
    adv   = 1'b1;
    for (int w = 0; w < WORDS; w++) begin
      table_known[w] = 1'b0;
      copy_known[w]  = 1'b0;
    end
    begin
      string names[$];
      ce_tb_pkg::read_cases("ce_unit_ram", names);
      cem_rng_seed(cem_seed(names[0]));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // every word: both halves written, then read back
    for (int w = 0; w < WORDS; w++) begin
      step(1'b1, 1'b1, 1'b1, 1'b1, w, cem_rng_u32(), 1'b1);
      step(1'b1, 1'b1, 1'b0, 1'b0, w, cem_rng_u32(), 1'b1);
    end
    for (int w = 0; w < WORDS; w++) step(1'b1, 1'b0, 1'b0, w % 2 == 1, w, '0, 1'b1);
    step(1'b0, 1'b0, 1'b0, 1'b0, 0, '0, 1'b1);
    for (int w = 0; w < WORDS; w++) check_word(w);
    // random accesses, with adv low in 20 % of the clocks (the request held, nothing
    // executes), reads back to back and right after writes of the same word
    for (int k = 0; k < 100000; k++) begin
      bit valid = cem_rng_range(0, 9) != 0;
      bit write = cem_rng_range(0, 1) == 1;
      int addr = cem_rng_range(0, 3) == 0 ? cem_rng_range(0, 3) : cem_rng_range(0, WORDS - 1);
      bit adv_now = cem_rng_range(0, 4) != 0;
      step(valid, write, cem_rng_range(0, 1) == 1, cem_rng_range(0, 1) == 1, addr, cem_rng_u32(),
           adv_now);
      // adv low holds the request: the same request again until an adv-high clock
      while (!adv_now && valid) begin
        adv_now = cem_rng_range(0, 2) != 0;
        step(valid, write, req.half, req.owner, addr, req.wdata, adv_now);
      end
      if (k % 997 == 0) begin
        // the last write executes at the next edge: one idle clock, then the array
        step(1'b0, 1'b0, 1'b0, 1'b0, 0, '0, 1'b1);
        for (int w = 0; w < WORDS; w++) check_word(w);
      end
    end
    // reset in operation: no response is due after it; the contents stay
    step(1'b1, 1'b0, 1'b0, 1'b0, 5, '0, 1'b1);
    @(negedge clk);
    rst_n = 1'b0;
    due   = 1'b0;
    req   = '0;
    @(negedge clk);
    if (rsp.valid !== 1'b0) fail("rsp_o valid in reset");
    rst_n = 1'b1;
    step(1'b0, 1'b0, 1'b0, 1'b0, 0, '0, 1'b1);
    for (int w = 0; w < WORDS; w++) step(1'b1, 1'b0, 1'b0, 1'b0, w, '0, 1'b1);
    step(1'b0, 1'b0, 1'b0, 1'b0, 0, '0, 1'b1);
    $display("ce_unit_ram: %0d reads and %0d writes checked", n_reads, n_writes);
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

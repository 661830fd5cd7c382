// Unit bench of vs_ring_ram with the behavioral model of the SRAM macro: random
// reads, writes and idle clocks against a bench memory, read data in the clock after
// the read, both lanes, address wrap, random-looking initial contents, and the
// macro's own array seen through a hierarchical reference: word a >> 1, lane a mod 2
// at bits 23..0 or 55..32, every other bit of the macro untouched by a write.

module tb_vs_ring_ram
  import vs_pkg::*;
  import tb_rand_pkg::*;
;

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  localparam int unsigned DEPTH = CFG.depth;
  localparam int unsigned CLK_PERIOD = 12500;  // 80 MHz in the default 1 ps unit
  localparam int unsigned HALF_PERIOD = CLK_PERIOD / 2;
  localparam int unsigned PHASE_MARGIN = 100;
  localparam int unsigned MAX_ERRORS = 20;
  localparam longint unsigned MAX_TIME = 64'd20_000_000_000;  // 20 ms
  localparam int unsigned INIT_READS = 1024;  // unwritten reads, distinct addresses
  localparam int unsigned RANDOM_CLOCKS = 300_000;
  localparam int unsigned WRAP_ZONE = 8;  // addresses either side of DEPTH-1 -> 0
  // The macro's geometry and the ring's mapping onto it (specification, "Units",
  // "The SRAM macro"), written here, not taken from the wrapper.
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned LANE_LSB[2] = '{0, 32};
  localparam int unsigned SWEEP_PERIOD = 97;  // clocks between whole-array compares

  logic        clk;
  logic        rst_n;
  vs_ram_req_t req;
  vs_ram_rsp_t rsp;

  vs_ring_ram #(
      .CFG      (CFG),
      .RAM_REQ_T(vs_ram_req_t),
      .RAM_RSP_T(vs_ram_rsp_t)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(req),
      .rsp_o(rsp)
  );

  // ---------------------------------------------------------------- random numbers
  tb_rand rng = new(64'h5EED_0000_0000_7A41);

  // ---------------------------------------------------------------- bookkeeping
  longint unsigned clock_count = 0;
  int unsigned n_errors = 0;
  string first_error = "";
  int unsigned n_rsp_checks = 0;  // rsp_o.valid compared (every clock)
  int unsigned n_reads_compared = 0;
  int unsigned n_reads_lane[2] = '{0, 0};
  int unsigned n_writes = 0;
  int unsigned n_idle_junk = 0;  // idle clocks with a junk write request under valid = 0
  int unsigned n_read_after_write = 0;  // read of the address written the clock before
  int unsigned n_neighbour_checks = 0;  // read after the other lane of its word was written
  int unsigned n_wrap_reads = 0;  // reads in a sweep crossing DEPTH-1 -> 0
  int unsigned n_reads_after_reset = 0;  // data written before a reset, read after it
  int unsigned n_resets = 0;
  int unsigned n_array_reads = 0;  // read data against the macro's array, written or not
  int unsigned n_array_writes = 0;  // written words checked bit for bit in the array
  int unsigned n_array_sweeps = 0;  // whole-array compares against the bench's image
  int unsigned n_array_unwritten = 0;  // reads of never-written samples checked exactly

  function automatic void die(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors == 1) first_error = msg;
    $display("ERROR at clock %0d: %s", clock_count, msg);
    if (n_errors >= MAX_ERRORS) die($sformatf("%0d errors, first: %s", n_errors, first_error));
  endfunction

  // ---------------------------------------------------------------- clock
  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  initial begin
    #(MAX_TIME);
    die("global time-out");
  end

  // ---------------------------------------------------------------- bench memory
  logic [WORD_W-1:0] model_mem[DEPTH];
  bit model_written[DEPTH];
  // Per address: the write count when it was last written, and the write count
  // when its neighbour lane was last written, to tell a neighbour check.
  longint unsigned model_write_stamp[DEPTH];
  int unsigned written_list[$];
  longint unsigned reset_stamp = 0;  // write count at the last reset

  // The read of the previous clock, answered in this one.
  bit read_pending = 1'b0;
  bit read_compare = 1'b0;
  logic [WORD_W-1:0] read_expect = '0;
  int unsigned read_addr = 0;
  bit last_was_write = 1'b0;
  int unsigned last_write_addr = 0;
  // First-phase observation of unwritten contents.
  logic [WORD_W-1:0] init_data[$];
  // The bench's image of the macro's 2048 x 64 array: its random contents at start,
  // then every write merged into word a >> 1 under the mask of lane a mod 2 only.
  logic [MACRO_BITS-1:0] macro_image[MACRO_WORDS];
  logic [WORD_W-1:0] read_array_expect = '0;
  bit read_array_unwritten = 1'b0;

  function automatic logic [WORD_W-1:0] image_sample(input int unsigned addr);
    return macro_image[addr>>1][LANE_LSB[addr%2]+:WORD_W];
  endfunction

  // The macro's word after a write of wdata at ring address addr: only the 24 bits
  // of its lane change; the padding above each lane and the other lane keep theirs.
  function automatic logic [MACRO_BITS-1:0] image_write(input int unsigned addr,
                                                        input logic [WORD_W-1:0] wdata);
    logic [MACRO_BITS-1:0] word;
    word = macro_image[addr>>1];
    word[LANE_LSB[addr%2]+:WORD_W] = wdata;
    return word;
  endfunction

  task automatic check_array_word(input int unsigned word, input string what);
    logic [MACRO_BITS-1:0] got;
    got = dut.u_macro.store[word];
    if (got !== macro_image[word]) begin
      fail($sformatf(
           "%s: macro word %0d holds %016h, expected %016h", what, word, got, macro_image[word]));
      macro_image[word] = got;  // report a corruption once
    end
  endtask

  task automatic sweep_array(input string what);
    n_array_sweeps++;
    for (int unsigned word = 0; word < MACRO_WORDS; word++) check_array_word(word, what);
  endtask

  // Compare the answer to the read of the previous clock. Called 1 ps after the
  // next request is driven, so an answer that follows the new request fails.
  function automatic void check_response();
    n_rsp_checks++;
    if (rsp.valid !== read_pending) begin
      fail($sformatf(
           "rsp_o.valid %b in the clock after a %s",
           rsp.valid,
           read_pending ? "read" : "write or idle clock"
           ));
    end else if (read_pending && rsp.rdata !== read_array_expect) begin
      fail($sformatf(
           "read of %0d (word %0d, lane %0d): data %06h, the macro's array holds %06h",
           read_addr,
           read_addr >> 1,
           read_addr % 2,
           rsp.rdata,
           read_array_expect
           ));
    end else if (read_pending && read_compare) begin
      n_array_reads++;
      n_reads_compared++;
      n_reads_lane[read_addr%2]++;
      if (rsp.rdata !== read_expect) begin
        fail($sformatf("read of %0d: data %06h, expected %06h", read_addr, rsp.rdata, read_expect));
      end
    end else if (read_pending) begin
      n_array_reads++;
      if (read_array_unwritten) n_array_unwritten++;
      init_data.push_back(rsp.rdata);
    end
  endfunction

  // One clock: drive the request in mid-period, compare the answer to the previous
  // clock's read, and let the edge take the request into the bench memory.
  // compare = 0 collects, without comparing, the data of a read of an unwritten
  // address. Idle clocks carry junk in every field but valid, including a write bit.
  task automatic tick(input bit valid, input bit write, input int unsigned addr,
                      input logic [WORD_W-1:0] wdata, input bit compare);
    if (valid) begin
      req.valid = 1'b1;
      req.write = write;
      req.addr  = ADDR_W'(addr);
      req.wdata = write ? wdata : WORD_W'(rng.next32());
    end else begin
      req.valid = 1'b0;
      req.write = 1'(rng.next32());
      req.addr  = ADDR_W'(rng.next32());
      req.wdata = WORD_W'(rng.next32());
      if (req.write) n_idle_junk++;
    end
    #1;
    check_response();
    @(posedge clk);
    clock_count++;
    read_pending = valid && !write;
    read_compare = compare;
    read_addr = addr;
    if (valid && !write) begin
      read_array_expect = image_sample(addr);
      read_array_unwritten = !model_written[addr];
      if (compare && !model_written[addr])
        die("bench error: compared read of an unwritten address");
      read_expect = model_mem[addr];
      if (compare) begin
        if (last_was_write && last_write_addr == addr) n_read_after_write++;
        if (model_written[addr^1] && model_write_stamp[addr^1] > model_write_stamp[addr]) begin
          n_neighbour_checks++;
        end
        if (model_write_stamp[addr] <= reset_stamp && n_resets > 1) n_reads_after_reset++;
      end
    end
    last_was_write  = valid && write;
    last_write_addr = addr;
    if (valid && write) begin
      n_writes++;
      model_mem[addr] = wdata;
      model_write_stamp[addr] = 64'(n_writes);
      if (!model_written[addr]) written_list.push_back(addr);
      model_written[addr]  = 1'b1;
      macro_image[addr>>1] = image_write(addr, wdata);
    end
    @(negedge clk);
    // the macro's array after the edge: the written word bit for bit, and now and
    // then every word (a write to the wrong word or lane changes another one)
    if (valid && write) begin
      n_array_writes++;
      check_array_word(addr >> 1, $sformatf("write of %06h at %0d", wdata, addr));
    end
    if (clock_count % SWEEP_PERIOD == 0) sweep_array("array compare");
  endtask

  task automatic idle();
    tick(1'b0, 1'b0, 0, '0, 1'b0);
  endtask

  task automatic write(input int unsigned addr, input logic [WORD_W-1:0] wdata);
    tick(1'b1, 1'b1, addr % DEPTH, wdata, 1'b0);
  endtask

  task automatic read(input int unsigned addr);
    tick(1'b1, 1'b0, addr % DEPTH, '0, 1'b1);
  endtask

  function automatic logic [WORD_W-1:0] random_word();
    int unsigned choice;
    choice = rng.range(0, 15);
    case (choice)
      0: return '0;
      1: return '1;
      2: return {WORD_W / 2{2'b01}};
      3: return {WORD_W / 2{2'b10}};
      default: return WORD_W'(rng.next32());
    endcase
  endfunction

  // A written address: mostly a recent one, else any.
  function automatic int unsigned written_address();
    int unsigned count;
    count = written_list.size();
    if (rng.range(0, 3) == 0) return written_list[count-1-rng.range(0, (count>16?16 : count)-1)];
    return written_list[rng.range(0, count-1)];
  endfunction

  // Reset at a random phase for a few idle clocks; the contents are kept (the ring
  // is never cleared) and the response valid is a reset flop.
  task automatic reset_in_operation();
    req.valid = 1'b0;
    #1;
    check_response();
    #(rng.range(PHASE_MARGIN, HALF_PERIOD - PHASE_MARGIN - 1));
    rst_n = 1'b0;
    n_resets++;
    reset_stamp  = 64'(n_writes);
    read_pending = 1'b0;
    #1;
    if (rsp.valid !== 1'b0) fail("rsp_o.valid not 0 right after reset assertion");
    @(posedge clk);
    clock_count++;
    @(negedge clk);
    repeat (rng.range(2, 5)) idle();
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------- phases
  // Unwritten contents: read distinct addresses of both lanes without comparing,
  // then require that they look random: not all one value, mostly distinct, about
  // half the bits set.
  task automatic phase_initial_contents();
    int unsigned order[DEPTH];
    int unsigned ones;
    int unsigned distinct;
    logic [WORD_W-1:0] sorted[$];
    for (int k = 0; k < DEPTH; k++) order[k] = k;
    for (int k = DEPTH - 1; k > 0; k--) begin
      int unsigned other;
      int unsigned swap;
      other = rng.range(0, k) % DEPTH;
      swap = order[k];
      order[k] = order[other];
      order[other] = swap;
    end
    for (int k = 0; k < INIT_READS; k++) begin
      tick(1'b1, 1'b0, order[k], '0, 1'b0);
      if (rng.range(0, 3) == 0) idle();
    end
    idle();
    if (init_data.size() != INIT_READS) die("initial-contents reads not all answered");
    ones = 0;
    foreach (init_data[k]) ones += $countones(init_data[k]);
    sorted = init_data;
    sorted.sort();
    distinct = 1;
    for (int k = 1; k < sorted.size(); k++) if (sorted[k] != sorted[k-1]) distinct++;
    $display("initial contents: %0d reads, %0d distinct values, %0d of %0d bits set", INIT_READS,
             distinct, ones, INIT_READS * WORD_W);
    if (distinct < INIT_READS * 9 / 10) die("initial contents do not look random (few distinct)");
    if (ones < INIT_READS * WORD_W * 45 / 100 || ones > INIT_READS * WORD_W * 55 / 100) begin
      die("initial contents do not look random (bit density)");
    end
  endtask

  // Writes sweeping across the top of the ring into its bottom, then reads back.
  task automatic sweep_across_wrap();
    int unsigned start;
    int unsigned length;
    start  = DEPTH - rng.range(1, WRAP_ZONE);
    length = rng.range(2, 2 * WRAP_ZONE);
    for (int k = 0; k < length; k++) begin
      write(start + k, random_word());
      if (rng.range(0, 3) == 0) idle();
    end
    for (int k = 0; k < length; k++) begin
      read(start + k);
      n_wrap_reads++;
    end
  endtask

  task automatic phase_random(input int unsigned clocks);
    longint unsigned end_clock;
    end_clock = clock_count + 64'(clocks);
    while (clock_count < end_clock) begin
      int unsigned choice;
      int unsigned addr;
      choice = rng.range(0, 999);
      if (choice < 330) begin
        write(rng.next32(), random_word());
      end else if (choice < 450) begin
        // The neighbour lane of a written sample, then the sample itself.
        addr = written_address();
        write(addr ^ 1, random_word());
        if (rng.range(0, 1) == 1) idle();
        read(addr);
      end else if (choice < 520) begin
        // Read in the clock right after the write.
        addr = rng.next32();
        write(addr, random_word());
        read(addr);
      end else if (choice < 820) begin
        read(written_address());
      end else if (choice < 990) begin
        repeat (rng.range(1, 4)) idle();
      end else if (choice < 999) begin
        sweep_across_wrap();
      end else begin
        reset_in_operation();
      end
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = new(64'h5EED_0000_0000_0000 | 64'(seed));
    foreach (model_written[k]) begin
      model_written[k] = 1'b0;
      model_write_stamp[k] = 0;
      model_mem[k] = '0;
    end
    req   = '0;
    rst_n = 1'b0;
    @(negedge clk);
    // the macro's power-up contents as the bench's starting image
    for (int unsigned word = 0; word < MACRO_WORDS; word++)
    macro_image[word] = dut.u_macro.store[word];
    repeat (4) begin
      idle();
      if (rsp.valid !== 1'b0) fail("rsp_o.valid not 0 in reset");
    end
    rst_n = 1'b1;
    n_resets++;

    phase_initial_contents();
    // Fill both lanes of some words, then the random mix.
    repeat (256) write(rng.next32(), random_word());
    repeat (20) sweep_across_wrap();
    phase_random(RANDOM_CLOCKS);
    // Everything written is still there.
    foreach (written_list[k]) read(written_list[k]);
    idle();
    sweep_array("final array compare");

    if (n_errors != 0) die($sformatf("%0d errors, first: %s", n_errors, first_error));
    if (n_reads_lane[0] < 1000 || n_reads_lane[1] < 1000) die("both lanes not exercised");
    if (n_neighbour_checks < 1000 || n_read_after_write < 1000)
      die("neighbour or read-after-write cases not exercised");
    if (n_wrap_reads < 100 || n_idle_junk < 1000) die("wrap or idle cases not exercised");
    if (n_resets < 5 || n_reads_after_reset < 100) die("reset in operation not exercised");
    if (written_list.size() < DEPTH * 9 / 10) die("too few addresses written");
    if (n_array_reads < 100_000 || n_array_unwritten < INIT_READS || n_array_writes < 100_000 ||
        n_array_sweeps < 1000)
      die("the macro's array was not checked enough");
    $display(
        "checks: %0d response clocks, %0d reads compared (lane 0 %0d, lane 1 %0d), %0d writes,",
        n_rsp_checks, n_reads_compared, n_reads_lane[0], n_reads_lane[1], n_writes);
    $display("        %0d neighbour-lane, %0d read-after-write, %0d wrap-sweep reads,",
             n_neighbour_checks, n_read_after_write, n_wrap_reads);
    $display("        %0d junk idle requests, %0d resets, %0d reads of data from before a reset,",
             n_idle_junk, n_resets, n_reads_after_reset);
    $display("        %0d of %0d addresses written", written_list.size(), DEPTH);
    $display("        macro array: %0d reads (%0d never written), %0d written words, %0d sweeps",
             n_array_reads, n_array_unwritten, n_array_writes, n_array_sweeps);
    $display("TEST PASSED");
    $finish;
  end

endmodule

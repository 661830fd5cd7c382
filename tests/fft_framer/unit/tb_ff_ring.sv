// Unit bench of ff_ring_ram with the behavioral macro model (fft_framer specification,
// "Lookback ring"): random reads, writes and idle clocks against a bench memory, both
// lanes, address wrap, reset in operation; the macro's array seen through a hierarchical
// reference (sample a in word a >> 1, lane 0 at bits 23..0, lane 1 at bits 55..32), so a
// swapped lane or a permuted word fails; unwritten random contents are never compared.

module tb_ff_ring;
  import ff_pkg::*;
  import ffm_dpi_pkg::*;
  import ff_tb_pkg::*;

  localparam ff_cfg_t CFG = FF_CFG_DEFAULT;
  localparam int DEPTH = int'(CFG.ring_depth);
  localparam int WORDS = DEPTH / 2;
  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 20;
  localparam longint MAX_CLOCKS = 64'd2_000_000;
  localparam int RANDOM_CLOCKS = 400_000;
  localparam int LANE_LSB[2] = '{0, 32};
  localparam int PAD_LSB[2] = '{24, 56};
  localparam int SWEEP_PERIOD = 113;

  logic         clk;
  logic         rst_n;
  ff_ring_req_t req;
  ff_ring_rsp_t rsp;

  ff_ring_ram #(
      .CFG       (CFG),
      .RING_REQ_T(ff_ring_req_t),
      .RING_RSP_T(ff_ring_rsp_t)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(req),
      .rsp_o(rsp)
  );

  longint clock_count = 0;
  int errors = 0;
  // bench memory of samples and the bench's image of the macro's array
  logic [SMP_WORD_W-1:0] mem[DEPTH];
  bit written[DEPTH];
  int written_list[$];
  logic [63:0] image[WORDS];
  // the read of the previous clock
  bit read_pending = 1'b0;
  int read_addr = 0;
  // figures
  int n_reads = 0;
  int n_lane_checks[2] = '{0, 0};
  int n_unwritten_lanes = 0;
  int n_writes = 0;
  int n_wrap = 0;
  int n_resets = 0;
  int n_read_after_write = 0;
  int n_sweeps = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_REPORTED) $display("ERROR at clock %0d: %s", clock_count, msg);
  endfunction

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  always @(posedge clk) begin
    if (clock_count > MAX_CLOCKS) begin
      $display("TEST FAILED: watchdog, %0d clocks", clock_count);
      $fatal(1, "watchdog");
    end
  end

  // A written word of the array: the sample's 24 bits at its lane; the other lane and
  // its padding untouched; the padding of the written lane zero or untouched (the
  // specification writes it as zero under the lane's mask, or masks it off).
  task automatic check_word(input int word, input string what);
    logic [63:0] got;
    got = dut.u_macro.store[word];
    for (int lane = 0; lane < 2; lane++) begin
      if (got[LANE_LSB[lane]+:SMP_WORD_W] !== image[word][LANE_LSB[lane]+:SMP_WORD_W])
        fail($sformatf(
             "%s: word %0d lane %0d holds %06h, expected %06h",
             what,
             word,
             lane,
             got[LANE_LSB[lane]+:SMP_WORD_W],
             image[word][LANE_LSB[lane]+:SMP_WORD_W]
             ));
      if (got[PAD_LSB[lane]+:8] !== image[word][PAD_LSB[lane]+:8] && got[PAD_LSB[lane]+:8] !== 8'h00)
        fail($sformatf(
             "%s: word %0d padding of lane %0d holds %02h", what, word, lane, got[PAD_LSB[lane]+:8]
             ));
    end
    image[word] = got;  // report a corruption once
  endtask

  task automatic sweep(input string what);
    n_sweeps++;
    for (int word = 0; word < WORDS; word++) check_word(word, what);
  endtask

  // The answer to the previous clock's read: both lanes of its word, the written ones
  // against the bench memory, every lane against the array.
  function automatic void check_response();
    if (rsp.valid !== read_pending) begin
      fail($sformatf("rsp_o.valid %b, a read in the previous clock: %b", rsp.valid, read_pending));
      return;
    end
    if (!read_pending) return;
    n_reads++;
    for (int lane = 0; lane < 2; lane++) begin
      int addr = (read_addr & ~1) | lane;
      logic [SMP_WORD_W-1:0] got = rsp.rdata[lane*SMP_WORD_W+:SMP_WORD_W];
      if (written[addr]) begin
        n_lane_checks[lane]++;
        if (got !== mem[addr])
          fail($sformatf(
               "read of %0d: lane %0d (sample %0d) %06h, expected %06h",
               read_addr,
               lane,
               addr,
               got,
               mem[addr]
               ));
      end else begin
        n_unwritten_lanes++;
        if (got !== image[addr>>1][LANE_LSB[lane]+:SMP_WORD_W])
          fail($sformatf(
               "read of %0d: unwritten lane %0d %06h, the array holds %06h",
               read_addr,
               lane,
               got,
               image[addr>>1][LANE_LSB[lane]+:SMP_WORD_W]
               ));
      end
    end
  endfunction

  // One clock; idle clocks carry junk in every field but valid.
  task automatic tick(input bit valid, input bit wr, input int addr, input logic [23:0] wdata);
    addr = addr % DEPTH;
    req.valid = valid;
    req.write = valid ? wr : 1'(ffm_rng_u32());
    req.addr = valid ? RING_AW'(addr) : RING_AW'(ffm_rng_u32());
    req.wdata = (valid && wr) ? wdata : SMP_WORD_W'(ffm_rng_u32());
    #1;
    check_response();
    @(posedge clk);
    clock_count++;
    if (valid && !wr && read_pending && written_list.size() > 0 &&
        written_list[written_list.size()-1] == addr)
      n_read_after_write++;
    read_pending = valid && !wr;
    read_addr = addr;
    if (valid && wr) begin
      n_writes++;
      mem[addr] = wdata;
      if (!written[addr]) written_list.push_back(addr);
      written[addr] = 1'b1;
      image[addr>>1][LANE_LSB[addr%2]+:SMP_WORD_W] = wdata;
    end
    @(negedge clk);
    if (valid && wr) check_word(addr >> 1, $sformatf("write of %06h at %0d", wdata, addr));
    if (clock_count % SWEEP_PERIOD == 0) sweep("array sweep");
  endtask

  function automatic logic [23:0] word24();
    case (ffm_rng_range(
        0, 7
    ))
      0: return '0;
      1: return '1;
      2: return 24'h555555;
      default: return SMP_WORD_W'(ffm_rng_u32());
    endcase
  endfunction

  function automatic int old_addr();
    int count = written_list.size();
    if (ffm_rng_range(0, 2) == 0)
      return written_list[count-1-ffm_rng_range(0, count>8?7 : count-1)];
    return written_list[ffm_rng_range(0, count-1)];
  endfunction

  task automatic reset_in_operation();
    req.valid = 1'b0;
    #1;
    check_response();
    #(ffm_rng_range(1, 3));
    rst_n = 1'b0;
    read_pending = 1'b0;
    #1;
    if (rsp.valid !== 1'b0) fail("rsp_o.valid not 0 in reset");
    repeat (ffm_rng_range(
        1, 4
    )) begin
      @(negedge clk);
      clock_count++;
    end
    rst_n = 1'b1;
    n_resets++;
  endtask

  initial begin
    string names[$];
    int first_unwritten_seen;
    read_cases("ff_unit_ring", names);
    ffm_rng_seed(ffm_seed(names[0]));
    $display("seed name %s", names[0]);
    foreach (written[a]) written[a] = 1'b0;
    req   = '0;
    rst_n = 1'b0;
    @(negedge clk);
    for (int word = 0; word < WORDS; word++) image[word] = dut.u_macro.store[word];
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // unwritten contents: reads return the array's random data (never compared with a
    // sample), and they are not one constant value
    first_unwritten_seen = 0;
    for (int k = 0; k < 64; k++) tick(1'b1, 1'b0, ffm_rng_range(0, DEPTH - 1), '0);
    begin
      int ones;
      ones = 0;
      for (int word = 0; word < WORDS; word++) ones += $countones(image[word]);
      $display("array at start: %0d of %0d bits set", ones, WORDS * 64);
      if (ones < WORDS * 64 * 45 / 100 || ones > WORDS * 64 * 55 / 100)
        fail("initial array contents do not look random");
    end
    // every address once, lane by lane in random order, then a read of each word
    for (int addr = 0; addr < DEPTH; addr += 2) begin
      int lane;
      lane = ffm_rng_range(0, 1);
      tick(1'b1, 1'b1, addr + lane, word24());
      tick(1'b1, 1'b0, addr + lane, '0);  // the other lane still unwritten
      tick(1'b1, 1'b1, addr + 1 - lane, word24());
    end
    // sequential writes across the wrap as the loader does it, interleaved reads
    for (int k = 0; k < 3 * DEPTH; k++) begin
      int addr;
      addr = (DEPTH - 40 + k) % DEPTH;
      tick(1'b1, 1'b1, addr, word24());
      if (addr < 40 || addr > DEPTH - 40) n_wrap++;
      repeat (ffm_rng_range(
          0, 3
      ))
      tick(1'b1, 1'b0, (addr - ffm_rng_range(0, 2000) + DEPTH) % DEPTH, '0);
    end
    // random mix
    repeat (RANDOM_CLOCKS) begin
      int choice;
      int addr;
      choice = ffm_rng_range(0, 999);
      if (choice < 300) tick(1'b1, 1'b1, ffm_rng_range(0, DEPTH - 1), word24());
      else if (choice < 400) begin
        addr = old_addr();
        tick(1'b1, 1'b1, addr ^ 1, word24());  // the neighbour lane
        tick(1'b1, 1'b0, addr, '0);
      end else if (choice < 470) begin
        addr = ffm_rng_range(0, DEPTH - 1);
        tick(1'b1, 1'b1, addr, word24());
        tick(1'b1, 1'b0, addr, '0);  // the clock right after the write
      end else if (choice < 800) tick(1'b1, 1'b0, old_addr(), '0);
      else if (choice < 999) repeat (ffm_rng_range(1, 3)) tick(1'b0, 1'b0, 0, '0);
      else reset_in_operation();
    end
    reset_in_operation();
    foreach (written_list[k]) tick(1'b1, 1'b0, written_list[k], '0);
    tick(1'b0, 1'b0, 0, '0);
    sweep("final sweep");
    $display("reads %0d (lane checks %0d / %0d, unwritten lanes %0d), writes %0d, wrap %0d,",
             n_reads, n_lane_checks[0], n_lane_checks[1], n_unwritten_lanes, n_writes, n_wrap);
    $display("read right after its write %0d, resets %0d, array sweeps %0d", n_read_after_write,
             n_resets, n_sweeps);
    if (n_unwritten_lanes < 1000 || n_lane_checks[0] < 10000 || n_lane_checks[1] < 10000 ||
        n_resets < 2 || n_read_after_write < 1000)
      fail("coverage of the directed cases not reached");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

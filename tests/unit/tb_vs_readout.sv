// Unit bench of vs_readout: random headers and ring images behind a bench ring with
// random grant delays, hosts of several speeds at random phase, every byte against
// the specification's byte map (section "Readout"), the four-phase handshake rules,
// abort by arm, reset in operation and the idle state after the last byte. A clock-
// exact reference of the handshake and the ring reads predicts ro_data_o, ro_valid_o,
// ro_last_o and rd_req_o in every clock.

module tb_vs_readout
  import vs_pkg::*;
  import tb_rand_pkg::*;
;

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  localparam int unsigned DEPTH = CFG.depth;
  localparam int unsigned CLK_PERIOD = 12500;  // 80 MHz in the default 1 ps unit
  localparam int unsigned HALF_PERIOD = CLK_PERIOD / 2;
  localparam int unsigned PHASE_MARGIN = 200;
  localparam int unsigned MAX_ERRORS = 20;
  localparam longint unsigned MAX_TIME = 64'd200_000_000_000;  // 200 ms
  localparam int unsigned SAMPLE_BYTES = 3;
  localparam int unsigned RSP_LATENCY = 2;  // data two clocks after the grant
  localparam int unsigned MAX_READY_LOW = 20;  // longest grant delay of the bench ring
  localparam int unsigned STALL_BOUND = MAX_READY_LOW + 60;  // block's fetch of a byte
  localparam int unsigned DROP_BOUND = 8;  // block's reaction to a rising ro_next
  localparam int unsigned DONE_SETTLE = 3;  // data and last back to 0 after the last byte
  localparam int unsigned SPURIOUS_GUARD = 10;  // clocks between the last spurious pulse
                                                // and a rising frozen_i
  localparam int unsigned HDR_BITS = $bits(vs_hdr_t);
  // The byte map's constants as the specification states them.
  localparam int unsigned SPEC_HDR_LEN = 33;
  localparam logic [7:0] SPEC_FORMAT_ID = 8'h02;

  typedef enum int {
    HOST_FAST,
    HOST_SLOW,
    HOST_IRREGULAR
  } host_mode_e;

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTY
  } ready_mode_e;

  typedef enum int {
    END_COMPLETE,
    END_ARM,
    END_RESET
  } end_kind_e;

  typedef enum int {
    HOST_WAIT_VALID,
    HOST_RAISE_WAIT,
    HOST_WAIT_LOW,
    HOST_DROP_WAIT,
    HOST_SPURIOUS
  } host_state_e;

  logic             clk;
  logic             rst_n;
  logic             arm_pulse;
  logic             frozen;
  vs_hdr_t          hdr;
  logic             ro_next;
  logic             rd_ready;
  vs_rd_rsp_t       rd_rsp;
  vs_rd_req_t       rd_req;
  logic       [7:0] ro_data;
  logic             ro_valid;
  logic             ro_last;

  vs_readout #(
      .CFG     (CFG),
      .HDR_T   (vs_hdr_t),
      .RD_REQ_T(vs_rd_req_t),
      .RD_RSP_T(vs_rd_rsp_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .arm_i     (arm_pulse),
      .frozen_i  (frozen),
      .hdr_i     (hdr),
      .ro_next_i (ro_next),
      .rd_ready_i(rd_ready),
      .rd_rsp_i  (rd_rsp),
      .rd_req_o  (rd_req),
      .ro_data_o (ro_data),
      .ro_valid_o(ro_valid),
      .ro_last_o (ro_last)
  );

  // ---------------------------------------------------------------- random numbers
  tb_rand rng = new(64'h5EED_0000_0000_4E0D);

  // ---------------------------------------------------------------- bookkeeping
  longint unsigned clock_count = 0;
  int unsigned n_errors = 0;
  string first_error = "";
  longint unsigned n_clock_checks = 0;
  int unsigned n_byte_checks = 0;
  int unsigned n_last_checks = 0;  // bytes presented with ro_last_o set, all expected
  int unsigned n_stable_checks = 0;
  int unsigned n_rise_checks = 0;  // valid rises checked against ro_next low
  int unsigned n_fall_checks = 0;  // valid falls checked against a host take
  int unsigned n_done_checks = 0;  // idle clocks after the last byte
  int unsigned n_grant_checks = 0;
  int unsigned n_complete[3] = '{0, 0, 0};  // streams completed per host mode
  int unsigned n_complete_small = 0;  // streams with N_CAP <= 3
  int unsigned n_complete_full = 0;  // streams with N_CAP = depth
  int unsigned n_aborts = 0;
  int unsigned n_aborts_valid_high = 0;  // arm pulse while a byte was valid
  int unsigned n_aborts_at_last = 0;  // arm pulse while the last byte was valid
  int unsigned n_abort_checks = 0;
  int unsigned n_resets = 0;
  int unsigned n_spurious = 0;  // ro_next pulses while ro_valid_o low and no byte due
  int unsigned n_negative_cfo = 0;
  int unsigned n_header_wraps = 0;  // completed captures crossing address depth-1 -> 0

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

  // ro_next and rst_n as the block samples them at each rising edge.
  logic next_at_edge;
  logic rst_at_edge;
  always @(posedge clk) begin
    next_at_edge <= ro_next;
    rst_at_edge  <= rst_n;
  end

  // ---------------------------------------------------------------- capture state
  vs_hdr_t capture_hdr;
  logic [WORD_W-1:0] ring_image[DEPTH];
  logic [7:0] expect_bytes[$];
  bit stream_active = 1'b0;  // a capture is frozen and its stream is expected
  bit stream_done = 1'b0;  // the byte with ro_last_o was taken
  int unsigned bytes_presented = 0;
  int unsigned bytes_taken = 0;
  int unsigned stream_grants = 0;
  longint unsigned done_clock = 0;
  host_mode_e host_mode = HOST_FAST;
  ready_mode_e ready_mode = READY_ALWAYS;
  bit spurious_ok = 1'b0;
  int unsigned ready_run = 0;
  bit ready_level = 1'b1;

  // Inputs of the clock being driven.
  bit drive_arm = 1'b0;
  bit drive_frozen = 1'b0;
  bit prev_arm = 1'b0;
  // Outputs of the previous clock.
  logic prev_valid = 1'b0;
  logic [7:0] prev_data = '0;
  logic prev_last = 1'b0;
  int unsigned valid_next_high_clocks = 0;
  int unsigned stall_clocks = 0;

  // Responses scheduled for the next clocks (index 0 = the clock being driven).
  bit rsp_valid_pipe[RSP_LATENCY];
  logic [WORD_W-1:0] rsp_data_pipe[RSP_LATENCY];

  // ---------------------------------------------------------------- byte map
  // The specification's header, then the samples oldest first, low byte first.
  function automatic void build_stream(input vs_hdr_t header);
    logic [7:0] head[SPEC_HDR_LEN];
    logic [15:0] n_cap16;
    logic [23:0] cfo24;
    logic [7:0] check;
    n_cap16 = 16'(header.n_cap);
    cfo24 = {{(24 - CFO_W) {header.cfo[CFO_W-1]}}, header.cfo};
    head[0] = SPEC_FORMAT_ID;
    head[1] = {4'b0000, header.short_cap, header.edge_rej, header.overrun, header.clip};
    {head[3], head[2]} = n_cap16;
    {head[5], head[4]} = header.b_pos;
    {head[7], head[6]} = header.p_pos;
    {head[9], head[8]} = header.thc;
    {head[11], head[10]} = header.thf;
    {head[13], head[12]} = header.thr;
    {head[16], head[15], head[14]} = cfo24;
    {head[20], head[19], head[18], head[17]} = header.cmag;
    {head[24], head[23], head[22], head[21]} = header.cr;
    {head[28], head[27], head[26], head[25]} = header.fmag;
    head[29] = header.n_timeout;
    head[30] = header.n_reject;
    head[31] = header.n_edge;
    check = '0;
    for (int k = 0; k < SPEC_HDR_LEN - 1; k++) check ^= head[k];
    head[SPEC_HDR_LEN-1] = check;
    expect_bytes.delete();
    for (int k = 0; k < SPEC_HDR_LEN; k++) expect_bytes.push_back(head[k]);
    for (int k = 0; k < int'(header.n_cap); k++) begin
      logic [WORD_W-1:0] word;
      word = ring_image[(int'(header.first_addr)+k)%DEPTH];
      for (int b = 0; b < SAMPLE_BYTES; b++) expect_bytes.push_back(word[8*b+:8]);
    end
  endfunction

  function automatic vs_hdr_t junk_header();
    logic [HDR_BITS-1:0] bits;
    for (int k = 0; k < HDR_BITS; k += 32) bits[k+:32] = rng.next32();
    return vs_hdr_t'(bits);
  endfunction

  function automatic vs_hdr_t random_header(input int unsigned n_cap);
    vs_hdr_t header;
    header = junk_header();
    header.n_cap = NCAP_W'(n_cap);
    header.short_cap = n_cap < DEPTH;
    // Mostly near the wrap, so that the capture crosses depth-1 -> 0.
    if (rng.range(0, 3) != 0) header.first_addr = ADDR_W'(DEPTH - rng.range(1, n_cap));
    return header;
  endfunction

  // ---------------------------------------------------------------- exact reference
  // The handshake and the ring reads clock by clock (specification, "Readout", its
  // timing diagram, and "Units", "The SRAM macro"). A clock's outputs follow from the
  // inputs of the clock before, as the block's flops see them at the edge between:
  // * frozen_i first high in clock F: header byte 0 on ro_data_o from F+1, and the
  //   read of sample 0 requested from F+1;
  // * a byte set in clock d: ro_valid_o high from the clock after the first clock
  //   c >= d with sync_next low in c;
  // * the rising edge of sync_next (high in clock r, low in r-1) while ro_valid_o is
  //   high: ro_valid_o low from r+1, and the next byte on ro_data_o from r+1 if it is
  //   a header byte, byte 1 or 2 of a sample, or byte 0 of a sample whose word is in
  //   the readout's capture register; after the last byte all three outputs are 0;
  // * a ring answer in clock w (two clocks after the grant g) is in the capture
  //   register from w+1; a byte 0 waiting for it is on ro_data_o from w+2 = g+4;
  // * the read of sample k+1 is requested from the clock in which byte 2 of sample k
  //   appears on ro_data_o; a request is held until granted and low from the clock
  //   after its grant;
  // * an arm pulse in clock a: every output 0 and no request from a+1; an answer to a
  //   read granted before it is not used.
  typedef enum int {
    REF_IDLE,
    REF_SETUP,  // byte on ro_data_o, valid waits for sync_next low
    REF_VALID,  // valid high, waiting for the rising edge
    REF_FETCH,  // byte taken, the next waits for its sample word
    REF_DONE
  } ref_phase_e;

  ref_phase_e ref_phase = REF_IDLE;
  bit ref_valid = 1'b0;
  logic [7:0] ref_data = '0;
  bit ref_last = 1'b0;
  bit ref_rd_valid = 1'b0;
  int unsigned ref_rd_addr = 0;
  bit ref_rd_wait = 1'b0;
  bit ref_word_have = 1'b0;
  logic [WORD_W-1:0] ref_word = '0;
  int unsigned ref_byte = 0;  // stream index of the byte on ro_data_o
  int unsigned ref_total = 0;
  int unsigned ref_first = 0;
  int unsigned ref_n_cap = 0;
  bit ref_next_prev = 1'b0;  // sync_next of the clock before
  // inputs of the previous clock, as driven
  bit in_frozen = 1'b0;
  bit in_arm = 1'b0;
  bit in_ready = 1'b0;
  bit in_rsp_valid = 1'b0;
  logic [WORD_W-1:0] in_rsp_data = '0;
  // exact checks and the latencies they covered
  longint unsigned n_exact_checks = 0;
  int unsigned n_exact_first = 0;  // byte 0 in the clock after frozen_i rose
  int unsigned n_exact_rise = 0;
  int unsigned n_exact_rise_late = 0;  // valid rise delayed by a high sync_next
  int unsigned n_exact_drop = 0;
  int unsigned n_exact_load_now = 0;  // next byte with the valid drop
  int unsigned n_exact_load_word = 0;  // next byte after waiting for the ring
  int unsigned n_exact_req = 0;  // requests raised
  int unsigned n_exact_req_held = 0;  // clocks a request waited for its grant
  int unsigned n_exact_abort = 0;

  function automatic bit ref_byte_ready(input int unsigned index);
    if (index < SPEC_HDR_LEN) return 1'b1;
    if ((index - SPEC_HDR_LEN) % SAMPLE_BYTES != 0) return 1'b1;
    return ref_word_have;
  endfunction

  function automatic logic [7:0] ref_byte_value(input int unsigned index);
    int unsigned lane;
    if (index < SPEC_HDR_LEN) return expect_bytes[index];
    lane = (index - SPEC_HDR_LEN) % SAMPLE_BYTES;
    return ref_word[8*lane+:8];
  endfunction

  function automatic void ref_reset();
    ref_phase = REF_IDLE;
    ref_valid = 1'b0;
    ref_data = '0;
    ref_last = 1'b0;
    ref_rd_valid = 1'b0;
    ref_rd_wait = 1'b0;
    ref_word_have = 1'b0;
    ref_next_prev = 1'b0;
  endfunction

  // One edge: the state of the clock after, from the inputs of the clock before and
  // sync_next as sampled at the edge.
  function automatic void ref_step(input bit sync_next);
    bit rise;
    bit grant;
    bit word_have;
    bit rd_wait;
    bit rd_valid;
    int unsigned next_byte;
    bit dropped;
    dropped = 1'b0;
    rise = sync_next && !ref_next_prev;
    ref_next_prev = sync_next;
    grant = ref_rd_valid && in_ready;
    if (ref_rd_valid && !in_ready && in_frozen && !in_arm) n_exact_req_held++;
    if (in_arm || !in_frozen) begin
      if (in_arm && ref_phase != REF_IDLE) n_exact_abort++;
      ref_phase = REF_IDLE;
      ref_valid = 1'b0;
      ref_data = '0;
      ref_last = 1'b0;
      ref_rd_valid = 1'b0;
      ref_rd_wait = 1'b0;
      ref_word_have = 1'b0;
      return;
    end
    word_have = ref_word_have;
    rd_wait   = ref_rd_wait;
    rd_valid  = ref_rd_valid;
    if (grant) begin
      rd_valid = 1'b0;
      rd_wait  = 1'b1;
    end
    if (ref_rd_wait && in_rsp_valid) begin
      word_have = 1'b1;
      ref_word  = in_rsp_data;
      rd_wait   = 1'b0;
    end
    next_byte = ref_byte + 1;
    case (ref_phase)
      REF_IDLE: begin
        ref_total = expect_bytes.size();
        ref_first = int'(capture_hdr.first_addr);
        ref_n_cap = int'(capture_hdr.n_cap);
        ref_byte  = 0;
        ref_data  = ref_byte_value(0);
        ref_last  = (ref_total == 1);
        ref_phase = REF_SETUP;
        word_have = 1'b0;
        if (ref_n_cap > 0) begin
          rd_valid = 1'b1;
          ref_rd_addr = ref_first;
          n_exact_req++;
        end
        n_exact_first++;
      end
      REF_SETUP: begin
        if (!sync_next) begin
          ref_valid = 1'b1;
          ref_phase = REF_VALID;
        end else begin
          n_exact_rise_late++;
        end
      end
      REF_VALID: begin
        if (rise) begin
          ref_valid = 1'b0;
          dropped   = 1'b1;
          n_exact_drop++;
          if (ref_last) begin
            ref_phase = REF_DONE;
            ref_data  = '0;
            ref_last  = 1'b0;
          end else begin
            ref_phase = REF_FETCH;
          end
        end
      end
      default: ;
    endcase
    // the next byte: with the drop if it is there, else as soon as its word is
    if (ref_phase == REF_FETCH && next_byte < ref_total && ref_byte_ready(next_byte)) begin
      if (dropped) n_exact_load_now++;
      else n_exact_load_word++;
      ref_byte  = next_byte;
      ref_data  = ref_byte_value(next_byte);
      ref_last  = (next_byte == ref_total - 1);
      ref_phase = REF_SETUP;
      if (next_byte >= SPEC_HDR_LEN && (next_byte - SPEC_HDR_LEN) % SAMPLE_BYTES == SAMPLE_BYTES - 1) begin
        word_have = 1'b0;
        if ((next_byte - SPEC_HDR_LEN) / SAMPLE_BYTES + 1 < ref_n_cap) begin
          rd_valid = 1'b1;
          ref_rd_addr = (ref_first + (next_byte - SPEC_HDR_LEN) / SAMPLE_BYTES + 1) % DEPTH;
          n_exact_req++;
        end
      end
    end
    ref_word_have = word_have;
    ref_rd_wait   = rd_wait;
    ref_rd_valid  = rd_valid;
  endfunction

  // The outputs of this clock against the reference, exactly.
  function automatic void ref_check(input logic valid, input logic [7:0] data, input logic last);
    n_exact_checks++;
    if (valid !== ref_valid || data !== ref_data || last !== ref_last) begin
      fail($sformatf(
           "ro_valid_o/ro_data_o/ro_last_o %b/%02h/%b, expected %b/%02h/%b (byte %0d, phase %s)",
           valid,
           data,
           last,
           ref_valid,
           ref_data,
           ref_last,
           ref_byte,
           ref_phase.name()
           ));
    end
    if (rd_req.valid !== ref_rd_valid || (ref_rd_valid && int'(rd_req.addr) != ref_rd_addr)) begin
      fail($sformatf(
           "rd_req_o valid %b addr %0d, expected valid %b addr %0d",
           rd_req.valid,
           rd_req.addr,
           ref_rd_valid,
           ref_rd_addr
           ));
    end
    if (valid && !prev_valid && ref_valid) n_exact_rise++;
  endfunction

  // ---------------------------------------------------------------- one clock
  // Drive this clock's inputs in mid-period, sample the outputs 1 ps later, check
  // them, and serve a grant of this clock RSP_LATENCY clocks later.
  task automatic tick();
    bit grant;
    logic valid;
    logic [7:0] data;
    logic last;
    // Ready of this clock.
    case (ready_mode)
      READY_ALWAYS: ready_level = 1'b1;
      READY_RANDOM: ready_level = 1'(rng.next32());
      default: begin
        if (ready_run == 0) begin
          ready_level = ~ready_level;
          ready_run   = ready_level ? rng.range(1, 10) : rng.range(1, MAX_READY_LOW);
        end
        ready_run--;
      end
    endcase
    arm_pulse = drive_arm;
    frozen = drive_frozen;
    hdr = drive_frozen ? capture_hdr : junk_header();
    rd_ready = ready_level;
    rd_rsp.valid = rsp_valid_pipe[0];
    rd_rsp.data = rsp_valid_pipe[0] ? rsp_data_pipe[0] : WORD_W'(rng.next32());
    for (int k = 0; k < RSP_LATENCY - 1; k++) begin
      rsp_valid_pipe[k] = rsp_valid_pipe[k+1];
      rsp_data_pipe[k]  = rsp_data_pipe[k+1];
    end
    rsp_valid_pipe[RSP_LATENCY-1] = 1'b0;
    #1;
    valid = ro_valid;
    data  = ro_data;
    last  = ro_last;
    n_clock_checks++;
    // the exact reference: this clock's outputs from the inputs of the clock before
    if (!rst_n || !rst_at_edge) ref_reset();
    else ref_step(next_at_edge);
    ref_check(valid, data, last);

    // ro_valid_o only with frozen_i, and low the clock after an arm pulse.
    if (valid && !drive_frozen) fail("ro_valid_o high while frozen_i is low");
    // The arm pulse ends a stream without ro_last_o.
    if (prev_arm) begin
      n_abort_checks++;
      if (valid) fail("ro_valid_o high in the clock after the arm pulse");
      if (last) fail("ro_last_o high in the clock after the arm pulse");
    end
    // Data and last stable while valid is high, and set a clock before it rises.
    if (valid) begin
      n_stable_checks++;
      if (data !== prev_data || last !== prev_last) begin
        fail($sformatf(
             "ro_data_o/ro_last_o %02h/%b moved while ro_valid_o high (was %02h/%b)",
             data,
             last,
             prev_data,
             prev_last
             ));
      end
    end
    // A rising valid: with ro_next low, the next byte of the stream.
    if (valid && !prev_valid) begin
      n_rise_checks++;
      if (next_at_edge) fail("ro_valid_o rose while ro_next was high");
      if (!stream_active || stream_done) begin
        fail("ro_valid_o rose with no byte due");
      end else if (bytes_presented >= expect_bytes.size()) begin
        fail("ro_valid_o rose after the stream's last byte");
      end else begin
        n_byte_checks++;
        if (data !== expect_bytes[bytes_presented]) begin
          fail($sformatf(
               "byte %0d of %0d: %02h, expected %02h",
               bytes_presented,
               expect_bytes.size(),
               data,
               expect_bytes[bytes_presented]
               ));
        end
        if (last !== (bytes_presented == expect_bytes.size() - 1)) begin
          fail($sformatf("byte %0d of %0d: ro_last_o %b", bytes_presented, expect_bytes.size(), last
               ));
        end else if (last) begin
          n_last_checks++;
        end
        bytes_presented++;
      end
    end
    // A falling valid: the host took the byte (or the capture was aborted).
    if (!valid && prev_valid && !prev_arm) begin
      n_fall_checks++;
      if (!next_at_edge) fail("ro_valid_o fell without ro_next");
      bytes_taken = bytes_presented;
      if (stream_active && bytes_taken == expect_bytes.size()) begin
        stream_done = 1'b1;
        done_clock  = clock_count;
      end
    end
    // After the last byte: valid low, data and last back to 0, no more reads.
    if (stream_done && clock_count >= done_clock + 64'(DONE_SETTLE)) begin
      n_done_checks++;
      if (valid || data !== '0 || last !== 1'b0) begin
        fail($sformatf("after the last byte: valid %b data %02h last %b", valid, data, last));
      end
    end
    // Watchdogs on the block's side of the handshake.
    if (valid && next_at_edge) valid_next_high_clocks++;
    else valid_next_high_clocks = 0;
    if (valid_next_high_clocks > DROP_BOUND) die("watchdog: ro_valid_o not dropped after ro_next");
    if (stream_active && !stream_done && drive_frozen && !valid && !next_at_edge) stall_clocks++;
    else stall_clocks = 0;
    if (stall_clocks > STALL_BOUND) die("watchdog: next byte not presented");

    // Grants: reads of the capture only, one per sample; data RSP_LATENCY later.
    grant = rd_req.valid && ready_level;
    if (grant) begin
      if (drive_frozen && stream_active) begin
        n_grant_checks++;
        stream_grants++;
        if (stream_done) fail("ring read after the last byte");
        if (((int'(rd_req.addr) - int'(capture_hdr.first_addr) + DEPTH) % DEPTH) >=
            int'(capture_hdr.n_cap)) begin
          fail($sformatf("ring read of address %0d outside the capture", rd_req.addr));
        end
      end
      // Index RSP_LATENCY - 1 is driven RSP_LATENCY clocks after this one.
      rsp_valid_pipe[RSP_LATENCY-1] = 1'b1;
      rsp_data_pipe[RSP_LATENCY-1]  = ring_image[rd_req.addr];
    end

    prev_valid = valid;
    prev_data = data;
    prev_last = last;
    prev_arm = drive_arm;
    in_frozen = drive_frozen;
    in_arm = drive_arm;
    in_ready = ready_level;
    in_rsp_valid = rd_rsp.valid;
    in_rsp_data = rd_rsp.data;
    drive_arm = 1'b0;
    @(negedge clk);
    clock_count++;
  endtask

  task automatic ticks(input int unsigned count);
    repeat (count) tick();
  endtask

  task automatic arm();
    drive_arm = 1'b1;
    if (ro_valid) n_aborts_valid_high++;
    if (ro_valid && ro_last) n_aborts_at_last++;
    tick();
    drive_frozen  = 1'b0;
    stream_active = 1'b0;
    stream_done   = 1'b0;
  endtask

  // Reset at a random phase for a few clocks, released in mid-period.
  task automatic reset_in_operation();
    #(rng.range(PHASE_MARGIN, HALF_PERIOD - PHASE_MARGIN));
    rst_n = 1'b0;
    n_resets++;
    drive_frozen  = 1'b0;
    stream_active = 1'b0;
    stream_done   = 1'b0;
    for (int k = 0; k < RSP_LATENCY; k++) rsp_valid_pipe[k] = 1'b0;
    #1;
    if (ro_valid !== 1'b0 || ro_data !== '0 || ro_last !== 1'b0) begin
      fail("readout outputs not 0 right after reset assertion");
    end
    @(negedge clk);
    clock_count++;
    prev_valid = 1'b0;
    prev_data  = '0;
    prev_last  = 1'b0;
    repeat (rng.range(
        2, 5
    )) begin
      tick();
      if (ro_valid !== 1'b0 || ro_data !== '0 || ro_last !== 1'b0)
        fail("readout outputs not 0 in reset");
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------- host
  // The host sees ro_valid_o at a random phase of every clock and answers after a
  // delay in clocks drawn from its mode; it may also pulse ro_next while no byte is
  // due (before a capture freezes, after the last byte), which must be ignored.
  host_state_e host_state = HOST_WAIT_VALID;
  int unsigned host_delay = 0;

  function automatic int unsigned host_pick_delay();
    int unsigned choice;
    case (host_mode)
      HOST_FAST: return 0;
      HOST_SLOW: return rng.range(20, 150);
      default: begin
        choice = rng.range(0, 99);
        if (choice < 50) return 0;
        if (choice < 80) return rng.range(1, 4);
        if (choice < 95) return rng.range(5, 30);
        return rng.range(31, 100);
      end
    endcase
  endfunction

  initial begin
    ro_next = 1'b0;
    forever begin
      @(posedge clk);
      #(rng.range(PHASE_MARGIN, CLK_PERIOD - PHASE_MARGIN));
      case (host_state)
        HOST_WAIT_VALID: begin
          if (ro_valid) begin
            host_delay = host_pick_delay();
            if (host_delay == 0) begin
              ro_next = 1'b1;
              host_state = HOST_WAIT_LOW;
            end else begin
              host_state = HOST_RAISE_WAIT;
            end
          end else if (spurious_ok && !ro_next && rng.range(0, 39) == 0) begin
            ro_next = 1'b1;
            host_delay = rng.range(0, 4);
            host_state = HOST_SPURIOUS;
            n_spurious++;
          end
        end
        HOST_RAISE_WAIT: begin
          if (!ro_valid) begin
            host_state = HOST_WAIT_VALID;  // aborted before the host took it
          end else if (host_delay <= 1) begin
            ro_next = 1'b1;
            host_state = HOST_WAIT_LOW;
          end else begin
            host_delay--;
          end
        end
        HOST_WAIT_LOW: begin
          if (!ro_valid) begin
            host_delay = host_pick_delay();
            if (host_delay == 0) begin
              ro_next = 1'b0;
              host_state = HOST_WAIT_VALID;
            end else begin
              host_state = HOST_DROP_WAIT;
            end
          end
        end
        HOST_DROP_WAIT: begin
          if (host_delay <= 1) begin
            ro_next = 1'b0;
            host_state = HOST_WAIT_VALID;
          end else begin
            host_delay--;
          end
        end
        default: begin
          if (host_delay == 0) begin
            ro_next = 1'b0;
            host_state = HOST_WAIT_VALID;
          end else begin
            host_delay--;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------- one capture
  // Frozen low with junk headers (and spurious host pulses), then frozen with a
  // fixed header and a new ring image until the stream ends as planned.
  task automatic capture(input int unsigned n_cap, input host_mode_e host, input ready_mode_e ready,
                         input end_kind_e end_kind, input int unsigned end_after_bytes);
    longint unsigned bound;
    longint unsigned start_clock;
    int unsigned per_byte;
    spurious_ok = 1'b1;
    ticks(rng.range(2, 40));
    spurious_ok = 1'b0;
    ticks(SPURIOUS_GUARD);
    host_mode  = host;
    ready_mode = ready;
    foreach (ring_image[k]) ring_image[k] = WORD_W'(rng.next32());
    capture_hdr = random_header(n_cap);
    if (capture_hdr.cfo[CFO_W-1]) n_negative_cfo++;
    build_stream(capture_hdr);
    bytes_presented = 0;
    bytes_taken = 0;
    stream_grants = 0;
    stream_done = 1'b0;
    stream_active = 1'b1;
    drive_frozen = 1'b1;
    per_byte = (host == HOST_SLOW ? 2 * 150 : host == HOST_IRREGULAR ? 2 * 100 : 8) + STALL_BOUND;
    bound = 64'(expect_bytes.size()) * 64'(per_byte) + 1000;
    start_clock = clock_count;
    if (end_kind == END_COMPLETE) begin
      while (!stream_done) begin
        tick();
        if (clock_count - start_clock > bound) die("watchdog: stream did not complete");
      end
      if (stream_grants != n_cap) begin
        fail($sformatf("%0d ring reads for %0d samples", stream_grants, n_cap));
      end
      n_complete[host]++;
      if (n_cap <= 3) n_complete_small++;
      if (n_cap == DEPTH) n_complete_full++;
      if (int'(capture_hdr.first_addr) + n_cap > DEPTH) n_header_wraps++;
      spurious_ok = 1'b1;
      ticks(rng.range(DONE_SETTLE + 1, 120));
      arm();
    end else begin
      while (bytes_presented < end_after_bytes) begin
        tick();
        if (clock_count - start_clock > bound) die("watchdog: abort point not reached");
      end
      ticks(rng.range(0, 4));
      n_aborts++;
      if (end_kind == END_ARM) arm();
      else reset_in_operation();
    end
  endtask

  function automatic int unsigned random_n_cap();
    int unsigned choice;
    choice = rng.range(0, 9);
    if (choice < 3) return rng.range(1, 5);
    if (choice < 8) return rng.range(6, 300);
    if (choice < 9) return rng.range(DEPTH - 3, DEPTH);
    return rng.range(1, DEPTH);
  endfunction

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng = new(64'h5EED_0000_0000_0000 | 64'(seed));
    for (int k = 0; k < RSP_LATENCY; k++) begin
      rsp_valid_pipe[k] = 1'b0;
      rsp_data_pipe[k]  = '0;
    end
    foreach (ring_image[k]) ring_image[k] = '0;
    capture_hdr = '0;
    next_at_edge = 1'b0;
    arm_pulse = 1'b0;
    frozen = 1'b0;
    hdr = '0;
    rd_ready = 1'b0;
    rd_rsp = '0;
    // Power-on: the flops start random; reset first.
    rst_n = 1'b0;
    @(negedge clk);
    repeat (4) tick();
    rst_n = 1'b1;
    n_resets++;
    if (ro_valid !== 1'b0 || ro_data !== '0 || ro_last !== 1'b0) fail("outputs not 0 after reset");

    // Small and tiny captures with every host and grant timing.
    for (int n_cap = 1; n_cap <= 5; n_cap++) begin
      for (int host = 0; host < 3; host++) begin
        capture(n_cap, host_mode_e'(host), ready_mode_e'(rng.range(0, 2)), END_COMPLETE, 0);
      end
    end
    // Full ring, fast host, then irregular host with bursty grants.
    capture(DEPTH, HOST_FAST, READY_ALWAYS, END_COMPLETE, 0);
    capture(DEPTH, HOST_IRREGULAR, READY_BURSTY, END_COMPLETE, 0);
    // Slow host on short captures.
    repeat (4)
    capture(rng.range(1, 12), HOST_SLOW, ready_mode_e'(rng.range(0, 2)), END_COMPLETE, 0);
    // Aborts by arm: before the first byte, in the header, in the samples.
    repeat (30) begin
      int unsigned n_cap;
      int unsigned total;
      n_cap = rng.range(1, 200);
      total = SPEC_HDR_LEN + SAMPLE_BYTES * n_cap;
      capture(n_cap, host_mode_e'(rng.range(0, 2) == 1 ? HOST_IRREGULAR : HOST_FAST),
              ready_mode_e'(rng.range(0, 2)), END_ARM, rng.range(0, 2) == 0 ? rng.range(
              0, SPEC_HDR_LEN) : rng.range(0, total - 2));
    end
    // Aborts while the last byte is valid (a slow host has not taken it yet).
    repeat (6) begin
      int unsigned n_cap;
      n_cap = rng.range(1, 6);
      capture(n_cap, HOST_SLOW, ready_mode_e'(rng.range(0, 2)), END_ARM,
              SPEC_HDR_LEN + SAMPLE_BYTES * n_cap);
    end
    // A new capture right after an abort, then a few arm pulses while not frozen.
    capture(rng.range(1, 50), HOST_FAST, READY_RANDOM, END_COMPLETE, 0);
    repeat (5) begin
      ticks(rng.range(1, 10));
      arm();
    end
    // Reset in operation mid-stream.
    repeat (8) begin
      int unsigned n_cap;
      n_cap = rng.range(1, 100);
      capture(n_cap, HOST_IRREGULAR, ready_mode_e'(rng.range(0, 2)), END_RESET, rng.range(
              0, SPEC_HDR_LEN + SAMPLE_BYTES * n_cap - 2));
      capture(rng.range(1, 20), HOST_FAST, READY_ALWAYS, END_COMPLETE, 0);
    end
    // Random mix.
    repeat (60) begin
      int unsigned n_cap;
      int unsigned choice;
      host_mode_e  host;
      n_cap = random_n_cap();
      host  = host_mode_e'(rng.range(0, 2));
      if (host == HOST_SLOW && n_cap > 8) host = HOST_IRREGULAR;
      choice = rng.range(0, 9);
      if (choice < 7) begin
        capture(n_cap, host, ready_mode_e'(rng.range(0, 2)), END_COMPLETE, 0);
      end else begin
        capture(n_cap, host, ready_mode_e'(rng.range(0, 2)), choice < 9 ? END_ARM : END_RESET,
                rng.range(0, SPEC_HDR_LEN + SAMPLE_BYTES * n_cap - 2));
      end
    end
    ticks(10);

    if (n_errors != 0) die($sformatf("%0d errors, first: %s", n_errors, first_error));
    if (n_complete[HOST_FAST] < 10 || n_complete[HOST_SLOW] < 5 || n_complete[HOST_IRREGULAR] < 10) begin
      die("too few completed streams per host mode");
    end
    if (n_last_checks < n_complete[0] + n_complete[1] + n_complete[2]) begin
      die("fewer bytes with ro_last_o than completed streams");
    end
    if (n_complete_small < 15 || n_complete_full < 2) die("small or full captures not completed");
    if (n_aborts < 30 || n_aborts_valid_high < 5 || n_aborts_at_last < 6 || n_abort_checks < 30) begin
      die("aborts not exercised");
    end
    if (n_resets < 8 || n_spurious < 20 || n_negative_cfo < 5 || n_header_wraps < 10) begin
      die("resets, spurious pulses, negative offsets or wrapping captures not exercised");
    end
    if (n_done_checks == 0 || n_grant_checks == 0 || n_fall_checks == 0) die("checks did not run");
    if (n_exact_checks < 1_000_000 || n_exact_first < 100 || n_exact_rise < 100_000 ||
        n_exact_rise_late < 1000 || n_exact_drop < 100_000 || n_exact_load_now < 50_000 ||
        n_exact_load_word < 1000 || n_exact_req < 30_000 || n_exact_req_held < 10_000 ||
        n_exact_abort < 30)
      die("exact handshake latencies not exercised");
    $display("checks: %0d clocks, %0d bytes, %0d last, %0d stable, %0d rises, %0d falls,",
             n_clock_checks, n_byte_checks, n_last_checks, n_stable_checks, n_rise_checks,
             n_fall_checks);
    $display("        %0d idle clocks after the last byte, %0d ring reads", n_done_checks,
             n_grant_checks);
    $display("        completed: fast %0d, slow %0d, irregular %0d (%0d small, %0d full,",
             n_complete[HOST_FAST], n_complete[HOST_SLOW], n_complete[HOST_IRREGULAR],
             n_complete_small, n_complete_full);
    $display(
        "        %0d across the ring wrap); %0d aborts (%0d with a byte valid, %0d at the last),",
        n_header_wraps, n_aborts, n_aborts_valid_high, n_aborts_at_last);
    $display("        %0d resets, %0d spurious ro_next pulses, %0d negative offsets", n_resets,
             n_spurious, n_negative_cfo);
    $display("exact:  %0d clocks against the reference; %0d first bytes, %0d valid rises",
             n_exact_checks, n_exact_first, n_exact_rise);
    $display(
        "        (%0d clocks held by a high sync_next), %0d drops, next byte %0d with the drop,",
        n_exact_rise_late, n_exact_drop, n_exact_load_now);
    $display("        %0d after the ring; %0d requests, %0d clocks waiting for a grant, %0d aborts",
             n_exact_load_word, n_exact_req, n_exact_req_held, n_exact_abort);
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Proof harness of vs_readout: the four-phase handshake and the stream length of
// the specification ("Readout") kept on the ports, for SymbiYosys. The host is
// unconstrained; frozen_i and the header behave as the detector guarantees, and
// ring reads are answered as the scheduler guarantees (both proved on their units).

module fv_readout
  import vs_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 arm_i,
    input logic                 frozen_i,
    input vs_hdr_t              hdr_i,
    input logic                 ro_next_i,
    input logic                 rd_ready_i,
    input logic    [WORD_W-1:0] rd_data_i
);

  localparam vs_cfg_t CFG = VS_CFG_DEFAULT;
  localparam int unsigned BYTES_W = 15;  // up to HDR_LEN + 3 * depth bytes
  localparam int unsigned SMP_BYTES = WORD_W / 8;

  vs_rd_req_t       rd_req;
  vs_rd_rsp_t       rd_rsp;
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
      .arm_i     (arm_i),
      .frozen_i  (frozen_i),
      .hdr_i     (hdr_i),
      .ro_next_i (ro_next_i),
      .rd_ready_i(rd_ready_i),
      .rd_rsp_i  (rd_rsp),
      .rd_req_o  (rd_req),
      .ro_data_o (ro_data),
      .ro_valid_o(ro_valid),
      .ro_last_o (ro_last)
  );

  // The proof starts in reset (a harness flop with an initial value, not RTL).
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------- environment
  logic          arm_q;
  logic          frozen_q;
  vs_hdr_t       hdr_q;
  logic          grant;
  logic          grant_q;
  logic          grant_d2_q;
  logic          started_q;
  logic    [7:0] data_q;
  logic          valid_q;
  logic          last_q;
  logic          next_q;

  assign grant = rd_req.valid && rd_ready_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_q      <= 1'b0;
      frozen_q   <= 1'b0;
      grant_q    <= 1'b0;
      grant_d2_q <= 1'b0;
      started_q  <= 1'b0;
      data_q     <= '0;
      valid_q    <= 1'b0;
      last_q     <= 1'b0;
      next_q     <= 1'b0;
    end else begin
      arm_q      <= arm_i;
      frozen_q   <= frozen_i;
      grant_q    <= grant && !arm_i;
      grant_d2_q <= grant_q && !arm_i;
      started_q  <= 1'b1;
      data_q     <= ro_data;
      valid_q    <= ro_valid;
      last_q     <= ro_last;
      next_q     <= ro_next_i;
    end
  end

  always_ff @(posedge clk) hdr_q <= hdr_i;

  // The scheduler answers a granted read two clocks later unless an arm pulse
  // came between (its proof, a_grant_answer).
  always_comb begin
    rd_rsp       = '0;
    rd_rsp.valid = grant_d2_q;
    rd_rsp.data  = rd_data_i;
  end

  // Arm pulse one clock long; frozen_o falls only after an arm pulse and the
  // header holds still while frozen (the detector); N_CAP <= depth.
  m_arm_one_clock :
  assume property (@(posedge clk) !(arm_q && arm_i));
  m_frozen_until_arm :
  assume property (@(posedge clk) !(started_q && frozen_q && !frozen_i && !arm_q));
  m_header_stable :
  assume property (@(posedge clk) !(started_q && frozen_q && frozen_i && !arm_q && (hdr_i != hdr_q)));
  m_ncap_range :
  assume property (@(posedge clk) 32'(hdr_i.n_cap) <= CFG.depth);

  // ---------------------------------------------------------------- reference
  // A byte is taken when ro_valid_o falls without an abort (arm pulse or frozen_i
  // low in the clock before); bytes_q counts the bytes taken in this readout.
  logic               abort_q;
  logic               taken;
  logic [BYTES_W-1:0] bytes_q;
  logic [BYTES_W-1:0] total;
  logic               done_q;  // the last byte has been taken
  logic [ NCAP_W-1:0] reads_q;  // ring reads granted in this readout

  assign total = BYTES_W'(HDR_LEN) + BYTES_W'(SMP_BYTES) * BYTES_W'(hdr_i.n_cap);
  assign taken = valid_q && !ro_valid && !abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b1;
      bytes_q <= '0;
      done_q  <= 1'b0;
      reads_q <= '0;
    end else begin
      abort_q <= arm_i || !frozen_i;
      if (arm_i || !frozen_i) begin
        bytes_q <= '0;
        done_q  <= 1'b0;
        reads_q <= '0;
      end else begin
        if (taken) bytes_q <= bytes_q + 1'b1;
        if (taken && last_q) done_q <= 1'b1;
        if (grant) reads_q <= reads_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- properties
  // ro_valid_o only while frozen_i (frozen_o).
  a_valid_only_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) !ro_valid || frozen_i);
  // Data and last stable while valid, and set a clock before valid rises.
  a_stable_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(started_q && ro_valid && ((ro_data != data_q) || (ro_last != last_q))));
  // Valid rises only after ro_next_i was seen low.
  a_valid_rise_next_low :
  assert property (@(posedge clk) disable iff (!rst_n) !(started_q && ro_valid && !valid_q && next_q));
  // ro_last_o exactly on the final byte of HDR_LEN + 3 * N_CAP.
  a_last_on_final_byte :
  assert property (@(posedge clk) disable iff (!rst_n) !ro_valid || (ro_last == (bytes_q == total - 1'b1)));
  a_no_byte_beyond :
  assert property (@(posedge clk) disable iff (!rst_n) !ro_valid || (bytes_q < total));
  // Nothing after the last byte until arm: valid low, data and last back to 0.
  a_silent_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) !done_q || (!ro_valid && !ro_last && (ro_data == '0)));
  // Ring reads: one sample at a time, oldest first from the first captured
  // address, never more than N_CAP.
  a_reads_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rd_req.valid || (frozen_q && (reads_q < hdr_i.n_cap)
      && (rd_req.addr == hdr_i.first_addr + ADDR_W'(reads_q))));

  // ---------------------------------------------------------------- strengthening
  // The unit's byte and read counters against the reference: the byte on the pins
  // is number hdr_idx - 1 in the header, HDR_LEN + 3 * (N_CAP - left) + lane - 1
  // in the samples; reads issued run one sample ahead of the bytes.
  localparam logic [2:0] RO_IDLE = 3'd0;
  localparam logic [2:0] RO_SETUP = 3'd1;
  localparam logic [2:0] RO_VALID = 3'd2;
  localparam logic [2:0] RO_FETCH = 3'd3;
  localparam logic [2:0] RO_DONE = 3'd4;

  logic [        2:0] ro_state;
  logic [BYTES_W-1:0] on_pins;  // number of the byte the counters point behind
  logic [ NCAP_W-1:0] issued;  // ring reads the counters have asked for

  assign ro_state = 3'(dut.state_q);
  assign on_pins = dut.in_samples_q
      ? BYTES_W'(HDR_LEN) + BYTES_W'(SMP_BYTES) * BYTES_W'(hdr_i.n_cap - dut.smp_left_q)
        + BYTES_W'(dut.lane_q) - 1'b1
      : BYTES_W'(dut.hdr_idx_q) - 1'b1;
  assign issued = (hdr_i.n_cap == '0) ? '0
      : ((dut.smp_left_q == '0) ? hdr_i.n_cap : hdr_i.n_cap - dut.smp_left_q + 1'b1);

  // Bytes taken and the last byte, including a take in this clock.
  logic [BYTES_W-1:0] bytes_now;
  logic               done_now;

  assign bytes_now = bytes_q + (taken ? 1'b1 : 1'b0);
  assign done_now  = done_q || (taken && last_q);

  a_inv_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ro_state <= RO_DONE) && (!abort_q || (ro_state == RO_IDLE))
      && (ro_valid == (ro_state == RO_VALID)) && (done_now == (ro_state == RO_DONE))
      && (next_q == dut.next_prev_q));
  a_inv_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ro_state != RO_IDLE) || ((bytes_q == '0) && (reads_q == '0) && !dut.rd_valid_q && !ro_last));
  a_inv_ranges :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ro_state == RO_IDLE) || (frozen_q && (dut.lane_q <= 2'd2)
      && (dut.hdr_idx_q <= 6'(HDR_LEN - 1)) && (dut.hdr_idx_q != '0)
      && (dut.smp_left_q <= hdr_i.n_cap)
      && (!dut.in_samples_q || (dut.hdr_idx_q == 6'(HDR_LEN - 1)))
      && (dut.in_samples_q || ((dut.lane_q == '0) && (dut.smp_left_q == hdr_i.n_cap)))
      && (!dut.in_samples_q || (dut.smp_left_q != '0) || (dut.lane_q == '0))
      && ((ro_state != RO_FETCH) || (dut.in_samples_q && (dut.lane_q == '0) && (dut.smp_left_q != '0)))));
  a_inv_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ro_state == RO_IDLE) || (ro_state == RO_DONE)
      || ((bytes_now == on_pins + ((ro_state == RO_FETCH) ? 1'b1 : 1'b0))
          && (ro_last == (on_pins == total - 1'b1))));
  // One word at a time: asked, granted (answer due) or held; the word of the
  // sample being sent is held while its bytes are loaded.
  a_inv_word :
  assert property (@(posedge clk) disable iff (!rst_n) (ro_state == RO_IDLE) || (($countones(
      {dut.rd_valid_q, dut.rd_wait_q, dut.word_full_q}
  ) <= 1) && (dut.rd_wait_q == (grant_q || grant_d2_q)) &&
      (!(dut.in_samples_q && (dut.lane_q != '0)) ||
       (dut.word_full_q && !dut.rd_valid_q && !dut.rd_wait_q))));
  a_inv_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ro_state == RO_IDLE)
      || (((BYTES_W'(reads_q) + BYTES_W'(dut.rd_valid_q)) == BYTES_W'(issued))
          && (!dut.rd_valid_q || (dut.rd_addr_q == hdr_i.first_addr + ADDR_W'(reads_q)))
          && (dut.rd_valid_q || (reads_q == '0)
              || (dut.rd_addr_q == hdr_i.first_addr + ADDR_W'(reads_q) - 1'b1))));

endmodule

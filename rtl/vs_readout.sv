// Pin readout: the 33-byte header and the captured samples, oldest first, one
// byte per four-phase handshake on the synchronized ro_next_i, with ring reads
// through the scheduler (specification, "Readout").

module vs_readout
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG      = VS_CFG_DEFAULT,
    parameter type     HDR_T    = vs_hdr_t,
    parameter type     RD_REQ_T = vs_rd_req_t,
    parameter type     RD_RSP_T = vs_rd_rsp_t
) (
    input  logic          clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic          rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic          arm_i,
    input  logic          frozen_i,
    input  HDR_T          hdr_i,
    input  logic          ro_next_i,
    input  logic          rd_ready_i,
    input  RD_RSP_T       rd_rsp_i,
    output RD_REQ_T       rd_req_o,
    output logic    [7:0] ro_data_o,
    output logic          ro_valid_o,
    output logic          ro_last_o
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned HDR_IDX_W = $clog2(HDR_LEN);
  localparam int unsigned HDR_BODY_LEN = HDR_LEN - 1;  // bytes before the check byte
  localparam int unsigned HDR_BODY_W = HDR_BODY_LEN * BYTE_W;
  localparam logic [HDR_IDX_W-1:0] HDR_CHECK_IDX = HDR_IDX_W'(HDR_LEN - 1);
  localparam int unsigned LANE_W = 2;
  localparam int unsigned SMP_BYTES = WORD_W / BYTE_W;  // bytes per sample
  localparam logic [LANE_W-1:0] LANE_FIRST = '0;
  localparam logic [LANE_W-1:0] LANE_LAST = LANE_W'(SMP_BYTES - 1);
  localparam int unsigned FIELD16_W = 16;
  localparam int unsigned CFO_HDR_W = 24;
  localparam logic [NCAP_W-1:0] NCAP_ONE = NCAP_W'(1);
  localparam logic [HDR_IDX_W-1:0] HDR_IDX_ONE = HDR_IDX_W'(1);
  localparam logic [LANE_W-1:0] LANE_ONE = LANE_W'(1);
  localparam logic [ADDR_W-1:0] ADDR_ONE = ADDR_W'(1);
  localparam logic [ADDR_W-1:0] ADDR_MASK = ADDR_W'(CFG.depth - 1);  // ring of depth samples

  // Handshake phases: SETUP has the byte on ro_data_o and waits for a low
  // ro_next_i; VALID waits for its rising edge; FETCH waits for a sample word.
  typedef enum logic [2:0] {
    RO_IDLE  = 3'd0,
    RO_SETUP = 3'd1,
    RO_VALID = 3'd2,
    RO_FETCH = 3'd3,
    RO_DONE  = 3'd4
  } ro_state_e;

  typedef logic [HDR_BODY_LEN-1:0][BYTE_W-1:0] hdr_body_t;
  typedef logic [SMP_BYTES-1:0][BYTE_W-1:0] word_bytes_t;

  ro_state_e                    state_q;
  logic                         in_samples_q;  // header sent, sample bytes now
  logic        [ HDR_IDX_W-1:0] hdr_idx_q;  // next header byte to load
  logic        [    LANE_W-1:0] lane_q;  // next byte of the sample word
  logic        [    NCAP_W-1:0] smp_left_q;  // samples not yet fully loaded
  logic        [    BYTE_W-1:0] check_q;  // XOR of the header bytes loaded
  logic                         next_prev_q;
  logic        [    BYTE_W-1:0] data_q;
  logic                         valid_q;
  logic                         last_q;
  logic                         rd_valid_q;
  logic        [    ADDR_W-1:0] rd_addr_q;
  logic                         rd_wait_q;  // granted, response not yet in
  logic                         word_full_q;
  word_bytes_t                  word_q;  // sample word, byte 0 first

  logic        [HDR_BODY_W-1:0] hdr_bits;
  hdr_body_t                    hdr_body;
  logic        [    BYTE_W-1:0] flags;
  logic        [ CFO_HDR_W-1:0] cfo_ext;
  logic                         abort;
  logic                         next_rise;
  logic                         grant;
  logic                         no_samples;
  logic                         load_byte;
  logic        [    BYTE_W-1:0] load_data;
  logic                         load_last;
  logic                         need_word;

  // ------------------------------------------------------------------ header bytes
  // The header body, byte 0 in the least significant bits: the byte map is
  // little-endian field by field, so it is one concatenation.
  assign flags = {4'b0, hdr_i.short_cap, hdr_i.edge_rej, hdr_i.overrun, hdr_i.clip};
  assign cfo_ext = {{(CFO_HDR_W - CFO_W) {hdr_i.cfo[CFO_W-1]}}, hdr_i.cfo};
  // Assigned as a plain vector first, so that lint flags a byte map whose fields
  // do not fill exactly HDR_LEN - 1 bytes.
  assign hdr_bits = {
    hdr_i.n_edge,
    hdr_i.n_reject,
    hdr_i.n_timeout,
    hdr_i.fmag,
    hdr_i.cr,
    hdr_i.cmag,
    cfo_ext,
    hdr_i.thr,
    hdr_i.thf,
    hdr_i.thc,
    hdr_i.p_pos,
    hdr_i.b_pos,
    FIELD16_W'(hdr_i.n_cap),
    flags,
    FORMAT_ID
  };
  assign hdr_body = hdr_body_t'(hdr_bits);

  assign no_samples = (hdr_i.n_cap == '0);
  assign abort = arm_i || !frozen_i;
  assign next_rise = ro_next_i && !next_prev_q;
  assign grant = rd_valid_q && rd_ready_i;

  // ------------------------------------------------------------------ next byte
  // The byte that follows the one on ro_data_o, from the counters (all flops).
  always_comb begin
    need_word = 1'b0;
    load_last = 1'b0;
    load_data = '0;
    if (!in_samples_q) begin
      if (hdr_idx_q == HDR_CHECK_IDX) begin
        load_data = check_q;
        load_last = no_samples;
      end else begin
        load_data = hdr_body[hdr_idx_q];
      end
    end else begin
      load_data = word_q[lane_q];
      load_last = (lane_q == LANE_LAST) && (smp_left_q == NCAP_ONE);
      need_word = (lane_q == LANE_FIRST);
    end
  end

  // A byte is loaded when the previous one was taken, or the awaited word is in.
  always_comb begin
    load_byte = 1'b0;
    if (state_q == RO_VALID && next_rise && !last_q) begin
      load_byte = !need_word || word_full_q;
    end else if (state_q == RO_FETCH) begin
      load_byte = word_full_q;
    end
  end

  // ------------------------------------------------------------------ handshake
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= RO_IDLE;
      in_samples_q <= 1'b0;
      hdr_idx_q    <= '0;
      lane_q       <= LANE_FIRST;
      smp_left_q   <= '0;
      check_q      <= '0;
      data_q       <= '0;
      valid_q      <= 1'b0;
      last_q       <= 1'b0;
    end else if (abort) begin
      state_q <= RO_IDLE;
      valid_q <= 1'b0;
      data_q  <= '0;
      last_q  <= 1'b0;
    end else begin
      case (state_q)
        RO_IDLE: begin
          // frozen_i: the header is stable from here to the next arm. Byte 0 now.
          state_q      <= RO_SETUP;
          in_samples_q <= 1'b0;
          hdr_idx_q    <= HDR_IDX_ONE;
          lane_q       <= LANE_FIRST;
          smp_left_q   <= hdr_i.n_cap;
          check_q      <= FORMAT_ID;
          data_q       <= FORMAT_ID;
          last_q       <= 1'b0;
        end
        RO_SETUP: begin
          // The byte has been on the pins for at least this clock.
          if (!ro_next_i) begin
            state_q <= RO_VALID;
            valid_q <= 1'b1;
          end
        end
        RO_VALID: begin
          if (next_rise) begin
            valid_q <= 1'b0;
            if (last_q) begin
              state_q <= RO_DONE;
              data_q  <= '0;
              last_q  <= 1'b0;
            end else begin
              state_q <= load_byte ? RO_SETUP : RO_FETCH;
            end
          end
        end
        RO_FETCH: begin
          if (load_byte) begin
            state_q <= RO_SETUP;
          end
        end
        RO_DONE: begin
          // Stay silent until the next arm.
        end
        default: begin
          state_q <= RO_IDLE;
        end
      endcase

      if (load_byte) begin
        data_q <= load_data;
        last_q <= load_last;
        if (!in_samples_q) begin
          check_q <= check_q ^ load_data;
          if (hdr_idx_q == HDR_CHECK_IDX) begin
            in_samples_q <= 1'b1;
          end else begin
            hdr_idx_q <= hdr_idx_q + HDR_IDX_ONE;
          end
        end else if (lane_q == LANE_LAST) begin
          lane_q     <= LANE_FIRST;
          smp_left_q <= smp_left_q - NCAP_ONE;
        end else begin
          lane_q <= lane_q + LANE_ONE;
        end
      end
    end
  end

  // ------------------------------------------------------------------ ring reads
  // One read at a time. Sample 0 is fetched at the start of the header; sample
  // k+1 when the last byte of sample k leaves the word register, so the word is
  // back long before the host has taken that byte.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_addr_q   <= '0;
      rd_wait_q   <= 1'b0;
      word_full_q <= 1'b0;
      next_prev_q <= 1'b0;
    end else begin
      next_prev_q <= ro_next_i;
      if (abort) begin
        rd_valid_q  <= 1'b0;
        rd_wait_q   <= 1'b0;
        word_full_q <= 1'b0;
      end else begin
        if (grant) begin
          rd_valid_q <= 1'b0;
          rd_wait_q  <= 1'b1;
        end
        if (rd_rsp_i.valid && rd_wait_q) begin
          rd_wait_q   <= 1'b0;
          word_full_q <= 1'b1;
        end
        if (state_q == RO_IDLE) begin
          rd_addr_q   <= hdr_i.first_addr;
          rd_valid_q  <= !no_samples;
          word_full_q <= 1'b0;
        end else if (load_byte && in_samples_q && lane_q == LANE_LAST) begin
          word_full_q <= 1'b0;
          if (smp_left_q != NCAP_ONE) begin
            rd_addr_q  <= (rd_addr_q + ADDR_ONE) & ADDR_MASK;
            rd_valid_q <= 1'b1;
          end
        end
      end
    end
  end

  // The scheduler's response goes straight into the word register (the ring's
  // clock-to-out leaves room for the lane mux and this load enable only); a
  // response to a read cancelled by an abort is dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= '0;
    end else if (rd_rsp_i.valid && rd_wait_q) begin
      word_q <= word_bytes_t'(rd_rsp_i.data);
    end
  end

  always_comb begin
    rd_req_o       = '0;
    rd_req_o.valid = rd_valid_q;
    rd_req_o.addr  = rd_addr_q;
  end

  assign ro_data_o  = data_q;
  assign ro_valid_o = valid_q;
  assign ro_last_o  = last_q;

  // ---- assertions
`ifndef SYNTHESIS
  a_valid_only_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid_o |-> frozen_i);
  a_data_stable_while_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ro_valid_o |-> $stable(
      ro_data_o
  ) && $stable(
      ro_last_o
  ));
  a_valid_rise_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ro_valid_o
  ) |-> $past(
      state_q == RO_SETUP
  ) && !$past(
      ro_next_i
  ));
  a_arm_drops_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_i |=> !ro_valid_o && !ro_last_o && ro_data_o == '0);
  a_done_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RO_DONE |-> !ro_valid_o && !ro_last_o && ro_data_o == '0);
  a_rd_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_o.valid && !rd_ready_i && !abort |=> rd_req_o.valid && $stable(
      rd_req_o.addr
  ));
  a_one_read_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) rd_req_o.valid |-> !rd_wait_q);
  a_rsp_only_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp_i.valid |-> $past(grant, 2));
  a_rsp_when_due :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      grant, 2
  ) && !$past(
      abort
  ) && !$past(
      abort, 2
  ) |-> rd_rsp_i.valid);
  a_word_ready_for_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_byte && in_samples_q && lane_q == LANE_FIRST |-> word_full_q);
  a_ncap_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) frozen_i |-> 32'(hdr_i.n_cap) <= CFG.depth);

  // The byte map: FORMAT_ID first, the flags with the edge rejection in bit 2, the
  // edge rejection count last before the check byte.
  localparam int unsigned HDR_FLAGS_BYTE = 1;
  localparam int unsigned HDR_N_EDGE_BYTE = HDR_LEN - 2;
  localparam int unsigned FLAG_EDGE_BIT = 2;

  a_hdr_map :
  assert property (@(posedge clk) disable iff (!rst_n)
      frozen_i |-> (hdr_body[0] == FORMAT_ID)
                   && (hdr_body[HDR_FLAGS_BYTE][FLAG_EDGE_BIT] == hdr_i.edge_rej)
                   && (hdr_body[HDR_N_EDGE_BYTE] == hdr_i.n_edge))
  else $error("vs_readout: header byte map");

  // HDR_LEN header bytes, the last the XOR of all before it, then three bytes a
  // sample: counted here apart from the byte counters of the stream.
  localparam int unsigned CHK_W = 32;
  localparam logic [CHK_W-1:0] CHK_ONE = 1;
  localparam logic [CHK_W-1:0] CHK_CHECK_POS = HDR_LEN - 1;
  localparam logic [CHK_W-1:0] CHK_HDR_LEN = HDR_LEN;
  localparam logic [CHK_W-1:0] CHK_SMP_BYTES = SMP_BYTES;
  logic [ CHK_W-1:0] chk_loaded_q;  // bytes loaded onto ro_data_o since the start
  logic [BYTE_W-1:0] chk_xor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_loaded_q <= '0;
    end else if (abort) begin
      chk_loaded_q <= '0;
    end else if (state_q == RO_IDLE) begin
      chk_loaded_q <= CHK_ONE;
    end else if (load_byte) begin
      chk_loaded_q <= chk_loaded_q + 1'b1;
    end
  end

  always_comb begin
    chk_xor = '0;
    for (int unsigned k = 0; k < HDR_BODY_LEN; k++) begin
      chk_xor = chk_xor ^ hdr_body[k];
    end
  end

  a_hdr_check_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_byte && !in_samples_q && (hdr_idx_q == HDR_CHECK_IDX) |->
      (chk_loaded_q == CHK_CHECK_POS) && (load_data == chk_xor))
  else $error("vs_readout: check byte not byte %0d or not the XOR of the header", HDR_LEN - 1);

  a_stream_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_byte && load_last |->
      (chk_loaded_q + 1'b1 == CHK_HDR_LEN + CHK_SMP_BYTES * CHK_W'(hdr_i.n_cap)))
  else $error("vs_readout: stream is not HDR_LEN + 3 * N_CAP bytes");

  // On the pins: ro_last_o exactly with the final byte, counted as the bytes the
  // host has taken (ro_valid_o falling without an abort), and nothing after the
  // final byte until the next arm.
  logic [CHK_W-1:0] chk_taken_q;
  logic             chk_done_q;
  logic             chk_valid_q;
  logic             chk_last_q;
  logic             chk_abort_q;
  logic             chk_taken;

  assign chk_taken = chk_valid_q && !ro_valid_o && !chk_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_taken_q <= '0;
      chk_done_q  <= 1'b0;
      chk_valid_q <= 1'b0;
      chk_last_q  <= 1'b0;
      chk_abort_q <= 1'b1;
    end else begin
      chk_valid_q <= ro_valid_o;
      chk_last_q  <= ro_last_o;
      chk_abort_q <= abort;
      if (abort) begin
        chk_taken_q <= '0;
        chk_done_q  <= 1'b0;
      end else if (chk_taken) begin
        chk_taken_q <= chk_taken_q + 1'b1;
        if (chk_last_q) chk_done_q <= 1'b1;
      end
    end
  end

  a_last_on_final_byte :
  assert property (@(posedge clk) disable iff (!rst_n)
      ro_valid_o |-> ro_last_o == (chk_taken_q + 1'b1 == CHK_HDR_LEN + CHK_SMP_BYTES * CHK_W'(hdr_i.n_cap)))
  else $error("vs_readout: ro_last_o not exactly on the final byte");

  a_silent_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_done_q |-> !ro_valid_o && !ro_last_o && (ro_data_o == '0))
  else $error("vs_readout: a byte after the final one before arm");
`endif

endmodule

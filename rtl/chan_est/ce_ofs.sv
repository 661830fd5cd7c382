// chan_est frame offset: h of the framer's share of D for the frame's offset, f (128 - f)
// of the step fraction f between the two copies or, near a whole spacing, the table
// HW_NEAR; taken from the framer's pulse and offset as the framer takes them, pending until
// a reference window 0 opens and then held for that frame (specification, chan_est,
// "Bit-true arithmetic", the framer's share of D, and "Schedule", frame offset).

module ce_ofs
  import ce_pkg::*;
(
    input  logic                      clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n is also read by the assertions' disable iff, which is not logic.
    input  logic                      rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic                      sym_start_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the offset's fraction of a spacing, its low bits, moves the framer's share;
    // the upper bits are read by the assertions alone.
    input  logic signed [  CFO_W-1:0] cfo_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      cfo_valid_i,
    input  logic                      enable_i,
    input  logic                      store_open_i,  // a reference window 0 opens
    output logic        [OFS_H_W-1:0] frame_h_o
);

  localparam logic [OFS_H_W-1:0] STEPS = OFS_H_W'(1 << OFS_F_W);  // 128 fractions a step
  localparam logic [OFS_M_W-1:0] NEAR_LIM = OFS_M_W'(OFS_NEAR_LIM);
  localparam int unsigned NEAR_IDX_W = $clog2(OFS_NEAR_N);

  // Control state (reset): both decide the correction of the next estimate.
  logic [   OFS_H_W-1:0] pending_h_q;
  logic [   OFS_H_W-1:0] frame_h_q;

  logic                  pulse;
  logic [   OFS_F_W-1:0] fraction;
  logic [   OFS_M_W-1:0] spacing_frac;
  logic [   OFS_M_W-1:0] spacing_dist;
  logic                  near_whole;
  logic [NEAR_IDX_W-1:0] near_idx;
  logic [   OFS_H_W-1:0] step_h;
  logic [   OFS_H_W-1:0] near_h;
  logic [   OFS_H_W-1:0] pulse_h;

  // The framer's pulse; without a valid offset it rotates by 0, so h is 0.
  assign pulse = sym_start_i && enable_i;
  assign fraction = cfo_i[OFS_F_W-1:0];
  assign step_h = OFS_H_W'(fraction) * (STEPS - OFS_H_W'(fraction));
  // Within OFS_NEAR_LIM of a whole spacing the phase sweeps under three steps a window
  // and the copies' rounding errors do not mix: the share comes from the table. The
  // magnitude of -2^15 reads as 2^15 (unsigned), far from any whole spacing.
  assign spacing_frac = cfo_i[OFS_M_W-1:0];
  assign spacing_dist = spacing_frac[OFS_M_W-1] ? (~spacing_frac + 1'b1) : spacing_frac;
  assign near_whole = (spacing_dist < NEAR_LIM);
  assign near_idx = near_whole ? spacing_dist[OFS_NEAR_SHIFT+:NEAR_IDX_W] : '0;
  assign near_h = OFS_H_W'(HW_NEAR[near_idx]);
  assign pulse_h = !cfo_valid_i ? '0 : (near_whole ? near_h : step_h);

  // The pending h stands in the opening clock, so a pulse in that clock counts for the
  // next opening.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_h_q <= '0;
      frame_h_q   <= '0;
    end else begin
      if (pulse) begin
        pending_h_q <= pulse_h;
      end
      if (store_open_i) begin
        frame_h_q <= pending_h_q;
      end
    end
  end

  assign frame_h_o = frame_h_q;

  // ---- assertions
`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({sym_start_i, store_open_i}));
  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) sym_start_i |-> !$isunknown(enable_i));
  a_offset_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |-> !$isunknown(cfo_valid_i));
  a_offset_known :
  assert property (@(posedge clk) disable iff (!rst_n) pulse && cfo_valid_i |-> !$isunknown(cfo_i))
  else $error("ce_ofs: unknown offset at the framer's pulse");
  a_near_index :
  assert property (@(posedge clk) disable iff (!rst_n) pulse && near_whole |->
      32'(near_idx) < OFS_NEAR_N);
  a_pulse_h_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pulse |-> 32'(pulse_h) <= OFS_H_MAX);
  a_h_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pending_h_q) <= OFS_H_MAX && 32'(frame_h_q) <= OFS_H_MAX)
  else $error("ce_ofs: h above the largest share");
  a_pending_held :
  assert property (@(posedge clk) disable iff (!rst_n) !pulse |=> $stable(pending_h_q));
  a_frame_from_pending :
  assert property (@(posedge clk) disable iff (!rst_n) store_open_i |=> frame_h_q == $past(
      pending_h_q
  ))
  else $error("ce_ofs: frame h not the pending h of the opening clock");
  a_frame_held :
  assert property (@(posedge clk) disable iff (!rst_n) !store_open_i |=> $stable(frame_h_q));
`endif

endmodule

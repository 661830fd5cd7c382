// Cover points of the pin readout, bound into every vs_readout: an arm pulse that
// aborts the readout in the header and in the samples, a rising ro_next_i while
// ro_valid_o is low, and a readout run to its last byte (specification, "Readout").

module vs_cov_readout (
    input logic clk,
    input logic rst_n,
    input logic arm_i,
    input logic frozen_i,
    input logic ro_next_i,
    input logic ro_valid_o,
    input logic ro_last_o,
    input logic header_done  // the header has been sent, sample bytes now
);

  logic next_prev_q;
  logic started_q;  // a byte was offered since frozen_i rose
  logic done_q;  // the last byte was taken

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_prev_q <= 1'b0;
      started_q   <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      next_prev_q <= ro_next_i;
      if (arm_i || !frozen_i) begin
        started_q <= 1'b0;
        done_q    <= 1'b0;
      end else begin
        if (ro_valid_o) started_q <= 1'b1;
        if (ro_valid_o && ro_last_o && ro_next_i) done_q <= 1'b1;
      end
    end
  end

  c_abort_in_header :
  cover property (@(posedge clk) disable iff (!rst_n)
      arm_i && frozen_i && started_q && !done_q && !header_done);

  c_abort_in_samples :
  cover property (@(posedge clk) disable iff (!rst_n) arm_i && frozen_i && !done_q && header_done);

  c_next_rise_valid_low :
  cover property (@(posedge clk) disable iff (!rst_n)
      frozen_i && !arm_i && ro_next_i && !next_prev_q && !ro_valid_o);

  c_readout_complete :
  cover property (@(posedge clk) disable iff (!rst_n) frozen_i && !done_q ##1 done_q);

endmodule

bind vs_readout vs_cov_readout u_cov_readout (
    .clk        (clk),
    .rst_n      (rst_n),
    .arm_i      (arm_i),
    .frozen_i   (frozen_i),
    .ro_next_i  (ro_next_i),
    .ro_valid_o (ro_valid_o),
    .ro_last_o  (ro_last_o),
    .header_done(in_samples_q)
);

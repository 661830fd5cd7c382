// Cover points of the hold timeout, bound into every agc_hold: a release after
// hold_max samples, hold_i falling after a release and rising again, a release in
// the enable-edge clock (specification, "Interface", "Hold and its timeout").

module agc_cov_hold (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic hold_i,
    input logic hold_o,
    input logic release_now
);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) release_now ##1 hold_i && !hold_o);
  c_fall_after_release :
  cover property (@(posedge clk) disable iff (!rst_n) hold_i && !hold_o ##1 !hold_i ##1 hold_i);
  c_release_at_clear :
  cover property (@(posedge clk) disable iff (!rst_n) release_now && clear_i);
  c_hold_ends_before_release :
  cover property (@(posedge clk) disable iff (!rst_n) hold_o ##1 !hold_i);

endmodule

bind agc_hold agc_cov_hold u_cov_hold (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .hold_i     (hold_i),
    .hold_o     (hold_o),
    .release_now(release_now)
);

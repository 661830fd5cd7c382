// Unit bench of the leading-one log converter ce_log (chan_est specification, "Bit-true
// arithmetic", Leading-one log converter): LG(x) exact against the model two clocks after
// the request, for every x up to 2^17, every power of two and its neighbours up to 2^42,
// random 42-bit values of every length, and zero; requests every clock and with gaps.

module tb_ce_log
  import cem_dpi_pkg::*;
;

  localparam int HALF_PERIOD = 5;
  localparam int MAX_REPORTED = 30;
  localparam int LAT = 2;  // two registered stages

  logic               clk;
  logic               rst_n;
  ce_pkg::ce_lg_req_t req;
  ce_pkg::ce_lg_rsp_t rsp;

  ce_log dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req_i(req),
      .rsp_o(rsp)
  );

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  int n_errors = 0;
  longint n_checked = 0;
  longint pipe_x[LAT+1];
  bit pipe_v[LAT+1];

  function automatic void fail(input string msg);
    n_errors++;
    if (n_errors <= MAX_REPORTED) $display("ERROR: %s", msg);
  endfunction

  // One clock: check the response due now, then present the next request.
  task automatic step(input bit valid, input longint x);
    @(negedge clk);
    if (pipe_v[LAT]) begin
      if (rsp.valid !== 1'b1) fail($sformatf("no response for x = %0d", pipe_x[LAT]));
      else if (pipe_x[LAT] == 0) begin
        if (rsp.zero !== 1'b1) fail("x = 0 without the zero flag");
      end else if (rsp.zero !== 1'b0 || int'(rsp.lg) != cem_lg(pipe_x[LAT]))
        fail($sformatf(
             "LG(%0d) = %0d zero %b, model %0d", pipe_x[LAT], rsp.lg, rsp.zero, cem_lg(pipe_x[LAT])
             ));
      n_checked++;
    end else if (rsp.valid !== 1'b0) fail("a response without a request");
    for (int k = LAT; k > 0; k--) begin
      pipe_v[k] = pipe_v[k-1];
      pipe_x[k] = pipe_x[k-1];
    end
    pipe_v[1] = valid;
    pipe_x[1] = x;
    req.valid = valid;
    req.x = 42'(x);
  endtask

  initial run();

  task automatic run();
    rst_n = 1'b0;
    req   = '0;
    for (int k = 0; k <= LAT; k++) pipe_v[k] = 1'b0;
    begin
      string names[$];
      ce_tb_pkg::read_cases("ce_unit_log", names);
      cem_rng_seed(cem_seed(names[0]));
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    step(1'b1, 0);
    for (longint x = 1; x < (1 << 17); x++) step(1'b1, x);
    for (int p = 0; p < 42; p++) begin
      step(1'b1, longint'(1) << p);
      step(1'b1, (longint'(1) << p) - 1);
      step(1'b0, 0);
      step(1'b1, (longint'(1) << p) + 1);
      step(1'b1, (longint'(2) << p) - 1);
    end
    for (int k = 0; k < 200000; k++) begin
      int len = cem_rng_range(1, 42);
      longint x = (longint'(cem_rng_u32()) << 32 | longint'(cem_rng_u32())) & ((longint'(1) << len) - 1);
      x |= longint'(1) << (len - 1);
      step(cem_rng_range(0, 4) != 0, x);
    end
    repeat (LAT + 1) step(1'b0, 0);
    $display("ce_unit_log: %0d conversions checked", n_checked);
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", n_errors);
      $fatal(1, "errors");
    end
  endtask

endmodule

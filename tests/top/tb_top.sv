// Top-level bench of volley_sync: 80 MHz clock, reset, the block in its default
// configuration with the bound checker, the edge monitor and the test selection
// +test=e2e|corners|stream|targets|arm|transients|after_transient (transients with
// +classes=impulse,ringing,burst,noise). Seed names come from the folder given by
// +cases=<dir>, by default ../../tests/cases (the bench runs in build/<test>/). With
// GATE_LEVEL the block is its synthesized netlist: pins only, no bound checker.

module tb_top;
  import vs_pkg::*;
  import tb_top_pkg::*;
  import tb_top_transient_pkg::*;

  localparam int unsigned CLK_HALF_PERIOD = 6250;  // ps: 12.5 ns, 80 MHz
  localparam longint unsigned LIMIT_E2E = 12_000_000;
  localparam longint unsigned LIMIT_CORNERS = 12_000_000;
  localparam longint unsigned LIMIT_STREAM = 20_000_000;
  localparam longint unsigned LIMIT_TARGETS = 16_000_000;
  localparam longint unsigned LIMIT_ARM = 24_000_000;
  localparam longint unsigned LIMIT_TRANSIENTS = 100_000_000;
  localparam longint unsigned LIMIT_AFTER = 30_000_000;

  logic clk = 1'b0;
  always #(CLK_HALF_PERIOD) clk = ~clk;

  tb_top_if bus (.clk(clk));

`ifdef GATE_LEVEL
  // The netlist has no parameters: it is the default configuration.
  volley_sync dut (
      .clk        (clk),
      .rst_n      (bus.rst_n),
      .smp_valid_i(bus.smp_valid_i),
      .smp_i_i    (bus.smp_i_i),
      .smp_q_i    (bus.smp_q_i),
      .arm_i      (bus.arm_i),
      .thresh_i   (bus.thresh_i),
      .ro_next_i  (bus.ro_next_i),
      .det_o      (bus.det_o),
      .sym_start_o(bus.sym_start_o),
      .cfo_o      (bus.cfo_o),
      .cfo_valid_o(bus.cfo_valid_o),
      .frozen_o   (bus.frozen_o),
      .clip_o     (bus.clip_o),
      .overrun_o  (bus.overrun_o),
      .ro_data_o  (bus.ro_data_o),
      .ro_valid_o (bus.ro_valid_o),
      .ro_last_o  (bus.ro_last_o)
  );
`else
  volley_sync #(
      .CFG(VS_CFG_DEFAULT)
  ) dut (
      .clk        (clk),
      .rst_n      (bus.rst_n),
      .smp_valid_i(bus.smp_valid_i),
      .smp_i_i    (bus.smp_i_i),
      .smp_q_i    (bus.smp_q_i),
      .arm_i      (bus.arm_i),
      .thresh_i   (bus.thresh_i),
      .ro_next_i  (bus.ro_next_i),
      .det_o      (bus.det_o),
      .sym_start_o(bus.sym_start_o),
      .cfo_o      (bus.cfo_o),
      .cfo_valid_o(bus.cfo_valid_o),
      .frozen_o   (bus.frozen_o),
      .clip_o     (bus.clip_o),
      .overrun_o  (bus.overrun_o),
      .ro_data_o  (bus.ro_data_o),
      .ro_valid_o (bus.ro_valid_o),
      .ro_last_o  (bus.ro_last_o)
  );
`endif

`ifndef GATE_LEVEL
  // P and R of every result against the model, for the whole run of every test; the
  // engine idle after every arm pulse.
  bind volley_sync vs_top_checker u_top_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .res_i       (u_corr.res_o),
      .frozen_i    (frozen_o),
      .ro_valid_i  (ro_valid_o),
      .ro_last_i   (ro_last_o),
      .arm_pulse_i (arm_pulse),
      .smp_i       (smp),
      .ram_req_i   (ram_req),
      .mul_req_i   (mul_req),
      .mul_rsp_i   (mul_rsp),
      .frame_end_i (frame_end),
      .cordic_req_i(cordic_req),
      .cordic_rsp_i(cordic_rsp)
  );
`else
  // A netlist's correlator results and arm pulse are not visible: each expected
  // result is dropped at its edge unchecked, so the pins alone decide the test.
  longint unsigned n_results_unseen = 0;
`endif

  tb_env             env;
  tb_transient_tests tests;
  longint unsigned   edge_limit = LIMIT_E2E;

  // The monitor: counts the edges and checks every output at every edge.
  always @(posedge clk) begin
    bus.edge_num = bus.edge_num + 1;
`ifdef GATE_LEVEL
    while (exp_results.size() > 0 && exp_results[0].edge_num <= bus.edge_num) begin
      void'(exp_results.pop_front());
      n_results_unseen++;
    end
`endif
    if (env != null) env.sb.on_edge(bus.edge_num);
    if (bus.edge_num > edge_limit)
      abort($sformatf("global cycle limit of %0d clocks reached", edge_limit));
  end

  initial begin
    string test_name;
    string cases_dir;
    string classes;
    longint unsigned seed;
    bus.edge_num = 0;
    bus.rst_n = 1'b0;  // in reset from time 0
    bus.smp_valid_i = 1'b0;
    bus.smp_i_i = '0;
    bus.smp_q_i = '0;
    bus.arm_i = 1'b0;
    bus.thresh_i = '0;
    bus.ro_next_i = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "e2e";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "../../tests/cases";
    if (!$value$plusargs("classes=%s", classes)) classes = "impulse,ringing,burst,noise";
    case (test_name)
      "e2e": edge_limit = LIMIT_E2E;
      "corners": edge_limit = LIMIT_CORNERS;
      "stream": edge_limit = LIMIT_STREAM;
      "targets": edge_limit = LIMIT_TARGETS;
      "arm": edge_limit = LIMIT_ARM;
      "transients": edge_limit = LIMIT_TRANSIENTS;
      "after_transient": edge_limit = LIMIT_AFTER;
      default:
      abort($sformatf(
            "unknown test %s (e2e, corners, stream, targets, arm, transients, after_transient)",
            test_name
            ));
    endcase
    void'($value$plusargs("max_cycles=%d", edge_limit));
    seed  = longint'(vsm_dpi_pkg::vsm_seed({"tb_top/", test_name}));
    env   = new(bus, cases_dir, seed);
    tests = new(env);
    $display("tb_top: test %s, seed names from %s, cycle limit %0d", test_name, cases_dir,
             edge_limit);
    env.power_on_reset(8);
    case (test_name)
      "e2e": tests.test_e2e();
      "corners": tests.test_corners();
      "stream": tests.test_stream();
      "arm": tests.test_arm();
      "transients": tests.test_transients(classes);
      "after_transient": tests.test_after_transient();
      default: tests.test_targets();
    endcase
    finish_test(test_name);
  end

  task automatic finish_test(string test_name);
    env.wait_settled();
    repeat (4) @(negedge clk);
    if (exp_results.size() != 0) fail($sformatf("%0d results never came", exp_results.size()));
    if (tests.n_parts_run != tests.n_parts_planned)
      fail($sformatf("%0d of %0d parts of the test ran", tests.n_parts_run, tests.n_parts_planned));
`ifndef GATE_LEVEL
    if (n_results != n_ran - n_ran_cancelled)
      fail($sformatf("%0d results for %0d frames that ran", n_results, n_ran - n_ran_cancelled));
    if (n_results == 0) fail("the bind checker compared no result");
    if (n_arm_pulses != longint'(env.arm_drv.n_arms))
      fail($sformatf("%0d arm pulses seen for %0d arms", n_arm_pulses, env.arm_drv.n_arms));
`else
    $display("tb_top: %s: gate level, %0d results and %0d arm pulses internal, not compared",
             test_name, n_results_unseen, env.arm_drv.n_arms);
`endif
    $display("tb_top: %s: %0d edges checked, %0d strobes (%0d accepted, %0d early), %0d arms",
             test_name, env.sb.n_edges_checked, env.pred.n_strobes, env.pred.n_accepted,
             env.pred.n_early, env.arm_drv.n_arms);
    $display("tb_top: %s: %0d results compared with the direct sums, %0d readouts", test_name,
             n_results, env.host.n_readouts);
    if (n_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("tb_top: %0d errors", n_errors);
      $display("TEST FAILED: %s", first_error);
      $fatal(1, "%s", first_error);
    end
  endtask

endmodule

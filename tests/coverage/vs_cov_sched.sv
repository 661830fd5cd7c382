// Cover points of the slot scheduler, bound into every vs_slot_sched: the arm
// pulse in every frame cycle 0 to 35 of a frame that runs (specification,
// "Interface", the arm edge; "Sample frame and slot table").

module vs_cov_sched
  import vs_pkg::*;
#(
    parameter type SMP_T = vs_smp_t
) (
    input logic clk,
    input logic rst_n,
    input logic arm_i,
    input logic run_i,
    input SMP_T smp_i
);

  localparam int unsigned LAST_CYCLE = SLOT_DECIDE;  // the decision clock of a frame

  // Bit k: a frame that runs is in its frame cycle k in this clock.
  logic [LAST_CYCLE:0] in_flight;
  logic [LAST_CYCLE:1] in_flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_flight_q <= '0;
    else if (arm_i) in_flight_q <= '0;  // the arm pulse cancels every frame in flight
    else in_flight_q <= in_flight[LAST_CYCLE-1:0];
  end

  assign in_flight = {in_flight_q, smp_i.valid && run_i};

  // One sample per frame in flight at the arm pulse, with its frame cycle.
  int unsigned arm_cycle;

  covergroup cg_sched_arm;
    cp_arm_cycle: coverpoint arm_cycle {bins cycle[] = {[0 : LAST_CYCLE]};}
  endgroup

  cg_sched_arm arm_cg = new();

  always @(posedge clk) begin
    if (rst_n && arm_i) begin
      for (int unsigned cycle = 0; cycle <= LAST_CYCLE; cycle++) begin
        if (in_flight[cycle]) begin
          arm_cycle = cycle;
          arm_cg.sample();
        end
      end
    end
  end

endmodule

bind vs_slot_sched vs_cov_sched #(
    .SMP_T(SMP_T)
) u_cov_sched (
    .clk  (clk),
    .rst_n(rst_n),
    .arm_i(arm_i),
    .run_i(run_i),
    .smp_i(smp_i)
);

// Cover points of the front end, bound into every ff_front: strobe spacing, early
// strobes and the wrap of the accepted-sample index (specification, fft_framer,
// "Interface", timing reference).

module ff_cov_front
  import ff_pkg::*;
#(
    parameter ff_cfg_t CFG   = FF_CFG_DEFAULT,
    parameter type     SMP_T = ff_smp_t
) (
    input logic clk,
    input logic rst_n,
    input logic smp_valid_i,
    input SMP_T smp_o,
    input logic early_o
);

  localparam int unsigned GAP_W = 9;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam logic [GAP_W-1:0] CPS = GAP_W'(CFG.clks_per_sample);
  localparam logic [IDX_W-1:0] IDX_LAST = '1;

  // Clocks from the strobe of the last accepted sample (frame cycle -1) to now.
  logic [GAP_W-1:0] since_accept_q;
  logic             accepted_once_q;
  logic             last_was_top_q;
  logic [GAP_W-1:0] gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept_q  <= GAP_MAX;
      accepted_once_q <= 1'b0;
      last_was_top_q  <= 1'b0;
    end else begin
      if (smp_o.valid) since_accept_q <= GAP_W'(2);
      else if (since_accept_q != GAP_MAX) since_accept_q <= since_accept_q + 1'b1;
      if (smp_o.valid) accepted_once_q <= 1'b1;
      if (smp_o.valid) last_was_top_q <= (smp_o.idx == IDX_LAST);
    end
  end

  assign gap = smp_o.valid ? GAP_W'(1) : since_accept_q;

  // Spacing against clks_per_sample: one early, exact, one late, much later.
  covergroup cg_ff_front_strobe;
    cp_gap: coverpoint gap {
      bins early_other = {[1 : CPS - 2]};
      bins early_by_one = {CPS - 1};
      bins exact = {CPS};
      bins late_by_one = {CPS + 1};
      bins later = {[CPS + 2 : GAP_MAX]};
    }
  endgroup

  cg_ff_front_strobe strobe_cg = new();

  always @(posedge clk) begin
    if (rst_n && smp_valid_i && accepted_once_q) strobe_cg.sample();
  end

  c_early_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) early_o ##1 !smp_o.valid);

  c_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) smp_o.valid && last_was_top_q && smp_o.idx == '0);

endmodule

bind ff_front ff_cov_front #(
    .CFG  (CFG),
    .SMP_T(SMP_T)
) u_cov_front (
    .clk        (clk),
    .rst_n      (rst_n),
    .smp_valid_i(smp_valid_i),
    .smp_o      (smp_o),
    .early_o    (early_o)
);

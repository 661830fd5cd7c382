// Cover points of the sample front end, bound into every agc_front: strobes one
// clock early, on time and one late, an early strobe flagged, both rails of I and
// Q, flags cleared by the enable edge (specification, "Interface", "Pacing, clip
// and overrun").

module agc_cov_front
  import agc_pkg::*;
#(
    parameter agc_cfg_t CFG   = AGC_CFG_DEFAULT,
    parameter type      SMP_T = agc_smp_t
) (
    input logic clk,
    input logic rst_n,
    input logic clear_i,
    input logic smp_valid_i,
    input SMP_T smp_o,
    input logic clip_o,
    input logic overrun_o
);

  localparam int unsigned GAP_W = 9;
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam logic [GAP_W-1:0] GAP_EXACT = GAP_W'(CFG.clks_per_sample);
  localparam logic signed [SAMPLE_W-1:0] RAIL_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] RAIL_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Clocks from the strobe of the last accepted sample to now.
  logic [GAP_W-1:0] since_accept_q;
  logic             accepted_once_q;
  logic [GAP_W-1:0] gap;
  logic [      2:0] rel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept_q  <= GAP_MAX;
      accepted_once_q <= 1'b0;
    end else begin
      if (smp_o.valid) since_accept_q <= GAP_W'(2);
      else if (since_accept_q != GAP_MAX) since_accept_q <= since_accept_q + 1'b1;
      if (smp_o.valid) accepted_once_q <= 1'b1;
    end
  end

  assign gap = smp_o.valid ? GAP_W'(1) : since_accept_q;
  // The spacing relative to clks_per_sample: far early, one early, exact, one late, later.
  assign rel = (gap + 1'b1 < GAP_EXACT) ? 3'd0 : (gap + 1'b1 == GAP_EXACT) ? 3'd1 :
      (gap == GAP_EXACT) ? 3'd2 : (gap == GAP_EXACT + 1'b1) ? 3'd3 : 3'd4;

  covergroup cg_agc_front_strobe;
    cp_gap: coverpoint rel {
      bins early = {0};
      bins one_early = {1};
      bins exact = {2};
      bins one_late = {3};
      bins later = {4};
    }
  endgroup

  covergroup cg_agc_front_rail;
    cp_i: coverpoint smp_o.i {bins rail_min = {RAIL_MIN}; bins rail_max = {RAIL_MAX};}
    cp_q: coverpoint smp_o.q {bins rail_min = {RAIL_MIN}; bins rail_max = {RAIL_MAX};}
  endgroup

  cg_agc_front_strobe strobe_cg = new();
  cg_agc_front_rail   rail_cg = new();

  always @(posedge clk) begin
    if (rst_n && smp_valid_i && accepted_once_q) strobe_cg.sample();
    if (rst_n && smp_o.valid) rail_cg.sample();
  end

  c_early_overrun :
  cover property (@(posedge clk) disable iff (!rst_n)
      smp_valid_i && accepted_once_q && rel < 3'd2 ##1 overrun_o && !smp_o.valid);
  c_clear_clip :
  cover property (@(posedge clk) disable iff (!rst_n) clear_i && clip_o ##1 !clip_o);
  c_clear_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) clear_i && overrun_o ##1 !overrun_o);

endmodule

bind agc_front agc_cov_front #(
    .CFG  (CFG),
    .SMP_T(SMP_T)
) u_cov_front (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear_i    (clear_i),
    .smp_valid_i(smp_valid_i),
    .smp_o      (smp_o),
    .clip_o     (clip_o),
    .overrun_o  (overrun_o)
);

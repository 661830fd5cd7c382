// Cover points of the detector, bound into every vs_detect: every state and every
// transition with its cause, the arm pulse in every state, the error cases of the
// specification's section "Detection", the angles and offsets at the corners,
// N_CAP and the saturating counters.

module vs_cov_detect
  import vs_pkg::*;
#(
    parameter vs_cfg_t CFG = VS_CFG_DEFAULT,
    parameter type RES_T = vs_corr_res_t,
    parameter type HDR_T = vs_hdr_t
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    arm_i,
    input RES_T                    res_i,
    input vs_state_e               state_o,
    input HDR_T                    hdr_o,
    input logic                    det_o,
    input logic signed [CFO_W-1:0] cfo_o,
    input logic                    cfo_valid_o,
    input logic                    frozen_o,
    // Decisions of the detector, in their decision clock.
    input logic                    max_timeout,
    input logic                    fine_reject,
    input logic                    edge_reject,
    input logic                    fine_take,    // a new fine maximum
    input logic                    cmp,          // cmp(n) of the result decided now
    input logic                    r_ge_cr       // its energy condition R_scaled >= cr
);

  typedef enum logic [4:0] {
    TR_NONE,
    TR_IDLE_SEARCH,
    TR_SEARCH_REARM,
    TR_SEARCH_MAXSEARCH,
    TR_MAXSEARCH_FINE,
    TR_MAXSEARCH_TIMEOUT,
    TR_MAXSEARCH_ARM,
    TR_FINE_ESTIMATE,
    TR_FINE_REJECT,
    TR_FINE_EDGE,
    TR_FINE_ARM,
    TR_ESTIMATE_POST,
    TR_ESTIMATE_ARM,
    TR_POST_FROZEN,
    TR_POST_ARM,
    TR_FROZEN_ARM,
    TR_OTHER
  } transition_e;

  localparam logic [NCAP_W-1:0] DEPTH_CAP = NCAP_W'(CFG.depth);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic [IDX_W-1:0] IDX_LAST = '1;
  localparam int unsigned WR_COARSE = 2 * CFG.short_len;
  // +-0.05 spacings around half a spacing; a spacing is 2^16 LSB of cfo.
  localparam int CFO_HALF = 1 << 15;
  localparam int CFO_NEAR = 3277;
  localparam logic signed [CFO_W-1:0] CFO_HALF_LO = CFO_W'(CFO_HALF - CFO_NEAR);
  localparam logic signed [CFO_W-1:0] CFO_HALF_HI = CFO_W'(CFO_HALF + CFO_NEAR);
  // Angles within 1/64 of a circle of +-pi (2^16 per circle).
  localparam logic [ANG_W-1:0] PI_BELOW_LO = 16'h7C00;
  localparam logic [ANG_W-1:0] PI_ABOVE_HI = 16'h83FF;
  localparam logic [ANG_W-1:0] ANG_PI = 16'h8000;

  vs_state_e prev_state_q;
  logic arm_q;
  logic timeout_q;
  logic reject_q;
  logic edge_q;
  logic last_res_top_q;  // the last result read had the largest index
  logic [7:0] results_q;  // coarse results since arm, saturating at WR_COARSE
  logic fmax_cmp_q;  // cmp of the fine maximum so far
  logic fmax_energy_q;  // energy condition of the fine maximum so far
  logic fine_max_cmp;
  logic fine_max_energy;
  transition_e trans;

  always_ff @(posedge clk) begin
    if (fine_take) begin
      fmax_cmp_q    <= cmp;
      fmax_energy_q <= r_ge_cr;
    end
  end
  assign fine_max_cmp    = fine_take ? cmp : fmax_cmp_q;
  assign fine_max_energy = fine_take ? r_ge_cr : fmax_energy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_state_q   <= ST_IDLE;
      arm_q          <= 1'b0;
      timeout_q      <= 1'b0;
      reject_q       <= 1'b0;
      edge_q         <= 1'b0;
      last_res_top_q <= 1'b0;
      results_q      <= '0;
    end else begin
      prev_state_q <= state_o;
      arm_q        <= arm_i;
      timeout_q    <= max_timeout && !arm_i;
      reject_q     <= fine_reject && !arm_i;
      edge_q       <= edge_reject && !arm_i;
      if (res_i.valid) last_res_top_q <= (res_i.idx == IDX_LAST);
      if (arm_i) results_q <= '0;
      else if (res_i.valid && results_q != 8'(WR_COARSE)) results_q <= results_q + 1'b1;
    end
  end

  // The transition into this clock's state and its cause.
  always_comb begin
    trans = TR_OTHER;
    if (arm_q) begin
      unique case (prev_state_q)
        ST_IDLE: trans = TR_IDLE_SEARCH;
        ST_SEARCH: trans = TR_SEARCH_REARM;
        ST_MAXSEARCH: trans = TR_MAXSEARCH_ARM;
        ST_FINE: trans = TR_FINE_ARM;
        ST_ESTIMATE: trans = TR_ESTIMATE_ARM;
        ST_POST: trans = TR_POST_ARM;
        ST_FROZEN: trans = TR_FROZEN_ARM;
        default: trans = TR_OTHER;
      endcase
      if (state_o != ST_SEARCH) trans = TR_OTHER;
    end else if (state_o == prev_state_q) begin
      trans = TR_NONE;
    end else begin
      unique case ({
        prev_state_q, state_o
      })
        {ST_SEARCH, ST_MAXSEARCH} : trans = TR_SEARCH_MAXSEARCH;
        {ST_MAXSEARCH, ST_FINE} : trans = TR_MAXSEARCH_FINE;
        {ST_MAXSEARCH, ST_SEARCH} : trans = timeout_q ? TR_MAXSEARCH_TIMEOUT : TR_OTHER;
        {ST_FINE, ST_ESTIMATE} : trans = TR_FINE_ESTIMATE;
        {ST_FINE, ST_SEARCH} : trans = reject_q ? TR_FINE_REJECT : edge_q ? TR_FINE_EDGE : TR_OTHER;
        {ST_ESTIMATE, ST_POST} : trans = TR_ESTIMATE_POST;
        {ST_POST, ST_FROZEN} : trans = TR_POST_FROZEN;
        default: trans = TR_OTHER;
      endcase
    end
  end

  covergroup cg_det_state;
    cp_state: coverpoint state_o {
      bins idle = {ST_IDLE};
      bins search = {ST_SEARCH};
      bins maxsearch = {ST_MAXSEARCH};
      bins fine = {ST_FINE};
      bins estimate = {ST_ESTIMATE};
      bins post = {ST_POST};
      bins frozen = {ST_FROZEN};
    }
  endgroup

  covergroup cg_det_transition;
    cp_transition: coverpoint trans {
      bins idle_search_arm = {TR_IDLE_SEARCH};
      bins search_search_arm = {TR_SEARCH_REARM};
      bins search_maxsearch = {TR_SEARCH_MAXSEARCH};
      bins maxsearch_fine = {TR_MAXSEARCH_FINE};
      bins maxsearch_search_timeout = {TR_MAXSEARCH_TIMEOUT};
      bins maxsearch_search_arm = {TR_MAXSEARCH_ARM};
      bins fine_estimate = {TR_FINE_ESTIMATE};
      bins fine_search_reject = {TR_FINE_REJECT};
      bins fine_search_edge = {TR_FINE_EDGE};
      bins fine_search_arm = {TR_FINE_ARM};
      bins estimate_post = {TR_ESTIMATE_POST};
      bins estimate_search_arm = {TR_ESTIMATE_ARM};
      bins post_frozen = {TR_POST_FROZEN};
      bins post_search_arm = {TR_POST_ARM};
      bins frozen_search_arm = {TR_FROZEN_ARM};
    }
  endgroup

  // The state in the clock of the arm pulse.
  covergroup cg_det_arm;
    cp_arm_state: coverpoint state_o {
      bins idle = {ST_IDLE};
      bins search = {ST_SEARCH};
      bins maxsearch = {ST_MAXSEARCH};
      bins fine = {ST_FINE};
      bins estimate = {ST_ESTIMATE};
      bins post = {ST_POST};
      bins frozen = {ST_FROZEN};
    }
  endgroup

  cg_det_state      state_cg = new();
  cg_det_transition transition_cg = new();
  cg_det_arm        arm_cg = new();

  always @(posedge clk) begin
    if (rst_n) state_cg.sample();
    if (rst_n && trans != TR_NONE) transition_cg.sample();
    if (rst_n && arm_i) arm_cg.sample();
  end

  // ---- error cases of section "Detection"
  c_err_all_zero :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_i.valid && !res_i.fine && state_o == ST_SEARCH && results_q == 8'(WR_COARSE)
      && res_i.p_re == '0 && res_i.p_im == '0 && res_i.r == '0);

  c_err_tiny_energy :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_i.valid && !res_i.fine && state_o == ST_SEARCH && results_q == 8'(WR_COARSE)
      && res_i.r_scaled != '0 && res_i.r_scaled < RSC_W'(CFG.r_min));

  c_err_search_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) max_timeout && !arm_i);

  c_err_fine_fails_compare :
  cover property (@(posedge clk) disable iff (!rst_n) fine_reject && !arm_i && !fine_max_cmp);

  c_err_fine_fails_energy :
  cover property (@(posedge clk) disable iff (!rst_n)
      fine_reject && !arm_i && fine_max_cmp && !fine_max_energy);

  // A maximum taken at E is E itself; one taken earlier and on an edge is ws.
  c_err_edge_first :
  cover property (@(posedge clk) disable iff (!rst_n) edge_reject && !arm_i && !fine_take);

  c_err_edge_last :
  cover property (@(posedge clk) disable iff (!rst_n) edge_reject && !arm_i && fine_take);

  // Without a disable: the reset itself is the event.
  c_err_reset_in_operation :
  cover property (@(posedge clk) rst_n && state_o != ST_IDLE ##1 !rst_n);

  // ---- corners of the estimate
  c_coarse_angle_below_pi :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      det_o
  ) && hdr_o.thc >= PI_BELOW_LO && hdr_o.thc < ANG_PI);

  c_coarse_angle_above_minus_pi :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      det_o
  ) && hdr_o.thc >= ANG_PI && hdr_o.thc <= PI_ABOVE_HI);

  c_fine_angle_below_pi :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      cfo_valid_o
  ) && hdr_o.thf >= PI_BELOW_LO && hdr_o.thf < ANG_PI);

  c_fine_angle_above_minus_pi :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      cfo_valid_o
  ) && hdr_o.thf >= ANG_PI && hdr_o.thf <= PI_ABOVE_HI);

  c_cfo_near_plus_half :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      cfo_valid_o
  ) && cfo_o >= CFO_HALF_LO && cfo_o <= CFO_HALF_HI);

  c_cfo_near_minus_half :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      cfo_valid_o
  ) && cfo_o >= -CFO_HALF_HI && cfo_o <= -CFO_HALF_LO);

  // ---- capture length, index wrap and saturating counters
  c_ncap_below_depth :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(frozen_o) && hdr_o.n_cap < DEPTH_CAP);

  c_ncap_equal_depth :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(frozen_o) && hdr_o.n_cap == DEPTH_CAP);

  c_result_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_i.valid && last_res_top_q && res_i.idx == '0 && !arm_i);

  c_timeout_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      max_timeout && !arm_i && hdr_o.n_timeout == CNT_MAX);

  c_reject_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      fine_reject && !arm_i && hdr_o.n_reject == CNT_MAX);

  c_edge_count_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      edge_reject && !arm_i && hdr_o.n_edge == CNT_MAX);

endmodule

bind vs_detect vs_cov_detect #(
    .CFG  (CFG),
    .RES_T(RES_T),
    .HDR_T(HDR_T)
) u_cov_detect (
    .clk        (clk),
    .rst_n      (rst_n),
    .arm_i      (arm_i),
    .res_i      (res_i),
    .state_o    (state_o),
    .hdr_o      (hdr_o),
    .det_o      (det_o),
    .cfo_o      (cfo_o),
    .cfo_valid_o(cfo_valid_o),
    .frozen_o   (frozen_o),
    .max_timeout(max_timeout),
    .fine_reject(fine_reject),
    .edge_reject(edge_reject),
    .fine_take  (fine_take),
    .cmp        (cmp),
    .r_ge_cr    (flight_q.r_ge_cr)
);

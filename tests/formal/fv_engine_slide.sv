// Proof harness of the slide lemma of the engine proof: for any terms and any count
// since t0, the window sum of length WIN one sample on is the previous window sum with
// the entering terms added and, once the window is full, the leaving ones taken away.

module fv_engine_slide
  import fv_engine_sums_pkg::*;
#(
    parameter int unsigned WIN = 2  // a window length of the reduced configuration
) (
    input terms_t             a,
    input terms_t             b,
    input logic               b_neg,
    input logic   [CNT_W-1:0] since_t0_old
);

  localparam logic [CNT_W-1:0] CNT_SAT = '1;

  logic [CNT_W-1:0] since_t0_new;

  assign since_t0_new = (since_t0_old == CNT_SAT) ? since_t0_old : since_t0_old + 1'b1;

  if (WIN < 1 || WIN > WIN_MAX) begin : g_win_check
    $error("fv_engine_slide: window length outside 1 .. WIN_MAX");
  end

  always_comb begin
    a_slide :
    assert (window_sum(
        a, b, b_neg, 0, WIN, since_t0_new
    ) == slid_sum(
        window_sum(a, b, b_neg, 1, WIN, since_t0_old), a, b, b_neg, WIN, since_t0_new
    ));
  end

endmodule

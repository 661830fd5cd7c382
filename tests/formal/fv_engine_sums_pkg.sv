// Window sums of the engine proofs on the reduced configuration, written once for the
// engine harness (fv_engine) and the slide lemma (fv_engine_slide): the lemma proved
// on free terms is then the very formula that the engine harness assumes.

package fv_engine_sums_pkg;
  import vs_pkg::ACC_W;

  localparam int unsigned WIN_MAX = 4;  // the longest window of the reduced configuration
  localparam int unsigned CNT_W = 3;  // samples since t0, saturating at 7

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef acc_t [WIN_MAX:0] terms_t;  // one term at each window position 0 .. WIN_MAX

  // The sum over the positions base + j, j = 0 .. w-1 and j <= since_t0 (the window from
  // max(t0, n-w+1) to n), of a, then b added or subtracted, in the wrap-around arithmetic
  // of the accumulators.
  function automatic acc_t window_sum(input terms_t a, input terms_t b, input logic b_neg,
                                      input int unsigned base, input int unsigned w,
                                      input logic [CNT_W-1:0] since_t0);
    acc_t sum;
    sum = '0;
    for (int unsigned j = 0; j < WIN_MAX; j++) begin
      if (j < w && j <= 32'(since_t0)) begin
        sum = sum + a[base+j];
        sum = b_neg ? sum - b[base+j] : sum + b[base+j];
      end
    end
    return sum;
  endfunction

  // A window sum one sample on, in the order of the slot table: the entering terms
  // (position 0) added, and once the window is full the leaving ones (position w)
  // taken away.
  function automatic acc_t slid_sum(input acc_t sum, input terms_t a, input terms_t b,
                                    input logic b_neg, input int unsigned w,
                                    input logic [CNT_W-1:0] since_t0);
    acc_t next;
    next = sum + a[0];
    next = b_neg ? next - b[0] : next + b[0];
    if (32'(since_t0) >= w) begin
      next = next - a[w];
      next = b_neg ? next + b[w] : next - b[w];
    end
    return next;
  endfunction

endpackage

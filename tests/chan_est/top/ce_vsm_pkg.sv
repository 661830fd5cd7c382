// DPI-C imports of volley_sync's generator that only chan_est's benches use: the fixed
// preamble and the frame's truth (volley_sync specification, "Reference model").

package ce_vsm_pkg;

  import "DPI-C" function void vsm_gen_fixed_preamble(
    input int on,
    input int unsigned preamble_seed
  );
  import "DPI-C" function int vsm_gen_symbol(
    input int part,
    input int bin
  );
  import "DPI-C" function void vsm_gen_tap(
    input  int  d,
    output real re,
    output real im
  );

endpackage

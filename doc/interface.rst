Interface
=========

Ports of ``volley_sync``
------------------------

All outputs are driven from flops. "Sync" means synchronous to the
rising edge of ``clk``; "async" means the pin passes a two-flop
synchronizer (``vs_sync``) before any logic sees it; "quasi-static"
means sampled at a defined event and held stable by the host around it.

================  =====  ===  ============  =====  ===========================================
port              width  dir  timing class  reset  meaning
================  =====  ===  ============  =====  ===========================================
clk               1      in   clock         --     80 MHz system clock, the only clock
rst_n             1      in   async assert  --     active-low reset; asserted asynchronously,
                                                   released synchronously (integration rule)
smp_valid_i       1      in   sync          --     sample strobe, at most one accepted per
                                                   CLKS_PER_SAMPLE clocks
smp_i_i           12     in   sync          --     in-phase sample, two's complement
smp_q_i           12     in   sync          --     quadrature sample, two's complement
arm_i             1      in   async         --     rising edge arms (and re-arms) the block
thresh_i          8      in   quasi-static  --     threshold fraction thresh_i/256, sampled
                                                   with the arm edge
ro_next_i         1      in   async         --     readout handshake from the host
det_o             1      out  sync          0      frame detected (level, cleared on arm)
sym_start_o       1      out  sync          0      one-clock pulse at the first sample of the
                                                   second payload symbol (its cyclic prefix),
                                                   B + fine_lag + cp_len (B the boundary)
cfo_o             20     out  sync          0      combined offset, signed, 2^-25 cycles per
                                                   sample per LSB
cfo_valid_o       1      out  sync          0      cfo_o holds the estimate of this capture
frozen_o          1      out  sync          0      ring frozen, readout running or done
clip_o            1      out  sync          0      a full-scale sample was accepted since the
                                                   last arm or reset
overrun_o         1      out  sync          0      an early strobe was discarded since the last
                                                   arm or reset
ro_data_o         8      out  sync          0      readout byte
ro_valid_o        1      out  sync          0      readout byte valid (four-phase handshake)
ro_last_o         1      out  sync          0      the byte on ro_data_o is the last one
================  =====  ===  ============  =====  ===========================================

Integration requirements
------------------------

* ``rst_n`` is asserted asynchronously and released synchronously to
  ``clk`` by the integrator's reset controller. Every control flop has
  an asynchronous active-low reset; datapath registers that are always
  written before they are read have none.
* ``smp_valid_i``, ``smp_i_i`` and ``smp_q_i`` come from logic clocked
  by ``clk``.
* ``arm_i`` and ``ro_next_i`` may change at any time. Each passes its
  own two-flop synchronizer; a level must be held for at least three
  clocks to be seen. An ``arm_i`` already high at the release of
  ``rst_n`` counts as a rising edge (the synchronizer resets to 0).
* ``thresh_i`` is sampled in the clock of the arm pulse: three clocks
  after the clock in which ``arm_i`` rises, when the first synchronizer
  flop samples it cleanly; four if the rise meets that flop's sampling
  edge and the flop resolves to 0 (two synchronizer flops and the
  registered edge detector). The host holds it stable from one clock
  before ``arm_i`` rises until six clocks after.
* Blocks wired to one another are reset together, by the same
  ``rst_n``. Each block clears its output flops as soon as ``rst_n``
  falls, and its neighbour samples them with no synchronizer (for
  example ``det_o`` into agc_loop's ``hold_i``): a block reset alone
  can lose, repeat or mix one value in its neighbour.

Timing reference
----------------

Everything below counts in *frame cycles*. Frame cycle 0 of sample n
is the clock in which the front end presents accepted sample n (its
strobe was on ``smp_valid_i`` in the clock before, frame cycle -1).
The latencies that the tests check exactly:

===========================================  ==============================
event                                        clock (frame cycle)
===========================================  ==============================
strobe of sample n on smp_valid_i            -1 of n
clip_o rises for a full-scale sample n        0 of n
overrun_o rises for an early strobe          clock after the early strobe
sym_start_o pulse, sample B + SYM_PERIOD      1 of that sample
frozen_o rises, last written sample F         5 of F
det_o rises or falls on result(n)            36 of n
cfo_valid_o rises, window end sample E       70 of E
===========================================  ==============================

The arm edge
------------

The synchronized rising edge of ``arm_i`` is a one-clock pulse inside
the block, the *arm pulse*. At the end of that clock every unit starts
a new capture: the sample index restarts at 0, the pacing restarts, all
frames in flight are cancelled (no RAM access, product, accumulation or
result of a frame accepted before the arm pulse happens after it), the
CORDIC is flushed, flags, counters and outputs are cleared,
``thresh_i`` is latched and the detector enters SEARCH. A strobe in the
arm-pulse clock itself is the first strobe of the new capture: it is
accepted and gets index 0.

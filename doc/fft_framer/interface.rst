Interface
=========

Ports of ``fft_framer``
-----------------------

Every output is driven from a flop. "Sync" means synchronous to the
rising edge of ``clk``; "quasi-static" means sampled at a defined event
(here: the symbol-start pulse, and ``enable_i`` also at each window
advance) and held stable by the integrator around it.

==================  =====  ===  ============  =====  ==========================================
port                width  dir  timing class  reset  meaning
==================  =====  ===  ============  =====  ==========================================
clk                 1      in   clock         --     80 MHz, the only clock
rst_n               1      in   async assert  --     active low; released synchronously
smp_valid_i         1      in   sync          --     sample strobe (same as volley_sync's)
smp_i_i             12     in   sync          --     in-phase sample, two's complement
smp_q_i             12     in   sync          --     quadrature sample, two's complement
sym_start_i         1      in   sync          --     symbol-start pulse (volley_sync's
                                                     sym_start_o), one clock
cfo_i               20     in   sync          --     offset estimate, signed, 2^-25 cycles
                                                     per sample (volley_sync's cfo_o)
cfo_valid_i         1      in   sync          --     cfo_i holds an estimate
enable_i            1      in   quasi-static  --     framing allowed; low ends framing
                                                     at the next window advance
ref_windows_i       2      in   quasi-static  --     reference windows per pulse: 0, 1, 2
                                                     (3 acts as 2)
sym_count_i         16     in   quasi-static  --     payload windows per pulse, 0 = until
                                                     disabled
inverse_i           1      in   quasi-static  --     1: inverse transform (I and Q swapped
                                                     on input and output)
clr_i               1      in   sync          --     clears the sticky flags and the counts
out_valid_o         1      out  sync          0      output value valid
out_ready_i         1      in   sync          --     consumer takes the value
out_i_o             16     out  sync          0      real part of the subcarrier value
out_q_o             16     out  sync          0      imaginary part
out_bin_o           9      out  sync          0      subcarrier (bin) k, 0 .. 511, natural order
out_last_o          1      out  sync          0      bin 511, last of the window
out_kind_o          1      out  sync          0      0 reference window, 1 payload window
out_index_o         16     out  sync          0      reference: copy 0 or 1; payload: symbol
                                                     number 1, 2, ... (wraps at 2^16)
out_exp_o           5      out  sync          0      block exponent of the window, 0 .. 18
out_inverse_o       1      out  sync          0      the window was inverse-transformed
overrun_o           1      out  sync          0      sticky: an early strobe was discarded
restart_o           1      out  sync          0      sticky: a pulse restarted framing
drop_o              1      out  sync          0      sticky: a window was dropped
nocfo_o             1      out  sync          0      sticky: a pulse came without cfo_valid_i
abandon_o           1      out  sync          0      sticky: a pulse abandoned windows of an
                                                     earlier pulse
overrun_cnt_o       8      out  sync          0      early strobes, saturating at 255
restart_cnt_o       8      out  sync          0      restarts by pulse, saturating
drop_cnt_o          8      out  sync          0      dropped windows, saturating
abandon_cnt_o       8      out  sync          0      abandoned windows, saturating
busy_o              1      out  sync          0      framing, or a window in the engine
==================  =====  ===  ============  =====  ==========================================

The output stream follows the usual valid/ready rule: a value is taken
in a clock where ``out_valid_o`` and ``out_ready_i`` are both high;
while ``out_valid_o`` is high and not taken, every ``out_*_o`` holds.
The 512 values of a window leave in order of k, with the same kind,
index, exponent and inverse bit, the last with ``out_last_o``; windows
never interleave and never leave partially.

Phase of the bins
-----------------

Every window starts b = min(cp_backoff, cp_len) samples before its
nominal place (section *Windows*), inside the cyclic prefix, so it is
the nominal window cyclically delayed by b samples. The derotation
does not undo this (every sample is rotated by its own index
relative to B), so bin k of every window, reference and payload,
carries a known linear phase against the nominal window:

.. code-block:: text

   X_out[k] = X_nominal[k] * exp(-j 2 pi k b / 512)     forward transform
   X_out[k] = X_nominal[k] * exp(+j 2 pi k b / 512)     inverse transform

A consumer that divides payload bins by reference bins of the same
pulse (a channel estimate from element C) sees the factor cancel; one
that equalizes with a channel known otherwise multiplies bin k by
exp(+j 2 pi k b / 512) (forward). A boundary that is tau samples late
leaves the window at tau - b from the nominal one: no inter-symbol
interference while tau <= b, less the channel's delay spread, and a
further exp(+j 2 pi k tau / 512) on every bin; beyond the back-off
see section *Windows*, boundary errors.

Integration requirements
------------------------

* ``rst_n`` asserted asynchronously, released synchronously to ``clk``.
* Blocks wired to one another are reset together, by the same
  ``rst_n``: a reset clears the interface flops at once, and a block
  reset alone would send that edge, at any moment and with no
  synchronizer, into its neighbour's clocked logic (volley_sync's
  ``sym_start_o`` into the pulse, chan_est's ``in_ready_o`` into
  ``out_ready_i``).
* ``smp_valid_i``, ``smp_i_i``, ``smp_q_i`` are the very wires that feed
  volley_sync, so the two front ends accept the same strobes in the
  same clocks.
* ``sym_start_i``, ``cfo_i``, ``cfo_valid_i`` come from volley_sync's
  flops on the same clock. ``cfo_i`` is stable while ``cfo_valid_i`` is
  high (volley_sync holds it until its next arm).
* volley_sync's ``cp_len`` and the framer's ``cp_len`` (configuration
  struct) are the same value, and cp_len + min(cp_backoff, cp_len)
  <= 495 (section *Configuration*): at the default back-off of 8 the
  framer takes volley_sync's cp_len up to 487, not up to 511.
* ``enable_i``, ``ref_windows_i``, ``sym_count_i``, ``inverse_i`` are
  stable from one clock before a pulse to one clock after it;
  ``enable_i`` may fall at any time and then stays low for at least one
  clock.

Timing reference and the pulse
------------------------------

The framer's front end follows volley_sync's: *frame cycle 0* of
accepted sample n is the clock in which the front end presents it (its
strobe was in cycle -1). The framer keeps its own accepted-sample index
(16 bits, 0 at reset, wraps; it has no arm and never restarts), which
is unrelated to volley_sync's index.

**The pulse refers to a sample.** A pulse on ``sym_start_i`` in clock t
refers to the last sample that the framer's front end presented in
clock t-1 or earlier, and that sample is called s0 (before the first
sample after reset, s0 = 0). volley_sync pulses in frame cycle 1 of
the first sample of a payload symbol's cyclic prefix
(B + 512 + cp_len), so s0 is that sample. Any clock from cycle 1 to
cycle 16 of sample n (at 16 clocks per sample, cycle 16 is cycle 0 of
n+1) refers to n; a pulse in cycle 0 of n+1 still refers to n.

======================================  ===========================
event                                   clock
======================================  ===========================
strobe of sample n on smp_valid_i       cycle -1 of n
front end presents n                    cycle 0 of n
ring write of n                         cycle 1 of n
overrun_o rises for an early strobe     clock after the strobe
pulse from volley_sync (s0 = n)         cycle 1 of n
abandon of the earlier pulse's windows  cycle 2 of n (the clock after the
                                        pulse; section *Framing*)
first ring read of the first window     5 clocks after the pulse (6 if a
                                        sample is presented in between)
======================================  ===========================

Interface
=========

Ports of ``agc_loop``
---------------------

Every output is driven from a flop. "Sync" means synchronous to the
rising edge of ``clk``; "quasi-static" means sampled at a defined event
and held stable by the integrator around it. There is no asynchronous
input besides ``rst_n``: ``enable_i`` and ``hold_i`` come from logic on
``clk`` (volley_sync's ``det_o`` is such a flop), so the block has no
synchronizer.

==============  =====  ===  ============  ===========  ==========================================
port            width  dir  timing class  reset        meaning
==============  =====  ===  ============  ===========  ==========================================
clk             1      in   clock         --           80 MHz system clock, the only clock
rst_n           1      in   async assert  --           active low; released synchronously
smp_valid_i     1      in   sync          --           sample strobe, at most one accepted per
                                                       clks_per_sample clocks
smp_i_i         12     in   sync          --           in-phase sample, two's complement
smp_q_i         12     in   sync          --           quadrature sample, two's complement
enable_i        1      in   sync          --           loop enabled; its rising edge latches
                                                       target_i and clears the sticky flags
hold_i          1      in   sync          --           freeze: no gain change, no measurement
                                                       (volley_sync's det_o)
target_i        11     in   quasi-static  --           target level, unsigned, 1/16 dB per LSB
                                                       (section *Energy meter and level*)
gain_o          6      out  sync          gain_init    gain code to the analog stage; a higher
                                                       code is more gain
gain_upd_o      1      out  sync          0            one-clock pulse: gain_o took a new value
                                                       in this clock
settled_o       1      out  sync          0            the last decided window was inside the
                                                       dead band (widened by hyst while
                                                       settled) and no change followed
level_o         11     out  sync          0            level of the last completed window,
                                                       1/16 dB per LSB
level_valid_o   1      out  sync          0            one-clock pulse: level_o took a new value
at_min_o        1      out  sync          see below    gain_o equals gain_min
at_max_o        1      out  sync          see below    gain_o equals gain_max
clip_o          1      out  sync          0            sticky: a full-scale sample was accepted
                                                       since the last enable edge
overrun_o       1      out  sync          0            sticky: an early strobe was discarded
                                                       since the last enable edge
==============  =====  ===  ============  ===========  ==========================================

Reset values that depend on the configuration: ``gain_o`` resets to
``gain_init``, ``at_min_o`` to ``gain_init == gain_min`` and
``at_max_o`` to ``gain_init == gain_max`` (section *Configuration*).

Pacing, clip and overrun
------------------------

The pacing rule is volley_sync's: a strobe on ``smp_valid_i`` is
*accepted* when at least ``clks_per_sample`` clocks have passed since the
previous accepted strobe, and the first strobe after reset is always
accepted. A strobe that comes earlier is discarded (not measured, not
counted, no effect on blanking) and sets ``overrun_o``; it does not
restart the pacing. There is no arm: pacing runs from reset on,
whatever ``enable_i`` and ``hold_i`` do.

A sample is *full scale* when either rail is -2048 or +2047. An accepted
full-scale sample sets ``clip_o`` and is still measured.

``clip_o`` and ``overrun_o`` are cleared in the *enable edge* clock, the
first clock in which ``enable_i`` is high after a clock in which it was
low (or after reset); an event in that same clock sets the flag again.

Integration requirements
------------------------

* ``rst_n`` is asserted asynchronously and released synchronously to
  ``clk``. Every control flop has an asynchronous active-low reset.
* ``smp_valid_i``, ``smp_i_i``, ``smp_q_i`` are the very wires that feed
  volley_sync, so both front ends accept the same strobes.
* ``enable_i`` and ``hold_i`` are driven by flops on ``clk``; ``hold_i``
  is normally volley_sync's ``det_o``.
* ``target_i`` is sampled at the end of the enable edge clock and is
  ignored at every other time; the host holds it stable in that clock
  (from one clock before ``enable_i`` rises until one clock after).
* The analog gain stage takes ``gain_o`` as a level; ``gain_upd_o`` marks
  the clock in which a new code appears. The stage must settle within
  ``blank_len`` accepted samples (section *Control law*).

Timing reference
----------------

Counts are in *frame cycles*. Frame cycle 0 of sample n is the clock in
which the front end presents accepted sample n; its strobe was on
``smp_valid_i`` in the clock before (cycle -1). Every latency below is
exact, and the tests check them to the clock.

=================================================  ==================
event                                              frame cycle of n
=================================================  ==================
strobe of sample n on smp_valid_i                  -1
clip_o rises for a full-scale sample n             0
overrun_o rises for an early strobe                clock after it
hold_i / enable_i seen by the meter for sample n   up to and in 0
multiplier computes I*I, Q*Q of sample n           1, 2
energy of the window ending with n final           end of 3
decision clock of sample n (hold_i checked)        6
level_o, level_valid_o of a window ending with n   7
gain_o, gain_upd_o, settled_o, at_*_o after n      7
meter restart after a gain change at n             end of 7
=================================================  ==================

A decision, its gain change and the restart of the meter all finish by
frame cycle 7, before any later sample can reach its cycle 0 (at least
8 clocks later: ``clks_per_sample >= 8``). Two samples never share a
stage of the pipeline, so no unit holds more than one sample's work.

The enable edge
---------------

In the enable edge clock ``target_i`` is latched, ``clip_o`` and
``overrun_o`` are cleared, and (because ``enable_i`` was low in the
clock before) the meter's next accepted sample starts from an empty
window (section *Energy meter and level*). The gain code is not touched
by enable: it keeps its value across a low ``enable_i`` and after the
edge. While ``enable_i`` is low nothing is measured, no decision is
taken and ``settled_o`` is low; pacing, ``clip_o``, ``overrun_o`` and
blanking keep running.

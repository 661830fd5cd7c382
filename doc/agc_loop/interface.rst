Interface
=========

Ports of ``agc_loop``
---------------------

Every output is driven from a flop. "Sync" means synchronous to the
rising edge of ``clk``; "quasi-static" means sampled at a defined event
and held stable by the integrator around it. There is no asynchronous
input besides ``rst_n``: ``enable_i``, ``hold_i``, ``load_i`` and
``load_gain_i`` come from logic on ``clk`` (volley_sync's ``det_o`` is
such a flop), so the block has no synchronizer.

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
hold_i          1      in   sync          --           freeze: no gain change by the loop, no
                                                       measurement (volley_sync's det_o); released
                                                       after hold_max samples when configured
target_i        11     in   quasi-static  --           target level, unsigned, 1/16 dB per LSB
                                                       (section *Energy meter and level*)
load_i          1      in   sync          --           host gain load: every clock in which it is
                                                       high is one load of load_gain_i
load_gain_i     6      in   sync          --           the code to load, read in the clocks of
                                                       load_i only
gain_o          6      out  sync          gain_init    gain code to the analog stage; a higher
                                                       code is more gain
gain_upd_o      1      out  sync          0            one-clock pulse: gain_o took a new value
                                                       in this clock
settled_o       1      out  sync          0            the last decided window was inside the
                                                       dead band (widened by hyst while
                                                       settled) and no change followed
level_o         11     out  sync          0            level of the last completed window,
                                                       1/16 dB per LSB
level_valid_o   1      out  sync          0            one-clock pulse: level_o and rssi_o took
                                                       new values
rssi_o          14     out  sync          0            input level of that window referred to the
                                                       block's input, signed, 1/16 dB per LSB
rssi_valid_o    1      out  sync          0            one-clock pulse, the same clock as
                                                       level_valid_o
at_min_o        1      out  sync          see below    gain_o equals gain_min
at_max_o        1      out  sync          see below    gain_o equals gain_max
clip_o          1      out  sync          0            sticky: a full-scale sample was accepted
                                                       since the last enable edge
overrun_o       1      out  sync          0            sticky: an early strobe was discarded
                                                       since the last enable edge
load_clamp_o    1      out  sync          0            sticky: a load code outside
                                                       [gain_min, gain_max] was clamped since the
                                                       last enable edge
hold_tmo_o      1      out  sync          0            sticky: a hold was released by the hold
                                                       timeout since the last enable edge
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
counted, no effect on blanking or on the hold timeout) and sets
``overrun_o``; it does not restart the pacing. There is no arm: pacing
runs from reset on, whatever ``enable_i`` and ``hold_i`` do.

A sample is *full scale* when either rail is -2048 or +2047. An accepted
full-scale sample sets ``clip_o`` and is still measured.

The four sticky flags (``clip_o``, ``overrun_o``, ``load_clamp_o``,
``hold_tmo_o``) are cleared in the *enable edge* clock, the first clock
in which ``enable_i`` is high after a clock in which it was low (or
after reset); an event in that same clock sets its flag again.

Host gain load
--------------

A clock in which ``load_i`` is high is a *load*. Whatever ``enable_i``
and ``hold_i`` do (the loop may be enabled, or disabled for manual
gain):

* ``gain_o`` takes ``load_gain_i`` clamped to ``[gain_min, gain_max]``
  at the end of the load clock; ``gain_upd_o`` is high in the next clock
  when that differs from the previous code, and ``at_min_o``,
  ``at_max_o`` follow with it. A code outside the limits sets
  ``load_clamp_o``.
* ``settled_o`` is low from the next clock, and the next decided window
  is an acquisition window (section *Control law*).
* The meter restarts at the end of the load clock, even when the code
  did not change: ``blank_len`` samples of blanking, then an empty
  window. A sample still in the meter's pipeline is abandoned, and every
  meter event that reaches the controller in the load clock or in the
  two clocks after it is discarded (no decision, no ``level_o``, no
  ``rssi_o``): it was measured at the old gain.
* A change that the loop decided in the clock before is dropped: the
  load wins.

A load is the only way ``gain_o`` moves while ``hold_i`` is high or
``enable_i`` is low.

Hold and its timeout
--------------------

``hold_i`` high freezes the loop (section *Control law*) and keeps
samples out of the window (section *Energy meter and level*). With
``hold_max`` = 0 (the default) that lasts as long as ``hold_i`` is high.

With ``hold_max`` = M > 0, the block counts the accepted samples whose
frame cycle 0 sees ``hold_i`` high, from 0 each time ``hold_i`` is low.
At the end of the frame cycle 0 of the M-th of them the hold is
*released*: from the next clock the loop and the meter behave as if
``hold_i`` were low, and ``hold_tmo_o`` is set. The release lasts until
a clock in which ``hold_i`` is low; the next rise of ``hold_i`` holds
again, for at most M samples. Early strobes are not counted. The count
runs whatever ``enable_i`` does.

In the rest of this chapter "hold" means this *effective* hold:
``hold_i`` high and not released.

RSSI
----

For every completed window (every ``level_valid_o``) ``rssi_o`` gives
the window's level referred to the block's input:

.. code-block:: text

   rssi = level - (gain * db_per_code + rssi_offset)      signed, 1/16 dB

where ``gain`` is the code that was on ``gain_o`` while the window was
measured (a change, or a load, restarts the window, so there is exactly
one), ``db_per_code`` is the stage's nominal gain step and
``rssi_offset`` its nominal gain at code 0, both in 1/16 dB (section
*Configuration*). The arithmetic is exact in 14 bits: ``rssi`` runs
from 0 - (63 * 64 + 1023) = -5055 (level 0 at the largest gain in dB:
code 63, 64 per code, offset 1023) to 1110 - (0 - 1024) = 2134 (the
largest level at the smallest: code 0, offset -1024). At the
defaults (1 dB per code, offset -32 dB) ``rssi`` is the mean power that
the window would have had at code 32, the bench's definition of the
input level (section *Control law*).

Against the window's true input level (the mean power of the window's
ADC samples less the stage's true gain at the code in use) ``rssi``
errs by at most the converter's bound (0.170 dB, section *Energy meter
and level*) plus the stage's gain error at that code (section *Control
law*). Against the input's long-term level a window also carries its
own fluctuation (0.70 dB for noise at 1,024 samples, section *Control
law*) and, at a few LSB, the ADC's rounding. A window with clipped
samples reads low, and one with a mean power under 1 LSB^2 reads
``level`` 0: ``clip_o`` and ``level_o`` tell the host so.

Integration requirements
------------------------

* ``rst_n`` is asserted asynchronously and released synchronously to
  ``clk``. Every control flop has an asynchronous active-low reset.
* Blocks wired to one another are reset together, by the same
  ``rst_n``: a reset clears the interface flops at once, and a block
  reset alone would send that edge, at any moment and with no
  synchronizer, into its neighbour's clocked logic (volley_sync's
  ``det_o`` into ``hold_i``).
* ``smp_valid_i``, ``smp_i_i``, ``smp_q_i`` are the very wires that feed
  volley_sync, so both front ends accept the same strobes.
* ``enable_i``, ``hold_i``, ``load_i`` and ``load_gain_i`` are driven
  by flops on ``clk``; ``hold_i`` is normally volley_sync's ``det_o``.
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

=====================================================  ==================
event                                                  frame cycle of n
=====================================================  ==================
strobe of sample n on smp_valid_i                      -1
clip_o rises for a full-scale sample n                 0
overrun_o rises for an early strobe                    clock after it
hold_i / enable_i seen by the meter for sample n       up to and in 0
hold counted for sample n; released at the end of      0
hold_tmo_o rises, hold released, for the M-th sample   1
multiplier computes I*I, Q*Q of sample n               1, 2
energy of the window ending with n final               end of 3
decision clock of sample n (hold_i, enable_i checked)  6
commit clock: hold_i, enable_i, load_i checked again   7
level_o, rssi_o, their valid strobes, settled_o        7
meter restart after a gain change at n                 end of 7
gain_o, gain_upd_o, at_min_o, at_max_o after n         8
=====================================================  ==================

=====================================================  ==================
event                                                  clock
=====================================================  ==================
load_i high                                            t
meter restart, blanking loaded                         end of t
gain_o, gain_upd_o, at_*_o, load_clamp_o; settled_o 0  t + 1
meter events reaching the controller discarded         t, t + 1, t + 2
=====================================================  ==================

A decision, its commit and the restart of the meter all finish by frame
cycle 7, before any later sample can reach its cycle 0 (at least 8
clocks later: ``clks_per_sample >= 8``); the new code reaches
``gain_o`` in cycle 8, which may be the next sample's cycle 0, by then
already blanked. Two samples never share a stage of the pipeline, so no
unit holds more than one sample's work.

The enable edge
---------------

In the enable edge clock ``target_i`` is latched, the sticky flags are
cleared and (because ``enable_i`` was low in the clock before) the
meter's next accepted sample starts from an empty window (section
*Energy meter and level*); the next decided window is an acquisition
window. The gain code is not touched by enable: it keeps its value
across a low ``enable_i`` and after the edge, and only a load moves it
while ``enable_i`` is low. While ``enable_i`` is low nothing is
measured, no decision is taken and ``settled_o`` is low; pacing, the
sticky flags, blanking and the hold timeout keep running.

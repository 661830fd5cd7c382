=======================================
agc_loop: automatic gain control loop
=======================================

agc_loop is a companion block of volley-sync. It watches the same
12-bit I/Q sample stream, measures the energy of the accepted samples
over a power-of-two window, converts it to a level in dB with a
leading-one detector and a 16-entry mantissa table, and steers the
analog front end's gain code in fixed dB steps so that the ADC sits at
a target level. Attack (gain down) takes larger steps than decay (gain
up); more than a configured number of clipped samples in a window steps
the gain down at once; a dead band, widened by a hysteresis once the
loop has settled, keeps the loop still on a constant input; every change is followed by a blanking interval for the analog
settling. While ``hold_i`` is high (volley_sync's ``det_o``: a frame is
being received) the gain does not move and nothing measured counts.

The block is usable alone: its own package ``agc_pkg``, configuration
struct ``agc_cfg_t``, file lists (``rtl/agc_loop/agc_loop.f`` for
synthesis, ``rtl/agc_loop/agc_loop_sim.f`` for simulation), tests and
flow settings. It shares no file with volley_sync; the only coupling is
the sample stream and the hold signal. One 12x12 multiplier, used in two
clocks of each 16-clock sample frame, forms I^2 and Q^2; the energy
sum is an exact integer and there is no divider.

.. code-block:: text

                +-------------------------------------------------------------+
   smp_*_i ---->| agc_front --smp--> agc_meter ==req/rsp==> agc_mul (12x12)    |
                |  pacing, clip,       | blanking, window, clip count          |
                |  overrun             | meas (energy, events)                 |
                |    ^ clear           v                                       |
                |    |             agc_log (leading one + tables, 2 stages)    |
                |    |                 | lvl (level, events)                   |
   enable_i --->|    +------------ agc_ctrl <--- hold_i, target_i              |
                |                      | restart (after every gain change)     |
                |                      +--------------------> agc_meter        |
                +-------------------------------------------------------------+
                  gain_o, gain_upd_o, settled_o, level_o, at_*_o, clip_o, overrun_o

.. toctree::
   :maxdepth: 2

   interface
   units
   config
   meter
   control
   verification

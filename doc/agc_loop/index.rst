=======================================
agc_loop: automatic gain control loop
=======================================

agc_loop is a companion block of volley-sync. It watches the same
12-bit I/Q sample stream, measures the energy of the accepted samples
over a power-of-two window, converts it to a level in dB with a
leading-one detector and a 16-entry mantissa table, and steers the
analog front end's gain code so that the ADC sits at a target level.
Far from the target (and in the first window after enable, a host load
or a clip step) the code change is proportional: the level error
divided by the stage's dB per code, by a constant reciprocal in shifts
and adds, rounded and clamped, so that a 40 dB step settles in a few
windows; upward it waits for a second window in a row below the
acquisition threshold, so that a gap between frames that spares one of
them costs at most two tracking decays (at the defaults, any gap
shorter than about 1.4 windows from a loop settled at the target, about
0.7 windows from one settled 3.12 dB below it); a longer one can read
as a fall of the level. Near it, fixed small steps and a dead band,
widened by a hysteresis once the loop has settled, keep the loop still
on a constant input; its defaults are set for noise-like input (line noise,
OFDM), whose window energy fluctuates. More than a configured number of
clipped samples in a window steps the gain down at once; every change
is followed by a blanking interval for the analog settling. While
``hold_i`` is high (volley_sync's ``det_o``: a frame is being received)
the gain does not move and nothing measured counts, up to an optional
timeout. The host can load a gain code at any time (also with the loop
disabled, for manual gain), and every window reports the input level
referred to the block's input (an RSSI).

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
   enable_i --->|    +------------ agc_ctrl <--- hold (agc_hold), target_i     |
   load_*_i --->|                      |      <--- load_i, load_gain_i         |
                |                      | restart (gain change or load)         |
                |                      +--------------------> agc_meter        |
   hold_i ----->| agc_hold: timeout after hold_max samples --> meter, ctrl     |
                +-------------------------------------------------------------+
                  gain_o, gain_upd_o, settled_o, level_o, rssi_o, at_*_o,
                  clip_o, overrun_o, load_clamp_o, hold_tmo_o

.. toctree::
   :maxdepth: 2

   interface
   units
   config
   meter
   control
   verification
   formal

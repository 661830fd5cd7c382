Framing
=======

State machine of ff_framer
--------------------------

.. code-block:: text

          reset
            |
            v          pulse, enable_i high: latch s0, cfo, settings; first window
          IDLE ---------------------------------------------------------+
            ^                                                           v
            |  sequence ended          drop (too old) or      +------> WAIT
            +---------------------------------  advance <-----+         |
            |                                      ^                    | ready, present,
            |                                      |                    | ld_ready, loader
            |                                      | ld_last_i          | and derotator idle:
            +--------------------------------- LOAD <-------------------+ send win_o, advance
                                                 (then SETTLE, one clock)

A pulse with ``enable_i`` high in WAIT, LOAD or SETTLE is a *restart*:
the restart event fires, the new s0, cfo and settings are latched and
the window list starts again at the new first window. A load in
progress completes and that window is delivered with its old meta; the
old sequence's windows that were not yet started are forgotten (not
counted as drops). A pulse with ``enable_i`` low is ignored.

States
------

=======  =====================================================================
state    behaviour
=======  =====================================================================
IDLE     nothing framed; the ring is still written
WAIT     the next window w (start index ws, start phase, meta) is pending;
         every clock: if w is *too old*, drop it (drop event) and advance;
         else if w is *ready* and *present*, ``ld_ready_i`` is high and the
         loader and the derotator are idle, send ``win_o`` and advance into
         LOAD
LOAD     the loader reads w and the derotator feeds the engine; ends in the
         clock after ``ld_last_i`` (SETTLE), then WAIT or IDLE
SETTLE   one clock, so that ``ld_ready_i`` reflects the finished load
=======  =====================================================================

With D = (wr_idx - ws) read as a signed 16-bit difference (wr_idx the
last written sample, ``fill`` the samples written since reset; ws the
window's first sample, back-off included, so that for the same wr_idx
D is b = min(cp_backoff, cp_len) larger than for the nominal window,
and every window becomes ready b samples earlier):

* *ready*: D >= 511, the window's last sample is written;
* *present*: ``fill >= D + 1``, its first sample was written since reset;
* *too old*: D > ring_depth - drop_margin = 2032, or not present. A
  loader that starts while D <= 2032 reads the first word within 3
  clocks of ``win_o`` and then at least one sample a clock, while the front end
  writes at most one sample every 16 clocks, so no sample of the window
  is overwritten before it is read.

Window list and advance
-----------------------

At the pulse the first window is reference 0 if ``ref_windows_i`` >= 2,
reference 1 if it is 1, payload 1 if 0. *Advance* (after a window is
sent or dropped) moves to the next window of section *Windows*:
reference 0 to reference 1, reference 1 to payload 1, payload k to
payload k+1, and ends the sequence after payload ``sym_count_i`` (none
ends it when ``sym_count_i`` = 0) or when ``enable_i`` is low at the
advance. A dropped payload window counts toward ``sym_count_i``. The
start index and start phase step with the window (section *Bit-true
arithmetic*), whether the window was sent or dropped.

Latencies
---------

======================================  ==================================
event                                   clock
======================================  ==================================
pulse                                   t
s0, cfo, settings latched; WAIT         t + 1 (first window's start index
                                        and phase formed in this clock)
``win_o`` for a ready first window      t + 3 (the ring read in t + 5,
                                        or t + 6 after a write)
first value of the window on ``ld_i``   about t + 5 + 3 + DEROT_LAT
last value on ``ld_i``                  within 560 clocks of ``win_o``
======================================  ==================================

Error cases
-----------

=====================================  ==========================================
case                                   behaviour
=====================================  ==========================================
strobe less than clks_per_sample       discarded (not written, not counted, pacing
after the last accepted one            unchanged); overrun event
pulse while framing                    restart (above); restart event
pulse with ``cfo_valid_i`` low         framed with cfo = 0; nocfo event
pulse with ``enable_i`` low            ignored
window too old when its turn comes     dropped whole: drop event, nothing of it
(consumer stalled, or ring too          reaches the output
short after reset)
consumer never takes the output        the engine holds its windows; the framer
                                       drops every window whose turn passes its
                                       deadline; nothing is corrupted or cut
``sym_count_i`` = 0                    payload windows until ``enable_i`` falls;
                                       the payload index wraps at 2^16
reset in operation                     everything restarts empty; macro contents
                                       are never trusted again (fill = 0)
=====================================  ==========================================

ff_out keeps one sticky flag per event (overrun, restart, drop, nocfo)
and a count of the first three, saturating at 255. ``clr_i`` clears
flags and counts; an event in the clock of ``clr_i`` is kept (its flag
set, its count 1). Reset clears them.

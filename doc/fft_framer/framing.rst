Framing
=======

State machine of ff_framer
--------------------------

.. code-block:: text

          reset
            |
            v          pulse (enable_i high) in any state: latch s0, cfo, settings;
          IDLE ------- abandon the earlier pulse's windows; first window ------+
            ^                                                                   v
            |  sequence ended          drop (too old) or      +-------------> WAIT
            +---------------------------------  advance <-----+                |
            |                                      ^                           | ready, present,
            |                                      |                           | ld_ready, loader
            |                                      | ld_last_i                 | and derotator idle:
            +--------------------------------- LOAD <--------------------------+ send win_o, advance
                                                 (then SETTLE, one clock)

A pulse with ``enable_i`` high moves the framer to WAIT from every
state, IDLE included: the new s0, cfo and settings are latched, the
window list starts again at the new first window, and every window of
an earlier pulse that has not begun to unload is *abandoned* (below).
A pulse found in WAIT, LOAD or SETTLE is also a *restart* (restart
event, as before). A pulse with ``enable_i`` low is ignored: nothing
is latched, restarted or abandoned.

The abandon rule
----------------

Why: the windows of an earlier pulse that are still waiting, loading,
full or transforming when a new pulse comes lie before the new frame's
preamble or overlap it, so they are of no use; with them gone, the new
pulse's first reference window always finds a free buffer, and its
second waits at most for the one window that was already unloading.

A pulse in clock t abandons, in clock t+1 (the *abandon clock*):

===========================================  =====================================================
where the earlier window is                  what happens in the abandon clock
===========================================  =====================================================
pending in the framer's list (not yet        forgotten: the list restarts at the new first
sent with ``win_o``)                         window (not counted; the restart event covers it)
sent with ``win_o`` and its load not         the loader stops (its read answer, FIFO and
finished by clock t (framer in LOAD in t     output register emptied), the derotator is
and ``ld_last_i`` low in t): in the          flushed, the engine takes no load value in t+1
loader, the derotator or a buffer in LOAD    and empties the buffer
in an engine buffer in FULL, XFORM (the      the buffer is EMPTY from t+2; the transform stops
transform is stopped) or DONE                (no bank access of it is formed in t+1); a DONE
                                             buffer starts no unload in t+1
in an engine buffer in UNLOAD (its first     completes whole: every one of its 512 values
unload read formed in clock t or earlier)    leaves, in order, as fast as the consumer takes
                                             them, and then the new pulse's windows follow
===========================================  =====================================================

From clock t+2 the loader is idle, the derotator is empty, at most one
buffer is in UNLOAD and the other is EMPTY, and ``ld_ready`` is high.
The engine's sequences continue from the buffer that was unloading:
the next load, the next transform and the next unload all use the
other buffer (section *Schedule*, buffer phases).

**What is counted.** The abandon count grows by the number of windows
of earlier pulses that had been sent with ``win_o`` and had not begun
to unload:

.. code-block:: text

   n = (framer in LOAD in clock t and ld_last_i low in t ? 1 : 0)
     + (buffers in FULL, XFORM or DONE in clock t+1)             n = 0, 1 or 2

A buffer in LOAD in clock t+1 holds the window of the first term and
is not counted again; at most one window is in the loader and one
other buffer can hold a window, so n <= 2. If n > 0 the abandon flag
rises. The abandon event is the pair (pulse in t, n) and its clock, for
``clr_i`` and the output stage, is t+1 (the same clock as the restart
event of the same pulse). The flag and count are apart from the drop
and restart ones:

* a pulse in IDLE while the engine still transforms the last window
  of a finished list: abandon (n = 1), no restart;
* a pulse in WAIT while the engine is empty: restart, nothing
  abandoned (n = 0, the flag does not move);
* a pulse in LOAD with the other buffer transforming: restart and
  n = 2;
* a window dropped (too old) is a drop, never an abandon; a window
  abandoned is never also dropped.

The abandon count saturates at 255 (a saturating add of n). ``clr_i``
in clock t+1 clears the earlier flag and count and keeps this event
(flag set if n > 0, count n); ``clr_i`` in t+2 or later clears it. A
second pulse in t+1 is a restart and counts n = 0: by t+2 nothing of
the first pulse's list has been sent, and what the first pulse
abandoned is already gone.

States
------

=======  =====================================================================
state    behaviour
=======  =====================================================================
IDLE     nothing framed; the ring is still written
WAIT     the next window w (start index ws, start phase, meta) is pending;
         every clock except a pulse clock and the clock after a pulse
         (when the first window is formed): if w is *too old*, drop it
         (drop event) and advance; else if w is *ready* and *present*,
         ``ld_ready_i`` is high and the loader and the derotator are idle,
         send ``win_o`` and advance into LOAD
LOAD     the loader reads w and the derotator feeds the engine; ends in the
         clock after ``ld_last_i`` (SETTLE), then WAIT or IDLE; a pulse
         stops the load (abandon rule) and moves to WAIT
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

Latencies of a pulse
--------------------

Every pulse (``enable_i`` high), in any state of the block:

=========================================  =============================================
event                                      clock
=========================================  =============================================
pulse (``sym_start_i`` and ``enable_i``)   t
s0, cfo, settings latched; framer in       t + 1
WAIT; first window's start index and
phase formed; abandon clock (loader
stopped, derotator flushed, buffers not
unloading emptied); restart, abandon and
nocfo events to the output stage
``restart_o``, ``abandon_o``, their        t + 2
counts and ``nocfo_o`` at the ports
loader idle, derotator empty,              t + 2
``ld_ready`` high
start or drop decision of the first        t + 2 (always: a buffer is free)
window
``win_o`` of the first window              t + 3
drop event of a too-old first window;      t + 3; t + 4
``drop_o`` at the port
first ring read r of the first window      t + 5, or t + 6 if a sample is presented in
                                           t + 4 (the write wins the port)
first value of the window on ``ld_i``      r + 7 (read answer r + 1, loader FIFO r + 2,
                                           loader output r + 3, DEROT_LAT = 4)
last value on ``ld_i`` (L)                 within 560 clocks of ``win_o``
first window in FULL; its transform        L + 1 (section *Schedule*: T_0 = L + 2)
starts
second window's start decision             the first clock from L + 2 on in which
                                           ``ld_ready`` is high (below)
=========================================  =============================================

Both reference windows in every state
-------------------------------------

*Deadline.* The samples ws .. ws + 511 of a window sit at ring
addresses that the front end overwrites from sample ws + 2048 on,
that is from D = 2048. A load that starts while D <= 2032 reads its
first word within 3 clocks of ``win_o`` and then about one sample a
clock, while the ring gains at most one sample every 16 clocks, so
its sample m is read long before sample ws + 2048 + m is written
(16 + m samples later): D > 2032 is *too old*, and drop_margin = 16
samples is the slack.

*Reference 0.* After the abandon a buffer is free, the loader is idle
and the derotator empty in clock t + 2, so reference 0 (start
ws0 = s0 - 1536 - cp_len - b) is decided in t + 2 in every state,
with

.. code-block:: text

   D = 1536 + cp_len + b + w        w = 1 if a sample is presented in the pulse clock t
                                        (written in t + 1, wr_idx = s0 + 1 in t + 2), else 0

It is sent while D <= 2032, that is cp_len + b <= 496 - w, and while
it is present (``fill`` >= D + 1: after a reset the ring must first
hold 1,537 + cp_len + b + w samples; before that reference 0, and
perhaps more, is dropped as absent). For every pulse clock (w = 1 is
possible: a pulse in cycle 0 of the next sample still refers to s0)
both references are kept if

.. code-block:: text

   cp_len + b <= CP_LEN_MAX = ring_depth - drop_margin - 3 * fft_len - 1 = 495

and this is the legal range of the configuration (section
*Configuration*): a larger cp_len + b stops elaboration. volley_sync
pulses in cycle 1 (w = 0), one sample of margin.

*Reference 1* (start ws1 = ws0 + 512) is decided in the first clock
from L + 2 on (L: the clock of reference 0's last value on ``ld_i``,
at most t + 563) in which ``ld_ready`` is high, that is a buffer is
EMPTY. The only other window in the engine is the one that was
unloading at the pulse, with at most 512 values left: this single
unload is the only wait that remains after the abandon. With the
consumer ready in every clock, its bin 511 leaves the engine within
515 clocks of the pulse and its buffer is EMPTY by t + 516, before
L + 2 (at least t + 525: 512 values one a clock after the first at
t + 12). So reference 1 waits only for reference 0's load; by L + 2
at most 36 samples follow s0 (samples presented in t .. t + 563) and

.. code-block:: text

   D <= 1024 + cp_len + b + 36 <= 1,555      (477 samples inside the deadline)

*A stalled consumer.* If the consumer holds the window that was
unloading at the pulse, reference 1 waits for its buffer. Reference 1
is then dropped (a drop: ``drop_o``, counted, nothing of it reaches
the output) exactly when D > 2032 in some clock from L + 2 up to and
including the first clock in which ``ld_ready`` is high, that is when
sample ws1 + 2033 (1,009 - cp_len - b samples after s0: 873 at the
defaults, about 14,000 clocks at 16 clocks a sample) is written
before that window's bin 511 has passed to the output stage.
Reference 0 is never lost this way (it never waits for a buffer);
payload windows follow the drop rule of section *Performance*.

Error cases
-----------

=====================================  ==========================================
case                                   behaviour
=====================================  ==========================================
strobe less than clks_per_sample       discarded (not written, not counted, pacing
after the last accepted one            unchanged); overrun event
pulse while framing (WAIT, LOAD,       restart: restart event
SETTLE)
pulse while windows of an earlier      abandoned (abandon rule), abandon event
pulse are loading, full, transforming  with their number; a window unloading
or done                                completes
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

ff_out keeps one sticky flag per event (overrun, restart, drop, nocfo,
abandon) and a count of all but nocfo, saturating at 255. Each event
adds 1 to its count, the abandon event adds n (0, 1 or 2; the flag
rises only for n > 0). ``clr_i`` clears flags and counts; an event in
the clock of ``clr_i`` is kept (its flag set, its count 1, or n for
the abandon). Reset clears them.

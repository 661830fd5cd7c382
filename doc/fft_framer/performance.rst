Performance budget
==================

All figures in clocks of 12.5 ns, at 16 clocks per sample, with the
consumer always ready.

One window
----------

==========================================  ======  =================================
step                                        clocks  why
==========================================  ======  =================================
pulse to ``win_o``                          3       latch, form, start
ring reads of 512 samples to the derotator  <= 551  one word per 2 clocks, one clock
                                                    lost per ring write
derotator                                   4       DEROT_LAT
load write to first stage                   <= 2    write of the last value, start
transform                                   4,662   9 stages x 518
unload of 512 bins                          514     one bin a clock, read latency
output skid buffer                          1       registered ports
total, pulse to bin 511 of the first        5,737   budget: 6,144
window at the ports (its handshake)
==========================================  ======  =================================

Sustained
---------

The butterfly unit is the bottleneck: a window every 4,662 clocks plus
at most 4 clocks of hand-over, while the load of the next window
(<= 560) and the unload of the previous one (<= 515) run on the other
buffer. Hence **a window every 4,666 clocks sustained** (target: 6,144
or better).

Backlog at the pulse (two references and payload 1, all in the ring),
each figure the clock of bin 511's handshake at the ports:
reference 0 by pulse + 5,737 (*One window*), reference 1 by
pulse + 10,399, payload 1 by pulse + 15,061. Each window leaves 4,662
clocks after the one before: its load is done long before, so its
transform starts in the clock after the previous one's last. Payload 2
becomes ready 8,192 + 16 (cp_len - b) clocks after the pulse
(b = min(cp_backoff, cp_len), section *Windows*) and starts when a
buffer is free (payload 1's load follows reference 0's unload, about
pulse + 5,740; payload 2's follows reference 1's, about pulse + 10,400):
at cp_len = 0, symbols arrive every 8,192 clocks, windows leave every
4,666, so the backlog is gone after a few symbols and the framer then
waits for each symbol's last sample.

Ring safety: the oldest waiting sample of the backlog is reference 0's
first, 1,536 + cp_len + b samples old at the pulse. A pulse abandons
every window of an earlier pulse that has not begun to unload (section
*Framing*), so in every state a buffer is free two clocks after the
pulse: reference 0 is decided then and read within 3 clocks of
``win_o``, and both references are guaranteed for cp_len + b <= 495,
the whole legal range (section *Configuration*). A window that was
unloading at the pulse is the only wait left: with a ready consumer it
is out within 516 clocks, before reference 0's load ends, so the
latencies above hold whatever the pulse finds. Payload 1 waits at most
about 5,740 clocks (360 samples) for a buffer, so D stays below
512 + b + 360 <= 888. A real-time payload window is read as soon as a
buffer is free; with a ready consumer D never exceeds 511 + 300.

Stalled consumer
----------------

A stall holds the buffer being unloaded; the other buffer fills and
transforms, then the framer waits. A waiting window is dropped whole
when D passes 2,032: a real-time payload window survives a stall of
(2,032 - 511) x 16 = 24,336 clocks after the window's last sample. Nothing is
ever cut: a window that began unloading leaves complete, whatever the
stall, and a pulse never abandons it. A pulse during a stall loads and
transforms its reference 0 in the other buffer; reference 1 waits for
the stalled window's buffer and is dropped if sample ws1 + 2,033 is
written first, 1,009 - cp_len - b samples after s0 (873 at the
defaults, about 14,000 clocks; section *Framing*).

The performance tests (section *Verification*) measure these figures:
the pulse-to-last-bin latency, the window period over a long run of
back-to-back symbols at cp_len = 0, and the drop counts under stalls.

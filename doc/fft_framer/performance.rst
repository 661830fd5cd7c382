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
window
==========================================  ======  =================================

Sustained
---------

The butterfly unit is the bottleneck: a window every 4,662 clocks plus
at most 4 clocks of hand-over, while the load of the next window
(<= 560) and the unload of the previous one (<= 515) run on the other
buffer. Hence **a window every 4,666 clocks sustained** (target: 6,144
or better).

Backlog at the pulse (two references and payload 1, all in the ring):
reference 0 is delivered by pulse + 5,736, reference 1 by + 10,402,
payload 1 by + 15,068. Payload 2 becomes ready 8,192 + 16 (cp_len - b)
clocks after the pulse (b = min(cp_backoff, cp_len), section
*Windows*) and starts when a buffer is free (after reference 0's
unload, about + 5,740 for the load of reference 1 ... payload 1 ...):
at cp_len = 0, symbols arrive every 8,192 clocks, windows leave every
4,666, so the backlog is gone after a few symbols and the framer then
waits for each symbol's last sample.

Ring safety: the oldest waiting sample of the backlog is reference 0's
first, 1,536 + cp_len + b samples old at the pulse and read within 6
clocks when the pulse finds the framer idle and a buffer free. A pulse
into a busy engine (a restart, or a pulse during the previous backlog)
waits up to 5,180 clocks (324 samples) for a buffer, so both
references are guaranteed for cp_len + b <= 172: cp_len <= 164 at the
default cp_backoff of 8, <= 156 at 16, <= 172 at 0; above it reference
0 may be dropped and flagged (section *Configuration*). Payload 1
waits at most about 5,740 clocks (360 samples) for a buffer, so D stays
below 512 + b + 360 <= 888. A real-time payload window is read as soon as a
buffer is free; with a ready consumer D never exceeds 511 + 300.

Stalled consumer
----------------

A stall holds the buffer being unloaded; the other buffer fills and
transforms, then the framer waits. A waiting window is dropped whole
when D passes 2,032: a real-time payload window survives a stall of
(2,032 - 511) x 16 = 24,336 clocks after the window's last sample. Nothing is
ever cut: a window that began unloading leaves complete, whatever the
stall.

The performance tests (section *Verification*) measure these figures:
the pulse-to-last-bin latency, the window period over a long run of
back-to-back symbols at cp_len = 0, and the drop counts under stalls.

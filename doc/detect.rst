Detection
=========

The preamble
------------

.. code-block:: text

   | noise | S S S S | C0 (guard) | C1 | C2 | CP payload | CP payload | ...
           s        s+256                  B = s+1792
             4 x 64     3 x 512 samples
             short      element C

The coarse sum (L = W = 64) sees a pure repetition for n in
[s+127, s+255]: a plateau in ``|P|/R``, whose crossing starts MAXSEARCH and
whose end stops it. The fine sum (L = 512, W = 1024) sees a pure
repetition only at n = s+1791 = B-1, a triangle of base 2048 samples,
which fixes the boundary. The coarse maximum p lies on the plateau, so
B-1 - p is in [1536, 1664]; the fine candidate window
[p + fine_cand_start, p + fine_cand_start + fine_cand_len - 1] =
[p+1400, p+1799] covers that with a margin of 136 samples a side.

States
------

.. code-block:: text

            reset
              |
              v         arm pulse (from any state)
            IDLE ----------------------------+
                                             v
     +------------------- time-out ------ SEARCH <------------------+
     |                                     | cmp(n)                  |
     +--> MAXSEARCH <----------------------+                         |
            | !cmp(n): maximum found, det_o=1, restart fine          |
            v                                                        |
           FINE --- window end, max on an edge or fails: det_o=0 ----+
            | window end, max inside and passes
            v
         ESTIMATE  rotation, vectoring, cfo_o, cfo_valid_o
            |
            v
          POST     until sample F = E + post_extra is written
            |
            v
         FROZEN    readout; pacing and sym_start_o continue

The detector reads result(n) of every running frame in order (cycle 35
of frame n, with the CORDIC magnitude mag(n) and angle ang(n) of
Ps(n)). A decision that restarts the sums (MAXSEARCH to FINE, time-out,
fine rejection) restarts them at t0 = n + 3 and discards results n+1
and n+2.

=========  ===========================================================
state      on result(n)
=========  ===========================================================
IDLE       nothing; no frame runs
SEARCH     if cmp(n): enter MAXSEARCH with p = n, n_x = n, cmag =
           mag(n), thc = ang(n), cr = R_scaled(n)
MAXSEARCH  if not cmp(n): the maximum is found. det_o rises, restart
           fine, enter FINE with the window [ws, E] = [p +
           fine_cand_start, p + fine_cand_start + fine_cand_len - 1].
           Else: if mag(n) > cmag, take p, cmag, thc, cr from n; then
           if n - n_x >= max_search, count a search time-out, restart
           coarse and return to SEARCH.
FINE       results before ws are ignored. For n in [ws, E]: the first
           result, and every later one with mag(n) > fmag, is taken:
           nf = n, fmag = mag(n), thf = ang(n), (xf, yf) = Ps(n),
           fr = R_scaled(n), fcmp = cmp(n). At n = E, after that
           update: if nf = ws or nf = E, the maximum lies on an edge of
           the window: count an edge rejection, set the edge flag,
           det_o falls, restart coarse, return to SEARCH. Else if
           fcmp and fr >= cr >> 1, the maximum passes: the boundary is
           B = nf + 1, enter ESTIMATE. Else det_o falls, count a fine
           rejection, restart coarse, return to SEARCH.
ESTIMATE   no result is read. The rotation request is in cycle 36 of
           frame E, the vectoring request in cycle 53, cfo_o and
           cfo_valid_o are set in cycle 70; then POST.
POST       no result is read; the frame with index F = E + post_extra
           is the last to run; frozen_o rises in its cycle 5.
FROZEN     nothing is detected or written. A preamble arriving now is
           ignored and the readout is not disturbed.
=========  ===========================================================

Ties keep the earlier sample (the comparisons are strict). The
restarting decisions are the end of MAXSEARCH, the search time-out,
the fine rejection and the edge rejection. Search
time-out, fine rejection and edge rejection counts saturate at 255;
the edge flag stays set until arm.

Why an edge maximum is rejected: a true element C peaks at B-1, at
least 136 samples inside the window (section *The preamble*). A
window placed from a false coarse maximum (a noise crossing in the
lead-in, a transient) ends on the rising flank of the real fine peak,
or starts on its falling flank, where the ratio and the energy can
pass; its maximum is then the window's last or first sample. Rejecting
it returns to SEARCH at once instead of reporting a boundary hundreds
of samples off.

Why fr >= cr >> 1: at the true fine maximum the fine window holds the
two last copies of element C, so its scaled energy (1024 samples
shifted by 3) equals the coarse energy at p over its 128 samples, and
twice the energy of one 64-sample half, cr >> 1. The margin of two is
what the comparison keeps against noise. A burst that
ends in quiet (the short section alone, a switching transient) leaves
a fine maximum where the lagged half holds the burst and the newer
half only noise: ``|P|/R`` there grows with the burst's SNR and passes the
ratio test, but its R is only noise. Requiring the energy of the
preamble's own short section rejects it with one comparator.

Outputs
-------

* ``det_o``: rises in cycle 36 of the sample whose result ends
  MAXSEARCH, falls in cycle 36 of E on a fine or an edge rejection,
  cleared by arm.
* ``cfo_o``, ``cfo_valid_o``: set in cycle 70 of E, held until arm.
* ``frozen_o``: rises in cycle 5 of F, held until arm.
* ``sym_start_o``: one pulse in cycle 1 of the sample with index
  B + SYM_PERIOD (SYM_PERIOD = fine_lag + cp_len = 640), the first
  sample of the second payload symbol (its cyclic prefix): payload
  symbol 1 spans B .. B+639. Sent whatever the state (it usually falls
  in POST or FROZEN). Once per capture.
* ``clip_o``: sticky, set in cycle 0 of an accepted full-scale sample;
  cleared by arm. Early (discarded) strobes never set it.
* ``overrun_o``: sticky, set in the clock after an early strobe;
  cleared by arm.

Only accepted samples are ever counted: an early strobe is not written,
not counted, and does not restart the pacing, so at a strobe every 15
clocks every second strobe is accepted (each 30 clocks apart) and
overrun_o is set.

The CORDIC
----------

The detector owns the CORDIC. It asks for a vectoring in cycle 19
(answer in 35) of every result it may use: every result in SEARCH and
MAXSEARCH, including one that the decision on the frame before is
about to discard (at 16 clocks per sample that decision comes in the
same clock, and the answer is then ignored); in FINE only the results
in [ws, E]; none after E. In ESTIMATE it runs the rotation (36 to 52)
and the vectoring (53 to 69) of the offset estimate. The arm pulse
flushes any operation in flight.

Error cases
-----------

===============================  ==========================================
case                             behaviour
===============================  ==========================================
strobe less than 16 clocks       discarded, overrun_o set; pacing keeps the
after the last accepted one      last accepted strobe as reference
full-scale I or Q                clip_o set, sample used
all-zero or tiny input           cmp is false (0 > 0 fails, R below r_min)
compare holds max_search         search time-out counted, back to SEARCH
samples after the crossing       (a tone or a periodic transient)
fine maximum fails the compare   fine rejection counted, det_o falls, back
or the energy condition          to SEARCH
fine maximum on the first or     edge rejection counted, edge flag set,
last sample of the window        det_o falls, back to SEARCH
switching transient (impulse,    the coarse compare over both halves stays
burst, fast-decaying ringing)    below threshold; no det_o
preamble during FROZEN           ignored; readout continues
arm pulse in any state           capture aborted, readout aborted
                                 (ro_valid_o falls without ro_last_o),
                                 restart in SEARCH
ro_next_i rising while           ignored
ro_valid_o is low
rst_n in operation               every flop with a reset returns to it;
                                 IDLE until the next arm
===============================  ==========================================

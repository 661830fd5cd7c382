Sample frame and slot table
===========================

One accepted sample starts one *sample frame*. Its work is fixed by the
table below, counted in frame cycles from the clock in which the front
end presents the sample (cycle 0). A frame spans cycles 0 to 18; the
next frame may start at cycle 16, so the two overlap in cycles 16 to
18. The table uses every resource at most once per residue modulo 16,
which is why overlapping frames never ask for a resource twice in one
clock, and why nothing is dropped at exactly 16 clocks per sample.
When samples come slower, a frame ends and the engine idles.

Operands
--------

For sample n with lag L and window W of the frame's configuration:

======  ===============  ==========================================
name    sample           source
======  ===============  ==========================================
S       x[n]             front-end sample register, copied into the
                         scheduler at the end of cycle 0
A       x[n-L]           ring read, RAM slot 1
B       x[n-W]           ring read, RAM slot 2
C       x[n-W-L]         ring read, RAM slot 3
E       x[n-WR]          R's leaving sample: C in the coarse
                         configuration, B in the fine one (no read
                         of its own)
======  ===============  ==========================================

WR is the length of the energy window: WR = L + W = 128 in the coarse
configuration, where R covers every sample that P spans (section
*Bit-true arithmetic*), and WR = W = 1024 in the fine one. In the
coarse configuration L = W = 64, so A and B are the same sample, read
twice, and E = C: one table serves both configurations. A lagged operand
whose sample is older than the arm point (index below 0) is *masked*:
it multiplies as zero. The mask is applied when the multiplier operand
is selected, never on the RAM output path.

RAM and multiplier timing
-------------------------

* RAM slot s is the clock in which the scheduler's request register
  drives the ring. Read data leaves the ring (through the lane mux) in
  clock s+1 and is captured by the scheduler at the end of s+1: A is
  valid from cycle 3, B from 4, C from 5.
* Multiplier slot m is the clock in which the scheduler's request
  register drives ``vs_mul``; operands are selected in m-1 from
  registers valid in m-1. The product, with its tag, is valid in m+1
  (``vs_mul`` registers it) and is accumulated at the end of m+1.

The table
---------

======  ==========  ===================  ==================  =====
cycle   RAM         multiplier request   accumulate (result  note
                                         of request m-1)
======  ==========  ===================  ==================  =====
0       --          --                   --                  addresses formed
1       read A      --                   --
2       read B      S.I * S.I            --
3       read C      S.Q * S.Q            R += (load)         A valid
4       write S     S.I * A.I            R +=                B valid
5       --          S.Q * A.Q            Pre += (load)       C valid
6       --          S.Q * A.I            Pre +=
7       --          S.I * A.Q            Pim += (load)
8       --          E.I * E.I            Pim -=
9       --          E.Q * E.Q            R -=   (leave)
10      --          B.I * C.I            R -=   (leave)      R(n) final at end
11      --          B.Q * C.Q            Pre -= (leave)
12      --          B.Q * C.I            Pre -= (leave)
13      --          B.I * C.Q            Pim -= (leave)
14      --          thK * Rc2            Pim += (leave)      P(n) final at end
15      --          thK * Rc1            TH  = (load)
16      --          thK * Rc0            TH  = TH<<11 +
17      --          --                   TH  = TH<<11 +      thR(n) final at end
18      --          --                   --                  result(n) presented
======  ==========  ===================  ==================  =====

Residues modulo 16 in use: RAM {1, 2, 3, 4}; multiplier {2 .. 15, 0};
accumulator R {3, 4, 9, 10}, Pre {5, 6, 11, 12}, Pim {7, 8, 13, 14},
TH {15, 0, 1}. Multiplier residue 1 and RAM residues 0 and 5 to 15 are
free; readout reads use free RAM clocks only.

"(load)" marks the first product of an accumulator in a frame: on a
restart frame it replaces the accumulator instead of adding to it. The
threshold accumulator TH always loads at cycle 15. "(leave)" products
are issued, but their accumulation is suppressed unless the leaving
term is active (section *Restart*). Rc2, Rc1, Rc0 are the 11-bit chunks
of R_scaled(n) (section *Bit-true arithmetic*), taken from the R
accumulator, which holds R(n) from cycle 11 to cycle 19.

Register lifetimes that make the overlap legal (an operand is read in
the clock before its request, m-1): S is recaptured at the end of
cycle 16 and last read in 6; A, B, C are recaptured at the end of 18,
19 and 20 and last read in 6, 12 and 12; R(n) changes first at the end
of 19 and is last read in 15; P(n) changes first at the end of 21 and
is read in 18; TH changes first at the end of 31 and is read in 18.

Result
------

In cycle 18 ``vs_corr`` presents result(n): P(n), R(n), R_scaled(n),
thR(n), the frame's index and configuration. The detector captures it
at the end of 18 and issues the vectoring request in cycle 19; the
CORDIC answers in cycle 35 and the detector decides at the end of 35,
so outputs move in cycle 36. The next frame's vectoring request comes
in cycle 35 (its 19), the clock in which the CORDIC answers: one
vectoring per frame runs back to back.

Latency summary:

==================================  =======
from acceptance (cycle 0) to        clock
==================================  =======
R(n) in the accumulator             11
P(n) in the accumulators            15
thR(n)                              18
result(n) presented                 18
CORDIC request                      19
CORDIC response, decision           35
det_o / restart command             36
==================================  =======

Restart
-------

The sums restart from zero at a sample index t0: on the arm pulse
(t0 = 0, coarse), and on every detector decision that changes the
configuration or returns to search. A decision on result(n) restarts
at t0 = n + 3, the first frame that starts after the decision at any
sample rate; results n+1 and n+2 still belong to the old sums and the
detector discards them. The scheduler holds one pending restart
(index and configuration) and applies it in cycle 0 of frame t0.

For frame n after a restart at t0:

* entering terms (x[n], x[n-L]) are always accumulated;
* P's leaving terms (x[n-W] conj(x[n-W-L])) are accumulated only if
  n - W >= t0, and R's leaving terms (``|x[n-WR]|^2``) only if
  n - WR >= t0: a leaving term is subtracted only if its entering term
  was added. In the fine configuration the two conditions are the
  same;
* x[n-L] is masked if n - L < 0 and x[n-W-L] if n - W - L < 0, indices
  counted from the arm point; a lagged operand that is newer than the
  arm point but older than t0 is real ring data.

So at every sample P(n) equals the direct sum of x[k] conj(x[k-L])
over k = max(t0, n-W+1) .. n, and R(n) the direct sum of ``|x[k]|^2``
over k = max(t0, n-WR+1) .. n, with x[j] = 0 for j < 0. The conditions are kept with saturating fill
counters (samples since arm, samples since t0), so they hold however
long the block runs.

Which frames run
----------------

A frame *runs* (writes its sample and updates the sums) when the
detector is in SEARCH, MAXSEARCH, FINE, ESTIMATE or POST at its cycle 0.
In IDLE and FROZEN the frame is only paced and counted. The last frame
to run is F, the freeze index; frozen_o rises in its cycle 5, after its
write in cycle 4.

Readout reads
-------------

The readout asks for one ring read at a time; the scheduler grants it
in a clock whose next clock has no table RAM slot of a running frame,
drives the RAM in that next clock, and the data come back one clock
after that. In FROZEN no frame runs, so every request is granted at
once.

Verification
============

The reference model and the tests are written from this specification
by engineers other than the unit designers. Expected values come from
the C model or from an independent implementation in the bench, never
from the design.

Make targets
------------

======  =======================================================================
target  what it runs
======  =======================================================================
lint    Verilator --lint-only -Wall and slang on the RTL, Verible format check;
        every waiver in ``lint/`` has its reason beside it
test    every unit and top-level test and the model's own checks, fixed seeds,
        assertions on, random initial state; prints ``N passed, N failed``
elab    Yosys with read_slang reads the whole design under SYNTHESIS and fails
        on any latch, combinational loop, undriven or multiply driven net
======  =======================================================================

Assertions in the RTL
---------------------

======================  ====================================================
module                  property
======================  ====================================================
vs_front                accepted strobes are at least clks_per_sample apart;
                        an early strobe is never accepted
vs_ring_ram             address in range; no read and write in one access
vs_mul                  a response follows every request by one clock
vs_slot_sched           one RAM access per clock; no table RAM slot and
                        readout grant in one clock; a frame never still
                        needs a slot when the next acceptance uses it;
                        accumulate commands only in their table slots;
                        a pending restart index lies in the future
vs_corr                 accumulate commands only while a frame is in its
                        accumulate window; R_scaled within its bound
vs_cordic               no request while busy (except in the answer clock);
                        a response exactly 16 clocks after its request
vs_detect               det_o, cfo_valid_o and frozen_o only in the states
                        that allow them; CORDIC requests only when ready
vs_readout              ro_valid_o only with frozen_o; data and last stable
                        while ro_valid_o is high; valid rises only a clock
                        after data were set
======================  ====================================================

Tests
-----

===================  =============================================================
test                 what it checks
===================  =============================================================
model_self           the model's sliding sums against its direct sums, CORDIC
                     against double precision
model_numpy          the model's correlation of a frame against NumPy
unit_front           strobes at 15, 16, 17 clocks, continuous smp_valid_i, random
                     gaps, both rails of I and Q, reset in operation
unit_ring_ram        random reads and writes against a bench model, both lanes,
                     address wrap, reads of never-written samples compared with the
                     macro's random initial contents; the macro's words and lanes
                     seen through its array (any permutation of words or lanes fails)
unit_sync            the synchronizer's two-clock delay and reset value
unit_engine          vs_slot_sched with vs_corr and vs_mul: P, R, thR against a
                     direct sum in the bench at every sample, 100,000 random samples
                     at 16 clocks and at random slower rates, both configurations,
                     restarts, arm masking, random initial state
unit_cordic          vectoring and rotation against the model on random vectors in
                     all quadrants, axes, +-pi, extreme magnitudes; back to back
unit_readout         host drivers at random phase, slow, fast and irregular; bytes
                     against the specification's byte map; the handshake
                     latencies of section *Readout* checked to the clock; abort
                     by arm
top_e2e              ten and more seeded frames, each armed, detected, estimated,
                     frozen and read out in full, against the model
top_corners          half-spacing offsets, coarse angle near +-pi, strobes at 15
                     clocks, clipping, a frame during readout, arm mid-readout,
                     time-out, fine rejection, all-zero input, reset in operation
top_arm              the arm pulse in every state with frames in flight, in every
                     frame cycle 0 to 35 of a frame in flight, and a strobe in the
                     arm-pulse clock itself
top_stream           10^6 samples at 16 clocks per sample: zero drops
top_targets          200 frames at 30 dB: timing within 8 samples for 95 %, offset
                     within 0.02 spacings; misses printed
top_transients       2,000 and more seeded transients with no preamble at
                     thresh_i 128, against the model: det_o rises, fine and edge
                     rejections and search time-outs per class, printed; targets
                     below. Three runs, so that they share the cores:
                     ``top_transients`` (bursts, and the same number of samples of
                     plain noise), ``top_transients_impulse``,
                     ``top_transients_ringing``
top_after_transient  200 frames at 30 dB, each 64 to 2,000 samples after a
                     transient of a random class: 95 % detected within 8 samples
                     and 0.02 spacings; misses printed by name
model_false_alarm    captures away from the frame in the bit-true model over
                     300 frames at 30 dB at thresh_i 112 (none allowed), with the
                     figures at 96 and 128 printed
===================  =============================================================

Transient targets
-----------------

Measured by ``top_transients`` at thresh_i = 128, on transients alone
(no preamble), classes and levels of section *Reference model*:

============================  ================================================
class                         target
============================  ================================================
impulse                       no det_o rise
ringing, tau up to 32         no det_o rise (the coarse ratio of a clean
samples                       ringing is at most 1/cosh(2) = 0.27 there)
ringing, tau above 32         measured and printed (the ratio reaches 0.5 at
                              tau = 48.6: such a ringing is a repetition)
burst                         no more det_o rises than the same number of
                              samples of plain noise gives in the same test
============================  ================================================

Every top-level test runs with a checker bound into the block that
compares P and R with the model's direct sums at every result, checks
every output at every clock against the events the model predicts, and
compares the header and every captured sample byte with the model.

The list of known issues is in the README.

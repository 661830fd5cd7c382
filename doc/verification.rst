Verification
============

The reference model and the tests are written from this specification
by engineers other than the unit designers. Expected values come from
the C model or from an independent implementation in the bench, never
from the design.

Make targets
------------

========  =======================================================================
target    what it runs
========  =======================================================================
lint      Verilator --lint-only -Wall and slang on the RTL, Verible format check;
          every waiver in ``lint/`` has its reason beside it
test      every unit and top-level test and the model's own checks, fixed seeds,
          assertions on, random initial state; prints ``N passed, N failed``
elab      Yosys with read_slang reads the whole design under SYNTHESIS and fails
          on any latch, combinational loop, undriven or multiply driven net
coverage  the data of every unit and top-level test (their benches are built
          with Verilator line, branch and user coverage), merged: at least 90 %
          of lines and of branches in each module, every cover point of section
          *Cover points* hit
formal    the SymbiYosys proofs of section *Proofs*
mutants   the 30 deliberate test bugs of ``tests/mutants/mutants.tsv``, each on a
          copy of the tree, run against the test named for it: every one killed,
          at most two waived with a reason
pnr       outside CI: the stock OpenROAD flow to a routed, extracted layout at the
          slow and fast corners (``flow/``)
gl        outside CI, after pnr: the flow's netlist from unknown state in Icarus
          (every output known and at its reset value through reset, arm, a
          stream and a second reset), and top_e2e in Verilator on the netlist
          flattened with the cells' Liberty functions
========  =======================================================================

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
                     within 0.02 spacings; misses printed. Measured at thresh_i =
                     128, 300 LSB rms per component, the model's channel with 2
                     or 3 taps, offsets drawn uniformly in +-3.5 spacings,
                     lead-in 300 to 1,500 samples, strobes every 16 clocks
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

Cover points
------------

Every bench of the block is built once, with Verilator line, branch and
user coverage, so that each unit and top-level test writes its coverage data
as it runs (``build/<test>/<test>.dat``). ``make coverage`` merges the data
of these runs (run just before by ``make test`` in the same invocation, else
by itself) with ``verilator_coverage`` and writes the report to
``build/coverage/volley_sync/``:
lines and branches per module, every cover point with the tests whose
own data hit it, the exclusions with their reasons. It fails unless
every module has 90 % of its lines and 90 % of its branches covered and
every cover point below is hit; a failing run fails it too, except a
test listed as a known issue, whose data still count. The last line is
``coverage volley_sync: N modules passed, N failed; cover points: N hit, N
missed``.

The cover points are covergroups and cover properties of the cover
modules in ``tests/coverage/``, bound into every instance of their unit,
so the unit benches and the top level feed the same points and the RTL
carries none. The only exclusions are the benches' and the cover
modules' own lines (``tests/coverage/exclusions.vlt``). ``volley_sync``
itself is instances only and has no line to cover; its cover module
shows that it ran.

Two points are judged from the pins, since the block has no notion of a
preamble or a transient: *a frame during FROZEN* is 256 accepted samples
with ``|I|`` or ``|Q|`` of 256 or more (27 times the tests' receiver
noise) while the readout is still sending; *transient, no det_o* is an
accepted sample of 1024 or more while the detector runs with det_o low,
followed by 2048 accepted samples with det_o still low.

=============================================================  ========================================  ==============================
cover point                                                    sampled in                                hit by
=============================================================  ========================================  ==============================
every detector state                                           vs_detect: covergroup ``cg_det_state``    unit_detect, every top-level
                                                                                                         test
every detector transition, with its cause                      vs_detect: covergroup                     unit_detect, every top-level
                                                               ``cg_det_transition``                     test
arm pulse in every detector state                              vs_detect: covergroup ``cg_det_arm``      unit_detect, every top-level
                                                                                                         test
arm pulse in every frame cycle 0 to 35 of a running frame      vs_slot_sched: covergroup                 unit_engine, top_arm
                                                               ``cg_sched_arm``
strobe 15 clocks after the last accepted one                   vs_front: covergroup ``cg_front_strobe``  unit_front, top_corners
strobe 16 clocks after the last accepted one                   vs_front: covergroup ``cg_front_strobe``  unit_front, every top-level
                                                                                                         test
strobe 17 clocks after the last accepted one                   vs_front: covergroup ``cg_front_strobe``  unit_front, top_corners,
                                                                                                         top_e2e
strobe spacing 1 to 14 and 18 and more clocks                  vs_front: covergroup ``cg_front_strobe``  unit_front, every top-level
                                                                                                         test
error case: early strobe discarded, overrun_o set              vs_front: ``c_early_overrun``             unit_front, top_corners
error case: clip on both rails of I (-2048, 2047)              vs_front: covergroup ``cg_front_rail``    unit_front,
                                                                                                         top_after_transient,
                                                                                                         top_corners, top_transients,
                                                                                                         top_transients_impulse
error case: clip on both rails of Q (-2048, 2047)              vs_front: covergroup ``cg_front_rail``    unit_front,
                                                                                                         top_after_transient,
                                                                                                         top_corners, top_transients,
                                                                                                         top_transients_impulse
strobe in the arm-pulse clock takes index 0                    vs_front: ``c_strobe_in_arm_clock``       unit_front, top_arm
error case: all-zero input, no crossing                        vs_detect: ``c_err_all_zero``             unit_detect, top_corners
error case: tiny input, R below r_min                          vs_detect: ``c_err_tiny_energy``          unit_detect,
                                                                                                         top_after_transient,
                                                                                                         top_corners,
                                                                                                         top_transients_ringing
error case: compare holds max_search samples                   vs_detect: ``c_err_search_timeout``       unit_detect,
                                                                                                         top_after_transient,
                                                                                                         top_corners,
                                                                                                         top_transients_ringing
error case: fine maximum fails the compare                     vs_detect: ``c_err_fine_fails_compare``   unit_detect,
                                                                                                         top_after_transient,
                                                                                                         top_corners,
                                                                                                         top_transients_ringing
error case: fine maximum fails the energy condition            vs_detect: ``c_err_fine_fails_energy``    unit_detect,
                                                                                                         top_transients_ringing
error case: fine maximum on the first sample of the window     vs_detect: ``c_err_edge_first``           unit_detect,
                                                                                                         top_after_transient,
                                                                                                         top_transients_ringing
error case: fine maximum on the last sample of the window      vs_detect: ``c_err_edge_last``            unit_detect,
                                                                                                         top_after_transient,
                                                                                                         top_transients_ringing
error case: transient-level input, no det_o                    volley_sync:                              top_after_transient,
                                                               ``c_transient_no_detection``              top_stream, top_transients,
                                                                                                         top_transients_impulse,
                                                                                                         top_transients_ringing
error case: a frame arriving during FROZEN                     volley_sync: ``c_frame_during_frozen``    top_after_transient, top_arm,
                                                                                                         top_corners, top_e2e,
                                                                                                         top_stream, top_targets
error case: arm aborts the readout in the header               vs_readout: ``c_abort_in_header``         unit_readout,
                                                                                                         top_after_transient, top_arm,
                                                                                                         top_stream, top_targets
error case: arm aborts the readout in the samples              vs_readout: ``c_abort_in_samples``        unit_readout, top_arm,
                                                                                                         top_corners
error case: ro_next_i rising while ro_valid_o is low           vs_readout: ``c_next_rise_valid_low``     unit_readout,
                                                                                                         top_after_transient,
                                                                                                         top_corners, top_e2e
a readout taken to its last byte                               vs_readout: ``c_readout_complete``        unit_readout,
                                                                                                         top_after_transient, top_arm,
                                                                                                         top_corners, top_e2e,
                                                                                                         top_stream, top_targets
error case: rst_n in operation                                 vs_detect: ``c_err_reset_in_operation``   unit_detect, top_corners
CORDIC vectoring in four quadrants, on the axes, at +-pi       vs_cordic: covergroup ``cg_cordic_vec``   unit_cordic, unit_detect,
                                                                                                         every top-level test
CORDIC rotation angle in four quadrants, on the axes, at +-pi  vs_cordic: covergroup ``cg_cordic_rot``   unit_cordic, unit_detect,
                                                                                                         top_after_transient, top_arm,
                                                                                                         top_corners, top_e2e,
                                                                                                         top_stream, top_targets
coarse angle near +pi and near -pi                             vs_detect: ``c_coarse_angle_*``           unit_detect,
                                                                                                         top_after_transient,
                                                                                                         top_corners,
                                                                                                         top_transients_ringing
fine angle near +pi and near -pi                               vs_detect: ``c_fine_angle_*``             unit_detect,
                                                                                                         top_after_transient, top_arm,
                                                                                                         top_corners, top_e2e,
                                                                                                         top_targets
offset near +0.5 and -0.5 spacing                              vs_detect: ``c_cfo_near_*``               unit_detect,
                                                                                                         top_after_transient, top_arm,
                                                                                                         top_corners, top_e2e,
                                                                                                         top_targets
N_CAP below DEPTH                                              vs_detect: ``c_ncap_below_depth``         unit_detect,
                                                                                                         top_after_transient, top_arm,
                                                                                                         top_corners, top_e2e,
                                                                                                         top_targets
N_CAP equal to DEPTH                                           vs_detect: ``c_ncap_equal_depth``         unit_detect,
                                                                                                         top_after_transient,
                                                                                                         top_corners, top_stream
sample index wrap at the front end                             vs_front: ``c_index_wrap``                unit_front, top_stream,
                                                                                                         top_transients,
                                                                                                         top_transients_impulse,
                                                                                                         top_transients_ringing
sample index wrap at the detector                              vs_detect: ``c_result_index_wrap``        unit_detect, top_stream,
                                                                                                         top_transients,
                                                                                                         top_transients_impulse,
                                                                                                         top_transients_ringing
search time-out count at 255                                   vs_detect: ``c_timeout_count_saturated``  unit_detect
fine rejection count at 255                                    vs_detect: ``c_reject_count_saturated``   unit_detect
edge rejection count at 255                                    vs_detect: ``c_edge_count_saturated``     unit_detect
=============================================================  ========================================  ==============================

"Hit by" is from one run of ``make coverage`` on this release: all ten
modules passed (the lowest, vs_cordic, at 92.6 % of lines and 90.0 % of
branches), 38 cover points hit, none missed.

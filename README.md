# volley-sync

Frame trigger and capture block for the line-diagnostic port of a powerline
adapter chip, in synthesizable SystemVerilog for IHP SG13G2 at 80 MHz.

It watches 12-bit I/Q ADC samples (at most one per 16 clocks), detects an
OFDM preamble by delayed autocorrelation (Schmidl-Cox, coarse over 64-sample
short symbols, fine over a 512-sample repeated element C), estimates the
carrier offset with one serial 16-iteration CORDIC, freezes a 4096-sample
ring of raw samples around the frame, and reads a header and the whole
capture out on a byte-wide four-phase handshake. One 12x12 multiplier and
one single-port SRAM macro (RM_IHPSG13_1P_2048x64_c2_bm_bist) are shared by
a fixed 16-slot schedule; the sums are exact integers and there is no
divider.

The specification is in `doc/` (reStructuredText, start at
`doc/index.rst`); the RTL, the reference model and the tests are written
from it.

## Layout

| path | contents |
| --- | --- |
| `doc/` | specification: interface, units, configuration, slot table, bit-true arithmetic, detection, readout, reference model, verification |
| `rtl/` | one module per file; `volley_sync.f` (synthesis), `volley_sync_sim.f` (simulation: adds `rtl/sim/`, the project's behavioral model of the SRAM macro) |
| `tests/model/` | C reference model (generator, bit-true estimator, double-precision scorer), its self test and the NumPy cross-check |
| `tests/common/` | DPI-C import package of the model |
| `tests/unit/`, `tests/top/` | unit benches and the top-level bench (Verilator) |
| `tests/cases/` | seed names and case lists written for these tests |
| `tests/tests.mk` | registry of benches and tests; `tests/known_issues.txt` the tests known to fail |
| `lint/` | Verilator waivers, the Yosys elaboration check |
| `flow/` | OpenROAD flow settings and timing constraints |

## Build and test

Requirements: Verilator 5.052, slang, Verible, Yosys with read_slang, gcc,
Python 3 with NumPy, and `PDK_ROOT` pointing at a PDK tree holding
`ihp-sg13g2` (for the SRAM macro's ports in `make elab`).

    make lint test elab

This is the test command; CI (`.ci/run`) installs the Debian packages it
needs and runs exactly it.

* `make lint`: Verilator `--lint-only -Wall` and slang on the RTL, Verible
  format check on every SystemVerilog file.
* `make test`: every test in `tests/tests.mk`, each built in
  `build/<bench>/` and run in `build/<test>/` with a log and a result; the
  last line is `test: N passed, N failed`. A test counts as passed only if
  its bench exits 0 and prints `TEST PASSED`.
* `make elab`: Yosys reads the whole design as synthesis sees it and fails
  on an unresolved module, a latch, a combinational loop, an undriven or a
  multiply driven net, or an inferred memory instead of the macro.
* `make test-<name>` runs one test, e.g. `make test-top_e2e`.

Simulation runs with assertions on and random initial state
(`--x-initial unique`, `+verilator+rand+reset+2`) on fixed seeds.

## Seeds and the reference model

Every random input comes from the model's own generator (xoshiro256**
seeded through splitmix64). A test names its seeds: the seed of a name is
its 32-bit FNV-1a hash, and the names are listed in `tests/cases/`. A bench
reads its case list, generates each frame from its name, and prints the
name with every result and every miss.

The model checks itself (`model_self`): its sliding sums against its direct
sums over long random runs with restarts, its CORDIC against double
precision within the bounds of the specification, and its estimate on a
set of frames against the truth and the double-precision scorer.
`model_numpy` compares its correlation of a generated frame, at every
sample, with NumPy computing the lagged products and window sums directly.

## Status

What is built and runs in `make lint test elab` today:

* The whole block: every unit of the specification, wired at the top level,
  every output port driven by its logic. `make lint` and `make elab` pass
  (no latch, loop, undriven or multiply driven net; the ring is the one
  macro instance).
* Unit benches: `unit_sync`, `unit_front` (strobes at 15, 16, 17 clocks,
  continuous strobes, random gaps, both rails, index wrap, arm, reset in
  operation), `unit_ring_ram` (random traffic against a bench model, both
  lanes, wrap, random initial contents), `unit_engine` (scheduler,
  correlator, multiplier and ring: P, R, R_scaled and thR of every result
  against direct sums formed in the bench, 141,240 samples at 16 clocks
  and slower, both configurations, restarts, arm masking, random initial
  state), `unit_cordic` (24,000 vectorings and rotations against the
  model, back to back at 16 clocks, flush, reset), `unit_readout` (random
  headers and hosts against the byte map, abort by arm), `unit_detect`
  (the detector with the real CORDIC against an independent reference of
  the state machine: crossings, time-outs, fine passes and the three
  kinds of rejection, ties, window edges, hold-off, index wrap, arm in
  every state, slower sample rates).
* Top level against the bit-true model, with a checker bound into the
  block that compares P and R with the model's direct sums at every
  result of every top-level test:
  * `top_e2e`: 11 seeded frames (offsets -3.45 to +3.50 spacings, two of
    them near half a spacing), each armed, detected, estimated, frozen and
    read out in full; every header byte, every captured sample, cfo_o and
    the exact clock of det_o, sym_start_o, cfo_valid_o and frozen_o
    compared with the model; boundary and offset printed against the
    truth and the double-precision scorer.
  * `top_corners`: offsets near half a spacing, coarse angle near +-pi,
    early strobes at 15 clocks during a capture, a clipping frame, a
    frame arriving during readout, arm mid-readout, a search time-out on
    a tone, a fine rejection of a short section without element C,
    all-zero input, reset in operation.
  * `top_arm`: 64 arms in every state with frames in flight (SEARCH,
    MAXSEARCH, FINE, ESTIMATE, POST, FROZEN, mid-readout); nothing of
    the aborted capture appears after the arm pulse, and the next capture
    matches the model.
  * `top_stream`: 10^6 samples at exactly 16 clocks per sample with five
    captures in the stream: 1,000,000 strobes, all accepted, `drops: 0`.
  * `top_targets`: 200 seeded frames at 30 dB SNR, offsets uniform in
    +-3.5 spacings, 1 to 3 taps: 200 of 200 within 8 samples of the true
    boundary (target: 95 %), offset error at most 0.00059 spacings
    (target: 0.02), mean timing error 0.94 samples; misses are printed
    (none in this run).
* The reference model's own checks: `model_self`, `model_numpy`;
  `model_false_alarm` measures false captures at a low threshold (a
  known issue, below).

Figures above are from `make test` (the test named with each). The whole
`make lint test elab` took 3 min 36 s on 8 cores.

Not built yet: the coverage, formal and mutant targets and the
gate-level check of the requirements' sign-off list.

`make pnr` runs the stock OpenROAD flow on `flow/config.mk` (one 80 MHz
clock, delays on all ports, slow and fast corners) into `build/pnr/`,
outside CI. One run of that flow command, on a copy of this tree before
the hold margin was added to `flow/config.mk`, went from synthesis to GDS
in 71 minutes on 4 cores: 14,450 instances, every net routed, no router
DRC violation, setup met with 2.19 ns of slack at the slow corner and
6.93 ns at the fast one (the worst paths are the ring read data through
the lane mux and the capture enable), but hold missed by 0.12 ns at the
fast corner after extraction (47 endpoints, mostly the macro's data and
address pins). `HOLD_SLACK_MARGIN = 0.2` is now set for that; the rerun
with it had not finished, so the release condition of `make pnr` is not
met yet. KLayout DRC, LVS and the gate-level simulation were not run.

## Known issues

One test fails and is listed in `tests/known_issues.txt`; it does not fail
`make test`. Weaknesses found by the tests, by fault injection or by
reasoning:

* A burst that ends in quiet (a switching transient, a short section with
  no element C) can cross the coarse threshold at its falling edge, where
  the lagged half of the window holds the burst and the newer half only
  noise. The fine stage then rejects it (its energy condition, see the
  specification, section "Detection"), but the detector is blind for
  about 1,800 samples while it does.
* At offsets beyond the tested +-3.5 spacings the timing can miss: a
  frame at +3.6 spacings with two taps came out 11 samples late, in the
  bit-true model and in the double-precision scorer alike (`model_self`
  prints it and does not count it), so the cause is the algorithm, not
  the fixed point.
* False captures at low thresholds (failing test `model_false_alarm`,
  listed in `tests/known_issues.txt`). A noise crossing in the lead-in
  ends MAXSEARCH early; the fine window, placed relative to that false
  coarse maximum, then ends on the rising flank of the true fine peak,
  whose ratio and energy pass. Over 1,000 frames at 30 dB the bit-true
  model made 24 such captures (more than 64 samples from the frame) at
  thresh_i 96, 1 at 112 and none at 128 (`model_false_alarm` with its
  threshold and frame count changed by hand; the suite runs 300 frames at
  112). The bench's `arm-next-07-plus-2p78` capture in `top_arm`
  (thresh_i 112, boundary 548 samples early) is of the same kind, in the
  RTL and the model alike. 23 of the 24 at 96 had the fine maximum on the
  window's edge; rejecting a fine maximum on either edge turned the
  edge ones into misses in a trial of the model, and is the proposed fix
  (it changes the specification, the model and the detector together, so
  it was not made here).
* The top-level bench keeps strobes 8 clocks away from the arm edge, so
  an arm pulse lands only in frame cycles 11 to 18 of the last frame (and
  later cycles of earlier frames); a strobe in the arm-pulse clock itself
  is not exercised at the top level.
* The scheduler clears a pending restart on any accepted sample; clearing
  it only on running frames would pass every bench (the detector never
  restarts into a frame that does not run).
* The ring bench cannot see the macro's word and lane mapping (any
  consistent permutation passes), and the readout bench checks handshake
  latencies against bounds, not exact clocks.
* The correlator's accumulate path (tag select, 41-bit adder) and the
  ring's capture path (9.05 ns clock-to-out, lane mux, load enable) are
  the tightest paths on paper; they have not been through the flow.
* Tool limits met here: Verilator samples `disable iff` only at clock
  edges, so a reset pulse between two edges can trip an assertion that
  started before it; `--x-initial unique` gives every element of an
  unpacked array the same random value, which is why the SRAM model
  draws its contents with `$urandom`.

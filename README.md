# volley-sync

Frame trigger and capture logic for the line-diagnostic port of a
powerline adapter chip, in synthesizable SystemVerilog for IHP SG13G2 at
80 MHz, with the first companion blocks of the same receiver.

| block | what it does |
| --- | --- |
| `volley_sync` | watches 12-bit I/Q ADC samples (at most one per 16 clocks), detects an OFDM preamble by delayed autocorrelation (Schmidl-Cox, coarse over 64-sample short symbols with the energy of both halves, fine over a 512-sample repeated element C), ignores mains switching transients, estimates the carrier offset with one serial 16-iteration CORDIC, freezes a 4096-sample ring of raw samples around the frame and reads a header and the whole capture out on a byte-wide four-phase handshake. One 12x12 multiplier and one single-port SRAM macro (RM_IHPSG13_1P_2048x64_c2_bm_bist) are shared by a fixed 16-slot schedule; the sums are exact integers and there is no divider. |
| `fft_framer` | takes the same samples, volley_sync's symbol-start pulse and offset, keeps a 2,048-sample lookback ring, frames the last two copies of element C and every payload symbol (cyclic prefix stripped, a few samples of back-off into it), derotates by the offset and transforms each window with a memory-based 512-point FFT in block floating point; 512 bins per window on a valid/ready stream. |
| `agc_loop` | measures the energy of the same samples over a power-of-two window on one multiplier, converts it to a level in 1/16 dB without a divider, and steers a 6-bit analog gain code toward a target with a hysteretic dead band, fast attack, slow decay, an immediate step down on clipping, blanking after every change and a hold input (volley_sync's det_o). |

Each block has its own top module, package with its configuration
struct, file lists, specification chapter, tests and flow settings, and
is usable alone. The specification is in `doc/` (reStructuredText, start
at `doc/index.rst`; the companions in `doc/fft_framer/` and
`doc/agc_loop/`); the RTL, the reference models and the tests are written
from it.

## Layout

| path | contents |
| --- | --- |
| `doc/` | specification: volley_sync's chapters, `formal.rst` (proofs), `fft_framer/`, `agc_loop/` |
| `rtl/` | volley_sync, one module per file; `volley_sync.f` (synthesis), `volley_sync_sim.f` (simulation: adds `rtl/sim/`) |
| `rtl/fft_framer/`, `rtl/agc_loop/` | the companion blocks, with their own file lists |
| `rtl/sim/` | the project's behavioral models of the SRAM macros (simulation only) |
| `tests/model/`, `tests/common/` | volley_sync's C reference model (generator with mains transients, bit-true estimator, double-precision scorer), its checks, its DPI-C package |
| `tests/unit/`, `tests/top/` | volley_sync's unit benches and top-level bench (Verilator) |
| `tests/fft_framer/`, `tests/agc_loop/` | each companion's model, benches and `tests.mk` |
| `tests/formal/`, `tests/coverage/`, `tests/mutants/`, `tests/gl/` | proofs, coverage, deliberate test bugs, gate-level check of volley_sync |
| `tests/cases/` | seed names and case lists written for these tests |
| `tests/tests.mk` | registry of volley_sync's benches and tests; `tests/known_issues.txt` the tests known to fail |
| `lint/` | lint waivers and Yosys elaboration checks, one set per block |
| `flow/` | OpenROAD flow settings and constraints: volley_sync in `flow/`, companions in `flow/<block>/` |

## Build and test

Requirements: Verilator 5.052, slang, Verible, Yosys with read_slang,
SymbiYosys with yices, eqy, Icarus Verilog, gcc, Python 3 with NumPy, and
`PDK_ROOT` pointing at a PDK tree holding `ihp-sg13g2` (the SRAM macros'
ports for `make elab`, the cell models for `make gl`). `make pnr` also
needs `FLOW_HOME` (the OpenROAD flow scripts).

    make lint test elab coverage formal mutants

This is the test command; CI (`.ci/run`) installs the Debian packages it
needs and runs exactly it.

* `make lint`: Verilator `--lint-only -Wall` and slang on every block,
  Verible format check on every SystemVerilog file.
* `make test`: every test of `tests/tests.mk` and of the blocks'
  `tests.mk`, each built in `build/<bench>/` and run in `build/<test>/`
  with a log and a result; the last line is `test: N passed, N failed`.
  A test passes only if its bench exits 0 and prints `TEST PASSED`. A
  failure listed in `tests/known_issues.txt` is reported and does not
  fail the target.
* `make elab`: Yosys reads each block as synthesis sees it and fails on
  an unresolved module, a latch, a combinational loop, an undriven or a
  multiply driven net, or an inferred memory instead of a macro.
* `make coverage`: volley_sync's tests again with Verilator line, branch
  and user coverage, merged; fails under 90 % of lines or branches in
  any module, or on any cover point of the test plan not hit.
* `make formal`: the SymbiYosys proofs of `doc/formal.rst`.
* `make mutants`: the 30 deliberate test bugs of
  `tests/mutants/mutants.tsv`, each applied to a copy of the tree and
  run against the test named for it.
* `make test-<name>`, `make formal-<proof>` run one.
* `make pnr` (volley_sync), `make pnr-fft_framer`, `make pnr-agc_loop`:
  the stock OpenROAD flow into `build/pnr/` and `build/pnr-<block>/`,
  outside CI. `make gl` then checks volley_sync's routed netlist.

Simulation runs with assertions on and random initial state
(`--x-initial unique`, `+verilator+rand+reset+2`) on fixed seeds.

## Seeds and the reference models

Every random input comes from a model's own generator (xoshiro256**
seeded through splitmix64). A test names its seeds: the seed of a name
is its 32-bit FNV-1a hash, and the names are listed in `tests/cases/`.
volley_sync's model checks itself (`model_self`: sliding against direct
sums, CORDIC against double precision, the transient generator) and is
cross-checked against NumPy (`model_numpy`); fft_framer's model likewise
(`ff_model_self`, `ff_model_numpy` against `numpy.fft`); agc_loop's
model checks its converter against its error bound (`agc_model_self`).

## Status

Figures below are from the make target named with each, run on this
tree; times were taken on 8 cores while other builds shared the machine,
so they are upper bounds.

### volley_sync (release 1.0)

Every unit of the specification is built, wired at the top level and
run there. Release 1.0 changed the detection: the coarse energy R spans
both halves of the 128 samples that P spans (compare `K|P| > thK R/2`),
so that impulses, bursts and fast-decaying ringing of the mains no longer
cross; a fine maximum on an edge of its candidate window is rejected and
counted (header byte 31, format 0x02); the fine energy condition is
`fr >= cr >> 1`.

* Unit benches against the specification (expected values from the C
  model or a reference in the bench): `unit_sync`, `unit_front` (strobes
  at 15, 16, 17 clocks, both rails, index wrap, reset in operation),
  `unit_ring_ram` (the macro's words and lanes seen through its array;
  permuted mappings fail it), `unit_engine` (P and R against direct sums
  at every result, 138,271 results, both configurations, restarts, arm
  masking, the R window of 128 samples), `unit_cordic`, `unit_readout`
  (the handshake latencies of the specification checked to the clock),
  `unit_detect` (an independent reference of the state machine: 263 M
  checks; ratio, energy-floor, energy and edge rejections, ties, hold-off,
  counters saturating).
* Top level against the bit-true model, with a checker bound into the
  block comparing P and R with the model's direct sums at every result:
  `top_e2e` (11 frames read out in full, every byte, cfo_o and event
  clock), `top_corners`, `top_arm` (120 arms in every state and in every
  frame cycle 0 to 35 of a frame in flight, 28 strobes in the arm-pulse
  clock itself), `top_stream` (10^6 samples at 16 clocks: 1,000,000
  accepted, `drops: 0`), `top_targets` (200 frames at 30 dB: 200 within 8
  samples, offset error at most 0.00059 spacings; targets 95 % and 0.02),
  `top_after_transient` (200 frames 64 to 2,000 samples after a
  transient: 192 detected within 8 samples and 0.02 spacings, target
  190; the 8 misses, all after a ringing with a decay constant of 69 to
  227 samples, are printed by name).
* Transients at thresh_i 128 (`top_transients`, `top_transients_impulse`,
  `top_transients_ringing`, 2,100 transients): no det_o rise on 700
  impulses, 332 ringings with tau up to 32 samples and 700 bursts (plain
  noise of the same length: none); ringing with tau above 32 (a
  repetition by the block's own measure) raised det_o on 221 of 368,
  each rejected by the fine stage (207 fine, 14 edge rejections).
* Model: `model_self`, `model_numpy`, `model_transients` (the same rates
  on the bit-true model alone), `model_false_alarm` (300 frames: no
  capture away from the frame at thresh_i 112, also none at 96 and 128).
* `make coverage`: all 10 modules at or above 90 % of lines and branches
  (lowest: vs_cordic, 92.6 % of lines, 90.0 % of branches); 38 of 38
  cover points hit.
* `make formal`: 9 unbounded k-induction proofs (front end at 16 and 255
  clocks per sample, synchronizer, multiplier, ring wrapper, CORDIC,
  scheduler, readout, detector) and the engine invariant as a bounded
  check (below); 119 s in CI's run.
* `make mutants` (8 minutes in CI's run): of the 30 faults on lines
  drawn once with shuf (15 in control logic, across the units; vs_corr
  drew none), 23 killed by their
  tests, 6 proved equivalent with eqy (a dead default, reset values that
  the first sample or the arm pulse rewrites before any read, a reset
  port read only by assertions), 1 waived with its reason in the table
  (a reset value of N_CAP that the arm pulse overwrites before the header
  is read), none survived. These are deliberate test bugs, applied only
  to copies of the tree.
* `make pnr`: the stock OpenROAD flow on this RTL, one 80 MHz clock, delays
  on all ports, slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners: die
  1,000 x 1,000 um (1.0 mm2, the previous floorplan was 1.21 mm2), core
  917,627 um2, 15,639 instances (1,450 flops, 3,236 timing-repair
  buffers, the macro), utilization 78.9 % with the macro and 54.6 % of
  the standard-cell area; every net routed, no router DRC violation,
  worst setup slack +1.63 ns (slow corner), worst hold slack +0.11 ns
  (fast corner), no negative slack at either corner, no timing exception
  (clock minimum period 10.87 ns). 89 minutes on 4 cores beside other
  builds.
* `make gl`: on that routed netlist (15,618 cells and the macro), reset from
  X in Icarus passed (every output known and at its reset value through
  reset, arm, a stream and a second reset), and top_e2e on the netlist
  flattened with the cells' Liberty functions passed (11 frames, every
  byte and event clock against the model); 189 s.

### fft_framer

Built: front end, lookback ring, framer with loader, derotator, transform
engine (radix-2, one butterfly every two clocks on two multipliers, block
floating point, four 256x32 bank macros), output stage. Every test passes:
the model's own checks and NumPy cross-check (`ff_model_self`,
`ff_model_numpy`), unit benches of the engine (1,417 windows, 725,688
bins exact; impulses at every position, tones on every bin),
derotator, front end, ring and framer (cp_len 0, 128, 488, 496 and a
back-off of 5), and top-level tests against the bit-true model:
`ff_top_stream` (pulse to the first window's last bin in 5,703 clocks,
budget 6,144), `ff_top_sustain` (one window every 4,662 clocks, target
6,144 or better), `ff_top_stall` (stalled consumers cost whole windows:
15 dropped and counted, none partial), `ff_top_sqnr` (SQNR at least
61.70 dB at full scale and 52.75 dB 30 dB backed off; targets 58 and 50),
`ff_top_corners`, `ff_top_frames`, and `ff_top_vs`: volley_sync drives the
framer on 16 frames; equalized by the true channel, 28,000 QPSK decisions
without an error (EVM -27.3 dB at worst). `flow/fft_framer/` holds its
flow settings; no layout of this block was run.

### agc_loop

Built: front end, energy meter, level converter, loop controller. Every
test passes: the model's converter within its 0.170 dB bound
(`agc_model_self`), unit benches, the whole block clock for clock against
the model (`agc_top_bittrue`), and the targets in a closed loop through a
model of the analog stage and the ADC: steps of up to +-40 dB settled
within the bound (`agc_loop_settle`: -40 dB in 20 changes and 22,790
samples against 23 and 27,200), no change over 10^6 samples inside the
band (`agc_loop_steady`), no limit cycle at any of 201 levels
(`agc_loop_nocycle_a` to `_d`), no change under hold (`agc_loop_hold`),
clipping, fades, enable, reset and early strobes; `agc_joint_volley`:
volley_sync's det_o holds the gain through 40 frames, all detected within
8 samples and 0.0005 spacings. One flow run (`make pnr-agc_loop`): 3,157
instances, 41,321 um2 in a 310 um die, 57.9 % utilization, every net
routed, no DRC violation, setup slack +4.61 ns at the slow corner
(enable_i to at_min_o; worst flop to flop +5.29 ns, the multiplier) and
hold slack +0.18 ns at the fast corner.

The whole test command from a clean clone through `.ci/run` (empty HOME):
lint and elab passed for all three blocks, `test: 58 passed, 0 failed`
with no known issue failing, coverage passed, `formal: 9 proved, 0
failed; bounded checks passed: 1`, `mutants: 23 killed, 6 equivalent, 0
survived, 1 waived, 0 errors of 30`; 34 min 43 s on 8 cores with a layout
run beside it.

## Known issues

`tests/known_issues.txt` lists no failing test today. Weaknesses, limits
and checks not run:

* The engine invariant (P and R equal the direct sums however long the
  block runs) is proved only as a bounded check: 40 clocks on a reduced
  configuration (short_len 2, fine lag 3, window 4, depth 8) with 2-bit
  samples, reaching the arm pulse and the first frames but not a filled
  window. Two unbounded attempts did not decide: abc pdr ran 7 minutes
  without converging; k-induction over 20 clocks with strengthening
  invariants passed its base case but the step was undecided after 15
  minutes (`make formal-engine_induction`, outside `make formal`). The
  simulation counterparts are `unit_engine` and the checker bound into
  every top-level test.
* A ringing with a decay constant above about 48 samples is a repetition
  by the coarse metric and raises det_o until the fine stage rejects it;
  a frame that arrives during that reaction is missed (all 8 misses of
  `top_after_transient`, whose 192 of 200 clear the target by 2).
* At offsets beyond the tested +-3.5 spacings the timing can miss (a
  frame at +3.6 spacings with two taps came out 11 samples late, in the
  bit-true model and the double-precision scorer alike).
* The burst target of `top_transients` compares 0 rises with 0 rises of
  plain noise: it fails only if bursts start to trigger.
* `make coverage`: vs_cordic's branches are at 90.0 % exactly; the misses
  are a constant function evaluated at elaboration and unreachable
  `default` arms, not excluded. The cover points "frame during FROZEN"
  and "transient without det_o" are judged from signal levels.
* `make gl` checks a missing reset only where it reaches a pin; top_e2e
  on the netlist is two-state and untimed, and checks the pins only.
* Layout: KLayout DRC and LVS were not run (the router's own check is
  clean). The die was shrunk once, to 1.0 x 1.0 mm, which closes; a
  0.96 x 0.96 mm floorplan was started and had not finished routing when
  this was written, so 1.0 mm2 is the smallest die known to close.
* Mutants: 7 of the 30 drawn lines cannot change the block's behaviour
  (6 proved equivalent, 1 waived). The equivalence proofs of reset
  values start both designs from the same all-zero power-up state, not
  from every one, and two of them (the correlator's reset port, the
  front end's sample register) are proved through a small wrapper
  (`tests/mutants/eqy/`). Two kills (the multiplier's response valid,
  a BIST tie-off) come from assertions and the SRAM model's check, not
  from a wrong output.
* The scheduler clears a pending restart on any accepted sample;
  clearing it only on running frames would pass every bench (the
  detector never restarts into a frame that does not run).
* CI runs `make lint test elab coverage formal mutants`; on this machine
  that took 34 min 43 s, above the half hour aimed at (a layout run shared
  the machine).
* fft_framer: both reference windows are guaranteed for cp_len + back-off
  up to 172 samples only when a pulse finds both window buffers full (up
  to 488 at the default back-off when the framer is idle); above, the
  oldest reference window may be dropped (flagged and counted), and for
  cp_len 489 to 511, which volley_sync allows, it always is. The joint
  test has no frame estimated 7 or 8 samples late (worst +6); the
  payload index wrap at 2^16 symbols and sample rates below one per 16
  clocks are not tested at the top level; no layout was run.
* agc_loop: the defaults are stated for a tone-like input; for noise-like
  input the window energy fluctuates by about 0.62 dB at 1,024 samples,
  and the no-overshoot and no-move rules then need dead_band >= 32 (or
  decay_step 1) and hyst >= 20. With volley_sync's det_o on hold_i the
  gain stays frozen from a detection until the host re-arms volley_sync.
  The gain code can only be set by reset (gain_init).
* Repeated code: the three SRAM behavioral models in `rtl/sim/` differ
  only in their widths; the companions' front ends, ring wrappers, PRNG
  and power grid repeat volley_sync's so that each block stands alone;
  and the AGC and FFT benches repeat driver and scoreboard code between
  their unit, top and joint benches. None of it is factored yet.
* Tool limits met here: Verilator samples `disable iff` only at clock
  edges, so a reset pulse between two edges can trip an assertion that
  started before it; `--x-initial unique` gives every element of an
  unpacked array the same random value, which is why the SRAM models
  draw their contents with `$urandom`.

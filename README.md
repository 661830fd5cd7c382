# volley-sync

Frame trigger and capture logic for the line-diagnostic port of a
powerline adapter chip, in synthesizable SystemVerilog for IHP SG13G2 at
80 MHz, with the first companion blocks of the same receiver.

| block | what it does |
| --- | --- |
| `volley_sync` | watches 12-bit I/Q ADC samples (at most one per 16 clocks), detects an OFDM preamble by delayed autocorrelation (Schmidl-Cox, coarse over 64-sample short symbols with the energy of both halves, fine over a 512-sample repeated element C), ignores mains switching transients, estimates the carrier offset with one serial 16-iteration CORDIC, freezes a 4096-sample ring of raw samples around the frame and reads a header and the whole capture out on a byte-wide four-phase handshake. One 12x12 multiplier and one single-port SRAM macro (RM_IHPSG13_1P_2048x64_c2_bm_bist) are shared by a fixed 16-slot schedule; the sums are exact integers and there is no divider. |
| `fft_framer` | takes the same samples, volley_sync's symbol-start pulse and offset, keeps a 2,048-sample lookback ring, frames the last two copies of element C and every payload symbol (cyclic prefix stripped, a few samples of back-off into it), derotates by the offset and transforms each window with a memory-based 512-point FFT in block floating point; 512 bins per window on a valid/ready stream. A new pulse abandons the windows of an earlier one that have not begun to unload, so both reference windows of every pulse come out in every state. |
| `agc_loop` | measures the energy of the same samples over a power-of-two window on one multiplier, converts it to a level in 1/16 dB without a divider, and steers a 6-bit analog gain code toward a target: a proportional step (error times a shift-and-add reciprocal of the stage's dB per code) while the error is large, fixed steps and a hysteretic dead band while tracking, an immediate step down on clipping, blanking after every change, a host gain load, a hold input (volley_sync's det_o) with an optional timeout, and an RSSI referred to the block's input. |
| `chan_est` | takes fft_framer's stream, divides the host's reference spectrum of element C once at load (radix-2 non-restoring, reciprocal table and a copy of reference window 0 in one 512x64 macro), and per frame sends the channel estimate Ĥ = (X0 + X1) x R per bin as a window of its own kind in place of reference window 1, then the payload windows unchanged; signal, noise and SNR of the two copies in 1/16 dB by a leading-one log converter. |

Each block has its own top module, package with its configuration
struct, file lists, specification chapter, tests and flow settings, and
is usable alone. The specification is in `doc/` (reStructuredText, start
at `doc/index.rst`; the companions in `doc/fft_framer/`,
`doc/agc_loop/` and `doc/chan_est/`); the RTL, the reference models and
the tests are written from it.

## Layout

| path | contents |
| --- | --- |
| `doc/` | specification: volley_sync's chapters, `formal.rst` (proofs), `fft_framer/`, `agc_loop/`, `chan_est/` |
| `rtl/` | volley_sync, one module per file; `volley_sync.f` (synthesis), `volley_sync_sim.f` (simulation: adds `rtl/sim/`) |
| `rtl/fft_framer/`, `rtl/agc_loop/`, `rtl/chan_est/` | the companion blocks, with their own file lists |
| `rtl/sim/` | the project's behavioral models of the SRAM macros (simulation only) |
| `tests/model/`, `tests/common/` | volley_sync's C reference model (generator with mains transients, bit-true estimator, double-precision scorer), its checks, its DPI-C package |
| `tests/unit/`, `tests/top/` | volley_sync's unit benches and top-level bench (Verilator) |
| `tests/fft_framer/`, `tests/agc_loop/`, `tests/chan_est/` | each companion's model, benches, `tests.mk`, and (fft_framer, agc_loop) its proofs, cover modules and deliberate test bugs |
| `tests/formal/`, `tests/coverage/`, `tests/mutants/`, `tests/gl/` | volley_sync's proofs, the coverage, mutant and gate-level machinery of every block |
| `tests/cases/` | seed names and case lists written for these tests |
| `tests/tests.mk` | registry of volley_sync's benches and tests; `tests/known_issues.txt` the tests known to fail |
| `lint/` | lint waivers and Yosys elaboration checks, one set per block |
| `flow/` | OpenROAD flow settings and constraints: volley_sync in `flow/`, companions in `flow/<block>/`; `flow/pnr_summary.tcl` reads a finished layout's reports |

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
* `make coverage`: merges the line, branch and user coverage that the
  tests of `make test` write (the benches of a block registered for
  coverage are built once, instrumented, and serve both targets; run
  alone it runs those tests itself); fails under 90 % of lines or
  branches in any module of a registered block, or on any cover point of
  its test plan not hit. Registered today: volley_sync.
* `make formal`: the SymbiYosys proofs of volley_sync (`doc/formal.rst`),
  fft_framer (`doc/fft_framer/formal.rst`) and agc_loop
  (`doc/agc_loop/formal.rst`); an undecided proof fails.
* `make mutants`: the 30 deliberate test bugs of each registered block's
  table (volley_sync: `tests/mutants/mutants.tsv`), each applied to a
  copy of the tree and run against the test named for it.
* Each of these six targets ends with a line `time <target>: wall N s,
  CPU N s`, and `.ci/run` prints the table of all six. Verilator's C++
  goes through ccache where it is installed (`.ci/run` installs it), so a
  mutant's rebuild recompiles only what its fault changes.
* `make test-<name>`, `make formal-<proof>` run one.
* `make pnr` (volley_sync), `make pnr-<block>`: the stock OpenROAD flow
  into `build/pnr/` and `build/pnr-<block>/`, outside CI, ending with the
  summary of `flow/pnr_summary.tcl` (nets routed, router DRC, worst setup
  and hold slack at each corner, clock, a minimum and a maximum delay of
  its own on every data port, instances, utilization, die); the summary
  fails on any violation and on any report or figure it cannot read, and
  `make pnr-summary-<block>` prints it again. `make gl-<block>`
  (`make gl` for volley_sync) then checks that block's routed netlist:
  reset from X in Icarus and one top-level test on the netlist.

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

## Integration

Every block's `rst_n` is asserted asynchronously and released
synchronously to `clk` by the integrator's reset controller. Blocks wired
to one another are reset together, by the same `rst_n`: each block clears
its output flops as soon as `rst_n` falls, and its neighbour samples them
with no synchronizer (volley_sync's `det_o` into agc_loop's `hold_i`, its
`sym_start_o` and `cfo_o` into fft_framer), so a block reset alone can
lose, repeat or mix one value in its neighbour. chan_est's
`sym_start_i`, `cfo_i`, `cfo_valid_i` and `enable_i` are the nets of
fft_framer's inputs of the same names: its SNR correction needs each
frame's offset as the framer took it.

## Timing constraints

Each block's SDC (`flow/constraint.sdc`, `flow/<block>/constraint.sdc`)
has the one 80 MHz clock (T = 12.5 ns, uncertainty 0.25 ns) and, on
every data port, a maximum and a minimum delay of its own:

| port | maximum | minimum |
| --- | --- | --- |
| input from a flop on the same clock | 0.3 T = 3.75 ns | 0.1 ns, the fast corner's clock-to-q of sg13g2_dfrbp_1 (the skew between two blocks' trees is the clock uncertainty) |
| input of unknown source: asynchronous pins, quasi-static settings, `rst_n` | 0.3 T | 0 |
| output (every output of every block is a flop) | 0.7 T = 8.75 ns: at the pin within 3.75 ns | -0.1 ns, minus the receiving flop's hold time (at most 0.1 ns at either corner) |

On a block-to-block connection the source's share (0.3 T) and the
sink's (0.7 T) add up to the period, and every hold check at a port can
fail; the flow meets the inputs' small minimums with delay cells behind the
ports.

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
  accepted, `drops: 0`), `top_targets` (200 frames at 30 dB, thresh_i
  128, 300 LSB rms per component, the model's channel with 2 or 3 taps,
  offsets uniform in +-3.5 spacings: 200 within 8 samples, offset error
  at most 0.00059 spacings; targets 95 % and 0.02),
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
* `make formal`: 15 unbounded k-induction proofs: the front end at 16
  and 255 clocks per sample, synchronizer, multiplier, ring wrapper,
  CORDIC, scheduler, readout, detector, and the engine invariant (P and
  R equal the direct sums at every result, however long the block runs)
  in six tasks on a reduced configuration with 2-bit samples: the slide
  lemma of the window sums at both window lengths, and the harness's
  invariants (a shadow shift register of the last nine samples, the ring
  words at the lagged addresses, every register of the scheduler, the
  multiplier and the accumulators tied to it cycle by cycle) in four
  groups, each assuming the others one clock earlier; between 1 and 53 s
  each beside other builds. Planted faults (a lagged sample never
  masked, a subtraction without carry, a wrong leave condition) fail
  them. The earlier bounded check (40 clocks from reset, 205 s) is kept
  as `make formal-engine_bounded`, outside `make formal`.
* `make mutants` (8 minutes in CI's run): of the 30 faults on lines
  drawn once with shuf (15 in control logic, across the units; vs_corr
  drew none), 23 killed by their
  tests, 6 proved equivalent with eqy (a dead default, reset values that
  the first sample or the arm pulse rewrites before any read, a reset
  port read only by assertions), 1 waived with its reason in the table
  (a reset value of N_CAP that the arm pulse overwrites before the header
  is read), none survived. These are deliberate test bugs, applied only
  to copies of the tree.
* `make pnr`: the stock OpenROAD flow on this RTL, one 80 MHz clock, a
  minimum and a maximum delay on every data port (*Timing constraints*),
  slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners: die 1,000 x
  1,000 um, core 917,627 um2, 15,788 instances (1,450 flops, 2,271 hold
  delay cells, the macro), utilization 79.2 % with the macro and 55.2 %
  of the standard-cell area; every net routed, no router DRC or antenna
  violation, no slew or capacitance violation, worst setup slack
  +1.02 ns at the slow corner (thresh_i to the detector's threshold
  product, through the hold repair's delay cells on that quasi-static
  input) and +2.91 ns at the fast, worst hold slack +0.35 ns and
  +0.04 ns, no timing exception (clock minimum period 11.48 ns). 57
  minutes on 6 cores beside other builds. The first run with these
  constraints met timing (+0.44 ns setup, +0.10 ns hold) but left one
  macro output net at 0.076 pF against A_DOUT's limit of 0.064 pF, which
  the summary failed; `flow/config.mk` now repairs 20 % inside the
  capacitance limits (CAP_MARGIN).
* `make gl`: on that routed netlist (15,787 cells and the macro), reset from
  X in Icarus passed (every output known and at its reset value through
  reset, arm, a stream and a second reset), and top_e2e on the netlist
  flattened with the cells' Liberty functions passed (11 frames, every
  byte and event clock against the model), about 2 minutes with the
  builds. The reset check first failed on this netlist (the detector's state unknown from the stream's
  first result on): under Icarus' zero-delay cell models a flop on a
  shallow branch of the clock tree changed its Q before a flop on a
  deeper branch sampled it, a race of the simulation that the earlier
  layout's buffering happened to avoid. The check now runs on a copy of
  the PDK's cell models made in the build folder with a 10 ps clock-to-Q
  on every flop and latch (`tests/gl/gl.mk`); with it the same netlist
  passes, and so does the first run's.

### fft_framer

Built: front end, lookback ring, framer with loader, derotator, transform
engine (radix-2, one butterfly every two clocks on two multipliers, block
floating point, four 256x32 bank macros), output stage. A symbol-start
pulse abandons every window of an earlier pulse that has not begun to
unload (pending in the list, loading, full, transforming or done; a
window already unloading completes whole), with its own sticky flag and
saturating count (`abandon_o`, `abandon_cnt_o`, n windows a pulse). After
the abandon reference 0 is decided two clocks after the pulse in every
state, so both reference windows are kept for cp_len + b <= CP_LEN_MAX =
495 (b the back-off), and a larger cp_len + b stops elaboration: cp_len 0
to 487 at the default back-off of 8. A consumer that stalls on the window
that was unloading can still cost reference 1, as a drop; the
specification states when.

* Tests against the bit-true model and a clock-level control model (every
  output, flag and count compared in every clock at the top level): the
  model's own checks and NumPy cross-check (`ff_model_self`,
  `ff_model_numpy`), unit benches of the engine (with abandons in every
  buffer phase), derotator, front end, ring and framer (cp_len 0, 128,
  487, 495 without back-off, 5 with a back-off of 16), `ff_elab_cp_limit`
  (Verilator and slang elaborate at cp_len + b = 495 and stop at 496);
  top level: `ff_top_abandon` (and `_cp487`, `_cp495_bo0`: a pulse in 21
  states of the block, each 4 times, among them every buffer phase, both
  buffers busy and a stalled consumer; the new pulse's references always
  come out, after at most the one window that was unloading; abandoned
  windows counted exactly, 99 of 99), `ff_top_gaps` and
  `ff_top_gaps_cps255` (sample gaps of 17 to 255 clocks, fixed and
  random), `ff_top_timing` (boundary errors of every value from -8 to +8
  samples: QPSK decisions error-free; beyond the back-off: 0 errors up to
  +24 samples, 1 at +32, 24 at +48, of 1,533), `ff_top_wrap` (the payload
  index through 65535 to 0, reached by a jump in time, below),
  `ff_top_stream` (pulse to the first window's last bin in 5,703 clocks,
  budget 6,144), `ff_top_sustain` (a window every 4,662 clocks inside a
  backlog; 4,835 on average across lists that nothing abandons, target
  6,144 or better), `ff_top_stall` (stalled consumers cost whole windows,
  none partial), `ff_top_sqnr` (at least 61.70 dB at full scale and 52.75
  dB 30 dB backed off; targets 58 and 50), `ff_top_corners`,
  `ff_top_frames`, and `ff_top_vs` (volley_sync drives the framer on 16
  frames: 28,000 QPSK decisions without an error, no window abandoned).
* `make formal`: 7 unbounded k-induction proofs (`ff_engine`, `ff_out`,
  `ff_derot`, `ff_framer` at cp_len 128, 487, 495 without back-off and 0):
  one owner per bank port, one phase per buffer, the load and unload
  handshakes, the output hold rule, no partial window, the abandon rule
  and the window geometry, each also as an assertion in the RTL that runs
  in every simulation; 14 planted faults each fail their proof.
* Coverage and mutants are written (`tests/fft_framer/coverage/`, 63
  cover-point lines; `tests/fft_framer/mutants/mutants.tsv`, 30 rows
  drawn with shuf, 15 control) but not yet part of `make coverage` and
  `make mutants` (known issues).
* `flow/fft_framer/` holds its flow settings. No layout of this RTL has
  finished (known issues).

### agc_loop (release 1.0 features)

Built: front end, energy meter, level converter, hold unit, loop
controller. Release 1.0 sets the defaults for noise-like input
(dead_band 36, hyst 32, attack_step 2, clip_step 10, clip_max 8, from the
chi-square statistics of a 1,024-sample window: 5-sigma error 0.87 dB with
the converter's 0.17 dB), adds a proportional acquisition step beyond
+-3 dB (the error times 56/1024, the reciprocal of 1 dB per code at a
gain of 0.875, by shift and add; clamped to 40 codes; an upward step only
after two windows in a row below -3 dB, so that a quiet gap before a
frame that spares one of them costs at most two tracking decays: at the
defaults any gap shorter than about 1.4 windows from a loop settled at
the target, 0.7 windows from one settled 3.12 dB below it), a host gain
load (`load_i`, `load_gain_i`, clamped, `load_clamp_o`), a hold timeout
(`hold_max` accepted samples, 0 = none, `hold_tmo_o`) and an RSSI per
window (`rssi_o`, 14 bits, 1/16 dB, signed, exact over the legal
configurations: -5,055 .. 2,134; `rssi_valid_o`). `gain_o` now changes
in frame cycle 8.

* Tests against the bit-true, clock-true model and in a closed loop
  through the model of the analog stage and the ADC, each closed-loop test
  on noise and OFDM-like frames as well as on a tone: `agc_model_self`,
  `agc_model_noise` (window-energy spread of noise 0.0312, 1/sqrt(N)),
  unit benches (`agc_unit_front`, `_meter`, `_ctrl`, `_hold`, `_cfg`),
  `agc_top_bittrue` and `_alt` (clock for clock, loads and timeouts);
  `agc_loop_settle_noise`, `_ofdm`, `agc_loop_settle` (tone): steps of
  +-3 to +-40 dB settled within the bound, longest 4,802 samples for a
  40 dB fall on noise against 6,144 (6 windows); `agc_loop_steady_noise`,
  `_ofdm`, `agc_loop_steady`: no change over 10^6 samples each;
  `agc_loop_nocycle_a` to `_d` (noise, 201 levels) and
  `agc_loop_nocycle_tone`: no limit cycle; `agc_loop_hold` and
  `agc_joint_volley` (volley_sync's det_o on hold: 40 of 40 frames
  detected, worst 6 samples, 0.0006 spacings); `agc_loop_hold_timeout`
  (release exactly after 500 samples); `agc_loop_rssi`, `_rssi_tone`
  (1,076 and 1,231 windows, worst margin 0.008 and 0.017 dB);
  `agc_loop_rssi_floor` (db_per_code 64, rssi_offset 1023, all-zero
  input: rssi_o -3,071, -3,775, -4,479 at codes 32, 43, 54, then -5,055
  at gain_max, each window against its definition);
  `agc_loop_load`, `_load_clamp` (207 loads, enabled, manual, under hold);
  `agc_loop_impulses`; clip, fade, enable, reset and early strobes.
* `make formal`: the controller (the shipped configuration, a second
  one, and one at db_per_code 64 and rssi_offset 1023, where rssi_o
  reaches -5,055), blanking and the hold timeout at five `hold_max` values, by k-induction
  (`doc/agc_loop/formal.rst`).
* Coverage and mutants are written (`tests/agc_loop/coverage/`, 54 cover
  points; `tests/agc_loop/mutants/mutants.tsv`, 30 rows drawn with shuf,
  15 control) but not yet part of `make coverage` and `make mutants`
  (known issues). Measured on 16 of the block's tests, on the RTL before
  rssi_o had 14 bits (not run again on this one): every module at or
  above 97.1 % of branches and 100 % of lines, all 54 cover points hit;
  of the 30 mutants 27 killed, 1 proved equivalent by eqy, 1 waived (a
  reset value, unproved), 2 not finished.
* `make pnr-agc_loop` on this RTL (its summary), with the port delays of
  *Timing constraints* below: die 310 x 310 um, 3,830 instances, 51,317
  um2 of cells, utilization 71.9 %; every net routed (3,865), no router
  DRC or antenna violation, each of the 87 data ports with its own
  minimum and maximum delay, no timing exception; worst setup slack
  +0.94 ns at the slow corner (hold_i to the meter's clip count, through
  the delay cells that hold repair put on the input) and +2.75 ns at the
  fast, worst hold slack +0.81 ns and +0.17 ns (minimum period 11.56
  ns). 24 minutes with `NUM_CORES=4` beside other builds. No smaller die
  was tried.
* `make gl-agc_loop` on that routed netlist (3,830 cells): reset from X
  in Icarus passed (every output known), and `agc_top_bittrue` on the
  netlist flattened with the cells' Liberty functions passed; 138 s.

### chan_est

Built: input stage, load port with a radix-2 non-restoring divider (35
clocks a loaded bin, 5 for a zero entry; a full table in 17,920 clocks),
one RM_IHPSG13_1P_512x64_c2_bm_bist holding, per bin, the reciprocal
entry and the copy of reference window 0, estimator datapath, quality
unit with its log converter, output stage with sticky flags and
saturating counts (payload without estimate, single reference,
incomplete table, load during a frame, missing windows). It takes one
value a clock in every window kind, so the framer never waits on it; the
estimate's last bin leaves 8 clocks and the quality strobe 12 clocks after
reference window 1's last bin. An estimate reads the table's sweep state
as it stands after its opening clock, held to its last bin: a clear
taken later, in a two-copy or one-copy estimate, a replay or under a
stalled consumer, does not mask the rest of that estimate. The SNR
estimate subtracts from the noise sum the framer's rotator share for
the frame's own offset: the block takes the offset from the framer's
inputs (`sym_start_i`, `cfo_i`, `cfo_valid_i`, `enable_i`) as the framer
does, and subtracts 2^-27 h of the signal sum, with h = f (128 - f) of
the copies' step fraction or, within 352 cfo LSB of a whole spacing,
from an 88-entry table computed from the rotator's rounding (one
28 x 14 multiplier, once per estimate).

* Tests against the bit-true, clock-true model (every output compared in
  every clock): `ce_model_self`, `ce_model_truth` (the double-precision
  true channel against fft_framer's model), `ce_unit_div` (6,569
  divisions: powers of two, extremes, every sign combination, random),
  `ce_unit_log`, `ce_unit_ram` (word and half mapping through the macro's
  array), `ce_unit_out`, `ce_unit_est` (also the correction's capture
  clock and h up to 6,274), `ce_top_frames`, `_errors`,
  `_stall`, `_reset`, `_load`, `_rate` (122,880 values in 122,880
  clocks), `_random`, `_clear` (a clear 1 and about 200 clocks after a
  two-copy estimate's opening, during a one-copy estimate and a replay,
  while a consumer stall holds an estimate's last bins; a clear in the
  opening clock of each kind of estimate, with bin 0 loaded, and one
  before the opening; each estimate also against one computed from the
  table standing after its opening: 400 of 400 bins where the clear came
  later, none where it came in or before the opening clock; a design that
  reads the live sweep state for every bin fails it), `_offset` (the
  frame's offset taken at the pulse and at reference window 0's opening,
  pulses ignored, without an offset, inside a frame and in the opening
  clock, resets; offsets on both sides of the table's edge and of every
  kind of step fraction, each estimate's quality against one computed in
  the bench);
  `ce_joint_a`, `ce_joint_b` (volley_sync ->
  fft_framer -> chan_est, 50 frames at 30 dB with taps and offsets up to
  +-3.5 spacings: the first four payload symbols equalized by chan_est's
  estimate error-free in 50 of 50 frames, 80,000 decisions);
  `ce_acc_nmse` (Ĥ within -32.0 dB NMSE in every frame at 30 dB, worst
  -33.37 dB); `ce_acc_snr` (SNR estimate within +-1 dB from 10 to 40 dB in
  all 130 frames, 50 at 35 dB and 60 at 40 dB across the offset range,
  10 of them near whole spacings at 150 LSB rms; worst -0.72 dB, at
  40 dB); `ce_model_truth` also measures the framer's share of D on 272
  noise-free frames: after the correction within 1.33e-5 of the signal
  sum (limit 1.6e-5).
* Synthesis with timing (the flow's synthesis and floorplan with the
  port delays of *Timing constraints*, ideal clock, no layout): worst
  setup slack +2.58 ns at the slow corner, register to register
  (`u_est.co_im4_q`, an operand of the estimate's products); the
  correction's product to SN_c +3.50 ns, `cfo_i` through the table into
  `u_ofs` +4.80 ns; fast corner +3.34 ns; hold before repair -0.93 ns
  (slow) and -0.50 ns (fast, the macro's data inputs). 44,594 cells,
  about 540,900 um2 of standard cells and the 150,102 um2 macro.

The whole test command from a clean clone through `.ci/run` (empty HOME),
on 8 cores: lint and elab passed for all four blocks, `test: 102 passed,
0 failed` with no known issue failing, `coverage volley_sync: 10 modules
passed, 0 failed; cover points: 38 hit, 0 missed`, `formal: 31 proved, 0
failed` (volley_sync 15, agc_loop 9, fft_framer 7), `mutants volley_sync:
23 killed, 6 equivalent, 0 survived, 1 waived, 0 errors of 30`. Times
(wall / CPU, seconds): lint 9 / 8, test 994 / 7,340, elab 3 / 2,
coverage 1 / 1 (it merges the test runs' data), formal 57 / 289,
mutants 146 / 960; in all 1,210 s (20 min) of wall and 8,600 s of CPU.
The run before it, on the same RTL and tests, took 1,036 s of wall and
7,594 s of CPU.

## Known issues

`tests/known_issues.txt` lists no failing test today. Weaknesses, limits
and checks not run:

* The engine invariant is proved unbounded only on the reduced
  configuration (short_len 2, fine lag 3, window 4, depth 8) with 2-bit
  samples: the four invariant groups with 12-bit samples did not finish
  in 27 minutes, and all invariants as one task did not finish in 15.
  The 12-bit products are checked in simulation (`unit_engine` and the
  checker bound into every top-level test, against direct sums).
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
  on the netlist is two-state and untimed, and checks the pins only. The
  reset check runs the cells with no delay but a 10 ps clock-to-Q on
  flops and latches, so that the clock tree's buffers cannot race the
  data; it says nothing of real hold timing, which is STA's. The
  companions' reset check (`tests/gl/tb_gl_reset_pins.sv`) requires every
  output known through reset and after it, not each output's reset value,
  and does not look at the macro pins. The pnr summary reports fanout
  violations (the clock tree's leaf buffers exceed the platform's limit
  of 8) without failing on them.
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
* CI's budget: `.ci/run` must finish within 30 minutes on 8 cores and
  within an hour on 2. One simulation build per bench now serves `make
  test` and `make coverage`, the unmutated runs of `make mutants` reuse
  `make test`'s results, ccache shares the compiled C++ between benches
  and mutant copies, and benches whose build costs far more than their
  runs compile at -O1: on the tree before chan_est and agc_loop's release
  tests this cut the whole command from about 8,800 s of CPU to 6,040 s,
  with the same results. This tree's command took 7,594 s and 8,600 s
  of CPU in two runs (`.ci/run`, above), most of the rise from agc_loop's
  release tests (the 10^6-sample steady runs and the limit-cycle sweeps
  on noise and tone) and chan_est's benches. On 2 cores that needs at
  least 63 to 72 minutes: the hour on 2 cores is not met; the half hour
  on 8 cores is (17 and 20 minutes). No run pinned to 2 cores was made. Registering
  fft_framer's and agc_loop's coverage and mutants will add an estimated
  3,000 to 4,000 s more.
* fft_framer's release checks are incomplete: coverage (cover modules and
  63 cover-point lines written) has no completed measured run, and of its
  30 mutants 21 were killed, 2 are waived reset values whose eqy proofs
  did not decide in 20 minutes, and 7 (against `ff_unit_fft`) were not
  run; neither is registered in `make coverage` or `make mutants` yet. Its
  proofs state the payload window geometry step by step (one symbol period
  per advance), not in closed form, and the first window's phase only at
  cp_len 128 and 0; that one pulse abandons at most two windows is an RTL
  assertion, not a proof. `ff_top_wrap` reaches the payload index wrap by
  forcing the framer's index register for one clock (a real-time run to
  65,536 symbols is about 45 minutes of simulation); `busy_o` is not
  compared clock by clock. The boundary-error figures beyond the back-off
  in the specification's geometry section are estimates; `ff_top_timing`
  measures decision errors, not EVM, against them.
* fft_framer layout: `make pnr-fft_framer` has not completed. A run of the
  RTL before the abandon rule on a 1.2 x 1.2 mm die reached detailed
  routing (setup +3.31 ns after clock-tree synthesis, +2.48 ns after
  global routing, hold +0.20 ns) but still had 13,356 router violations in
  its second iteration after three hours on the shared machine and was
  stopped; the release RTL's layout and the smaller-die attempt were
  started and stopped for lack of time. `make gl-fft_framer` has not run.
* agc_loop's release checks are incomplete: coverage was measured on 16 of
  its tests only (line exclusions of elaboration-time code in agc_ctrl
  are by line number), 2 mutants (M15, M16) did not finish and M23 is
  waived without a proof; neither check is registered in CI yet. The settling bound for a
  40 dB fall (6,080 samples by the specification's search, 4,802
  measured) leaves 64 samples to the 6-window target, and the
  proportional landing rule 0.085 dB; both rest on a 5-sigma window
  error. Ringing and bursts of the mains move the gain like a short level
  step (only impulses are shown harmless, `agc_loop_impulses`). The RSSI
  target is checked against each window's true input power (the mean
  power of its ADC samples less the stage's true gain); against the level
  set at the input, the error is printed only: up to 1.2 dB on noise and
  2.8 dB on a tone at ADC levels of 2 to 10 dB, where the ADC's rounding
  of a few-LSB signal dominates. The settle tests use 5 seeds per step.
  When a step forces its first change at a later window, they check
  settled_o within 6 windows of that window's start, not within the
  settling-bound table's time for the step.
* chan_est: the standard-cell area (about 540,900 um2, eight registered
  multipliers for one value a clock and the correction's 28 x 14 one) is
  large; two clocks a reference bin would save about 70,000 um2, and the
  correction, used once per estimate, needs far less precision than its
  multiplier has (a shorter product or a serial one would save most of
  it). The SNR correction holds for the receive chain's element C (the
  signal in 400 of 512 bins) and fft_framer's default back-off (8; one
  of 64 moves the table's share by up to 8.4e-6 of the signal); it
  leaves in the estimate the ADC's own rounding (0.15 dB low at 41 dB
  and 150 LSB rms), clipping in the reference copies (none up to 400
  LSB rms in the model's frames; 2 of 32 frames at 480 to 500 LSB rms
  clip, which reads low), and narrow bands near other simple fractions
  of a spacing where the share departs from f (128 - f) (near half a
  spacing down to -1.26e-5 of the signal, `make test-ce_model_truth`:
  an estimate at 40 dB about 0.36 dB high). A host that loads only the active bins
  never sees `tbl_complete_o`, so every estimate is flagged incomplete.
  The missing-window count does not count windows lost after a frame's
  last payload or whole frames lost. The log converter's bench has no
  reset in operation, the divider's busy output is checked only in the
  clock after start, and everything runs at the default configuration.
  The divider's 34-bit remainder is one bit wider than needed and one
  branch of its remainder test cannot matter (an independent review's
  fault probes found both equivalent). No layout, coverage, proofs or
  mutants yet (they join at the block's release); the macro's enable
  pins come through one gate each, not straight from flops.
* chan_est, clears and the table: with a complete table, a clear taken
  in a one-copy estimate's opening clock masks every bin of that
  estimate and raises no flag (the incomplete bit follows
  `tbl_complete_o` before the clear, and the frame starts only at the end
  of that clock, so no ldframe); only the masks and `tbl_complete_o` show
  it. `ce_top_clear` takes the sweep pointer of its expected window from
  the model's loader, not from the bench, and its arithmetic from the
  model's functions; its control "clear before the opening" cannot be
  told from "every bin masked" at the ports. No case takes the clear in
  the clock that issues bin 511, or opens an estimate in the clock after
  a pass ends (read in the RTL, not run). A fault that held the sweep state
  for two-copy openings only passes `ce_top_clear` and fails
  `ce_top_errors`, `_stall` and `_reset` (run on a copy). The bench's
  `wait_ld_idle` returns when the last transfer is taken, before its
  entry is written (`ce_top_clear` waits for it; the older tests do not).
  The ce_top bench runs its per-clock step in one clock process that the
  scenarios wait on (called from each scenario, the simulator copied it
  into every call, 64 MB of C++ with the offset test); its largest C++
  file is now 7.6 MB, built at -O1 in about six minutes.
* chan_est's NMSE target: the ideal NMSE moves with the taps' gain over
  the active bins (-1.9 to +0.9 dB by the generator's tap rule, *Targets*),
  which the 2.1 dB margin list does not include; a frame at -1.9 dB
  leaves about 0.2 dB before the spread.
* fft_framer's bit-true block model takes s0 = 65,535 for a pulse before
  any sample since reset, where the RTL and the clock-level model take 0
  (*Interface*); payload windows from payload 2 on would be framed one
  sample apart. No test sends such a pulse.
* volley_sync's symbol period is fine_lag + cp_len, fft_framer's 512 +
  cp_len: they agree only at fine_lag = 512, which no configuration check
  enforces; volley_sync accepts cp_len up to 511, fft_framer up to 487 at
  its default back-off. No top-level test holds `arm_i` high through a
  reset (the unit bench of the synchronizer does), and none checks
  `clip_o` before the first arm.
* Port hold: the inputs of minimum delay 0 (asynchronous, quasi-static,
  `rst_n`) are met with delay cells (2,271 in volley_sync, 537 in
  agc_loop); in volley_sync they sit in the path from `thresh_i` to the
  threshold product, now the worst setup path (+1.02 ns). A minimum of 0
  is the assumption where the source is not known; an integrator who
  knows it can raise it.
* bpsk_demap and pre_gen, the last two companions of the receive chain,
  are not built.
* Repeated code (`duplicates`): the four SRAM behavioral models in
  `rtl/sim/` differ only in their widths; the companions' front ends,
  ring and RAM wrappers, output stages (ff_out, ce_out), PRNGs
  (`ffm_prng.c`, `cem_prng.c`, `vsm_prng.c`) power grids
  (`flow/*/pdn.tcl`) and the port-delay header of the constraints
  (`flow/constraint.sdc`, `flow/*/constraint.sdc`) repeat volley_sync's or each other's so that each
  block stands alone; the AGC, FFT and channel-estimator benches repeat
  driver, scoreboard and joint-bench code between their unit, top and
  joint benches, and the engine's proof harness repeats its window-sum
  blocks per sum. None of it is factored yet.
* Tool limits met here: Verilator samples `disable iff` only at clock
  edges, so a reset pulse between two edges can trip an assertion that
  started before it; `--x-initial unique` gives every element of an
  unpacked array the same random value, which is why the SRAM models
  draw their contents with `$urandom`.

Verification
============

The C reference model and the tests are written from this
specification by engineers other than the designers of the units.
Expected values come from the model or from an independent
implementation in a bench, never from the RTL.

Reference model
---------------

Two C models of the whole block, called over DPI-C, both from this
specification:

* the *block model*, bit-true and window by window: front-end pacing,
  ring and window geometry, the window list of every pulse, the
  derotation phase and rotator, the transform with its block floating
  point and the output order (sections *Bit-true arithmetic*,
  *Windows*, *Framing*); every window of a list is computed as soon as
  its last sample is in the ring;
* the *clock-level model* of the control, stepped once per clock with
  the block's inputs: pacing and ring writes, the framer's states and
  decisions with the abandon rule, the loader's reads and FIFO, the
  derotator's latency, the engine's buffer phases, pointers and unload
  FIFO, the output stage's skid register, flags and counts (sections
  *Framing*, *Schedule*, *Units and ports*). It names each value at
  the output by its window (pulse, kind, index) and bin; the value
  itself comes from the block model. Its engine part also runs alone
  for the engine's unit bench, and with the engine left out for the
  framer's.

Beside them a double-precision DFT scores SQNR, and an exact
double-precision rotator checks the rotator's error bound. Frames come
from a generator of the model's own (element C and random QPSK payload
with a cyclic prefix, offset, taps, AWGN, 12-bit quantization), seeded
by names as in volley-sync (seed = FNV-1a of the name, names listed in
``tests/cases/``).

Make targets and tests
----------------------

``make lint-fft_framer`` and ``make elab-fft_framer`` run for this
block as for volley_sync (the elaboration asserts five macro
instances: one RM_IHPSG13_1P_1024x64_c2_bm_bist, four
RM_IHPSG13_1P_256x32_c2_bm_bist, and no inferred memory).

Every top-level test compares the block with the clock-level model in
every clock: ``out_valid_o``, the window, bin, value and exponent of
every value, each flag and count, ``win_o`` and the engine's load port.

====================  ==================================================================
test                  checks
====================  ==================================================================
ff_model_self         model alone: its FFT against double precision on the SQNR inputs
                      (targets of *Bit-true arithmetic*), BFP bounds (no component
                      beyond 23172, normalized inputs within 2^13) on random,
                      full-scale, impulse, DC, single-bin and worst-case corner inputs,
                      rotator error bound, phase closed form against the incremental
                      form; the clock-level model against the latencies of *Framing*
                      and *Performance*: a pulse into the idle block (``win_o`` at
                      t + 3, first read at t + 5, the backlog out by 5,737, 10,399 and
                      15,061 clocks), into a load beside a transform (two windows
                      abandoned, reference 1 sent by t + 566), into an unload (it
                      completes, then the new reference 0)
ff_model_numpy        the model against NumPy: its double-precision DFT against
                      ``numpy.fft``, its BFP transform and derotation against an
                      independent vectorized form, and the window starts, offsets and
                      too-old flags of frames through the block model
ff_unit_front         strobes at 15, 16, 17 clocks, continuous strobes, random gaps,
                      index wrap, early_o, reset in operation
ff_unit_ring          random reads and writes against a bench model, both lanes, wrap,
                      random initial contents never observed unwritten; words and
                      lanes seen through the behavioral model's array
ff_unit_derot         random samples and phases, all quadrants, both rails, back to
                      back and with gaps: every output against the model, latency
                      exactly DEROT_LAT; abandons, single and in consecutive clocks:
                      nothing that entered in the abandon clock or the three before
                      it comes out
ff_unit_fft           the engine alone against the model: random, full-scale,
                      backed-off, tones at every bin, impulse, all-equal extremes,
                      inputs that force shift 2 at stages 0 and 1 (the only stages
                      where it can occur); forward and inverse;
                      loads with gaps, back-to-back windows, random stalls of
                      fout_ready_i; exponent and every bin exact; schedule assertions;
                      then abandons found in every buffer phase (loading, full,
                      transforming, done, unloading) with every consumer: every clock
                      against the engine part of the clock-level model
                      (``ld_ready_o``, ``fout_o``'s window and bin,
                      ``abandon_bufs_o``), abandoned windows never out, the others
                      exact
ff_unit_framer        framer with loader, ring and derotator, the engine played by the
                      bench (its contract: ``ld_ready`` high in the clock after an
                      abandon), every clock against the clock-level model: ``win_o``,
                      restart, drop, nocfo, abandon and abandon-of-a-load events, every
                      ring read, every sample and phase to the derotator, every
                      derotated value; pulses in every state and frame cycle (loads
                      stopped by a pulse), ref_windows_i 0 .. 3, sym_count_i 0, 1,
                      many, enable_i falling, nocfo, drops at the deadline (a
                      bench-driven ``ld_ready``), index wrap; reference 0 never lost
                      to the deadline; variants at cp_len 0 (no back-off), 487 and
                      495 without back-off (cp_len + b = 495: reference 0 sent at
                      D = 2032 when a sample is presented in the pulse clock,
                      ``ff_unit_framer_cp487``, ``ff_unit_framer_cp495_bo0``) and
                      cp_len 5 with cp_backoff 16 (b = 5)
ff_elab_cp_limit      the legal range: the block elaborates in Verilator (warnings
                      fatal) and slang at cp_len + b = 495 (cp_backoff 8, 0, 16) and
                      both stop with the framer's error one sample above
ff_top_frames         whole block against the model: seeded frames (pulse and cfo from
                      the model's truth), every value, bin, kind, index, exponent,
                      flags and counts exact
ff_top_stream         back-to-back symbols (cp_len = 0) and default cp_len, 16 clocks
                      per sample, 200 windows: no drop; window period and pulse-to-
                      last-bin latency printed against 6,144
ff_top_sustain        a new pulse whenever the model shows the previous list's last
                      window unloading (nothing to abandon, so a window always
                      waits): the sustained period and the largest gap inside a
                      backlog, printed against 6,144
ff_top_stall          random and long consumer stalls: only whole windows missing,
                      drop count equal to the model's, delivered windows exact
ff_top_sqnr           SQNR per window, full scale and 30 dB backed off (targets of
                      *Bit-true arithmetic*), printed
ff_top_corners        reset after power-up, early strobes, inverse, nocfo, enable_i low,
                      restarts, enable_i falling, clr_i with an event in its clock, a
                      pulse with the ring still short
ff_top_gaps           samples slower than one per 16 clocks: per frame a fixed gap of
                      17, 255 or one between, or gaps drawn per sample from 17 .. 255,
                      17 .. 20, 200 .. 255; some frames with early strobes; the pulse
                      in a random clock of its sample's gap; reset in operation; also
                      at clks_per_sample = 255 (``ff_top_gaps_cps255``: gaps of 255,
                      256, 255 .. 295)
ff_top_timing         boundary errors: the pulse placed from the frame's truth with a
                      forced error tau; every window against the model; the payload
                      bins, divided by the transmitted gain, the true channel and the
                      window's shift tau - b (section *Interface*), give error-free
                      QPSK decisions for every tau from -8 to +8; beyond (+9 .. +48,
                      -9 .. -136) the decision errors and EVM are printed
ff_top_wrap           the payload index wrap at 2^16 (cp_len = 0): with sym_count_i = 0
                      the payload numbers run 65,528 .. 65,535, 0 .. 8 (each window
                      against the model, which keeps the true distance of every sample
                      from B); with sym_count_i = 65,535 the list ends at 65,535.
                      Reaching 65,536 windows in real time takes about 5e8 clocks, an
                      hour of simulation: the bench jumps instead. At cp_len = 0,
                      65,408 windows are 511 x 2^16 samples, so after them every
                      sample index, ring address and window start is the same, and
                      with cfo a multiple of 512 so is every phase; only the payload
                      number has moved on. The bench moves the framer's payload
                      number (forced for one clock while the framer waits for a
                      real-time window) and both models' lists by 65,408 windows
                      together, then checks every window that follows
ff_top_abandon        the abandon rule: a pulse in each of 21 states of the block, each
                      reached 4 times from the model's state (idle; a window in the
                      loader; loading beside a transform; a buffer full while the
                      framer settles; full beside a transform; transforming while the
                      framer waits or is idle; done with its first unload read in the
                      pulse clock; done behind a stalled unload; unloading beside a
                      transform, a load, or alone; bin 511 taken in the abandon clock;
                      a stalled consumer with both buffers busy; waiting with the
                      engine empty; two pulses in consecutive clocks; loading or full
                      beside a transform with a sample presented in the pulse clock;
                      the last value of a load, the last clock of a transform, and bin
                      511 handed over with the next window done, each in the pulse
                      clock);
                      every clock against the model; the first window of every pulse
                      sent 3 clocks after it, reference 1 within 566 clocks with a
                      ready consumer, after the pulse at most the window that was
                      unloading before the new first window, windows sent minus
                      windows delivered equal to the abandon count, the model's cover
                      points of the rule all reached; then counts saturating, clr_i in
                      an abandon clock, reset in operation. Also at the largest
                      cp_len + b = 495 (``ff_top_abandon_cp487``,
                      ``ff_top_abandon_cp495_bo0``)
ff_top_vs             volley_sync driving the framer on seeded frames at 30 dB SNR:
                      payload subcarriers equalized by the true channel, the known
                      timing error tau and the back-off b (bin k times
                      exp(+j 2 pi k (b - tau) / 512)) give error-free QPSK decisions,
                      also at boundaries up to 8 samples late (tau <= b = 8, no
                      inter-symbol interference); no restart, drop or abandon; misses
                      printed
====================  ==================================================================

Boundary errors beyond the back-off, as measured by
``make test-ff_top_timing`` (one frame of three payload symbols each,
30 dB SNR, 1,533 decisions, default cp_len 128 and back-off 8):
error-free from tau = -120 to +24; EVM about -30 dB within the
back-off, -24 dB at tau = +9, -18 dB at +12, -15.5 dB at +16 and -13 dB
at +24; 1 decision error at +32 and 24 at +48; early, -27 dB at -120
(the window at the start of the prefix) and -15 dB at -128 (8 samples
of the previous symbol).

Every simulation test runs with assertions on, random initial state
and fixed seeds, and includes a reset in operation (ff_model_self and
ff_model_numpy run the model alone, ff_elab_cp_limit only elaborates).

Assertions in the RTL
---------------------

===============  =================================================================
module           property
===============  =================================================================
ff_front         accepted strobes at least clks_per_sample apart; an early strobe
                 is never accepted; index increments by one
ff_ring_ram      address in range; one access per clock; a write masks one lane
ff_loader        a write in cycle 1 of every accepted sample; no read in a write
                 clock; at most one read every two clocks; samples to the
                 derotator in order, 512 per window, first and last once; no
                 window taken in an abandon clock, the load stopped by it and the
                 answer of its read dropped
ff_framer        win_o only with ld_ready_i high and loader idle; never two loads
                 at once; a sent window is ready and present; state legal; the
                 pending window's start against s0 from its kind and index (back-off
                 included); the first window's phase equal to the closed form;
                 abandon_o only in the clock after a pulse, abandon_load_o as the
                 abandon rule counts it
ff_derot         ld_o follows rot_i by exactly DEROT_LAT clocks; an abandon flushes
                 the pipeline
ff_fft_*         no bank asked twice in a clock; reads only in even, writes only in
                 odd clocks of a stage; multipliers only in c3 and c4; a buffer in
                 one phase; normalized inputs within 2^13; no stored component
                 beyond 23172; 512 values per load; ld_ready_o falls after first;
                 one owner per bank port; an abandon empties every buffer not
                 unloading, stops the transform, starts no new work, and
                 abandon_bufs_o counts the buffers it empties
ff_out           valid/ready: data stable while valid and not ready; 512 values per
                 window, last on bin 511; counts saturate; at most two windows
                 abandoned a pulse, the abandon count grows by their number, its
                 flag with it
fft_framer       an abandon leaves a buffer free (ld_ready) and comes with a pulse
===============  =================================================================

Cover points
------------

Every bench of the block is built once with Verilator line, branch and
user coverage and the cover modules of ``tests/fft_framer/coverage/``,
bound into every instance of their unit, so the unit benches and the top
level feed the same points and the RTL carries none. Each unit and
top-level test writes its coverage data as it runs
(``build/<test>/<test>.dat``); ``make coverage`` merges the data of the
block's tests (after ``make test`` in the same invocation it takes that
run's data, else it runs them itself) and writes the report to
``build/coverage/fft_framer/``: lines and branches per module, every
cover point with the tests whose own data hit it, the exclusions with
their reasons. It fails unless every module has 90 % of its lines and
90 % of its branches covered and every cover point below is hit; a
failing test fails it too, unless it is a known issue. The last line is
``coverage fft_framer: N modules passed, N failed; cover points: N hit,
N missed``.

The only exclusions are the benches' and the cover modules' own lines
(``tests/fft_framer/coverage/exclusions.vlt``). ``ff_fft`` and
``fft_framer`` are instances only and have no line to cover; their cover
modules show that they ran. The lines of the assertion sections' own
reference logic (``chk_*``) are RTL lines and are measured.

Which tests hit each point is in the report; the full run of every test of
the block with these cover modules had not finished when this was written,
so no coverage figure of this block is stated here.

==============================================================================  =============================================
cover point                                                                     sampled in
==============================================================================  =============================================
strobe spacing: below, one below, at, one above and far above clks_per_sample   ff_front: covergroup ``cg_ff_front_strobe``
error case: early strobe discarded                                              ff_front: ``c_early_discarded``
accepted-sample index wrap at 2^16                                              ff_front: ``c_index_wrap``
pulse in every framer state (IDLE, WAIT, LOAD, SETTLE)                          ff_framer: covergroup ``cg_ff_pulse``
pulse with ref_windows_i 0, 1, 2 and 3                                          ff_framer: covergroup ``cg_ff_pulse``
pulse with sym_count_i 0, 1 and more                                            ff_framer: covergroup ``cg_ff_pulse``
error case: pulse with enable_i low, ignored                                    ff_framer: ``c_pulse_ignored``
error case: pulse without cfo_valid_i                                           ff_framer: ``c_pulse_without_offset``
pulses in consecutive clocks                                                    ff_framer: ``c_pulses_back_to_back``
pulse in the clock a sample is presented (w = 1)                                ff_framer: ``c_pulse_with_sample``
pulse during a load (the load abandoned)                                        ff_framer: ``c_pulse_stops_load``
error case: window dropped past the deadline (D > 2032)                         ff_framer: ``c_drop_past_deadline``
error case: window dropped as not present (ring short after reset)              ff_framer: ``c_drop_not_present``
error case: a reference window dropped                                          ff_framer: ``c_reference_dropped``
reference 0 sent at D = 2032 (cp_len + b = 495)                                 ff_framer: ``c_reference0_at_deadline``
list ended after payload sym_count_i                                            ff_framer: ``c_list_ends_by_count``
list ended by enable_i low at an advance                                        ff_framer: ``c_list_ends_by_enable``
payload index wrap at 2^16 in the framer                                        ff_framer: ``c_payload_index_wrap``
window starting on an even sample (256 reads)                                   ff_loader: ``c_window_even_start``
window starting on an odd sample (257 reads)                                    ff_loader: ``c_window_odd_start``
ring read held back by a sample write                                           ff_loader: ``c_read_behind_write``
ring filled (fill reaches 2048)                                                 ff_loader: ``c_ring_full``
ring address wrap                                                               ff_loader: ``c_ring_address_wrap``
abandon of a load with samples in the FIFO                                      ff_loader: ``c_abandon_active_load``
abandon with a ring read on the port (its answer dropped)                       ff_loader: ``c_abandon_read_on_port``
derotation table index in all four quadrants                                    ff_derot: covergroup ``cg_ff_derot_quadrant``
abandon flushing values in the derotator                                        ff_derot: ``c_abandon_flushes``
abandon of a buffer in LOAD                                                     ff_fft_ctrl: ``c_abandon_in_load``
abandon of a buffer in FULL                                                     ff_fft_ctrl: ``c_abandon_in_full``
abandon of a buffer in XFORM (transform stopped)                                ff_fft_ctrl: ``c_abandon_in_xform``
abandon of a buffer in DONE                                                     ff_fft_ctrl: ``c_abandon_in_done``
abandon with a buffer in UNLOAD (it completes)                                  ff_fft_ctrl: ``c_abandon_in_unload``
abandon with the engine empty                                                   ff_fft_ctrl: ``c_abandon_engine_empty``
abandon of two buffers (FULL, XFORM or DONE both)                               ff_fft_ctrl: ``c_abandon_two_buffers``
abandon with one buffer unloading and the other transforming                    ff_fft_ctrl: ``c_abandon_unload_and_xform``
abandon in the clock bin 511 is taken                                           ff_fft_ctrl: ``c_abandon_bin511_taken``
load of one buffer beside the transform of the other                            ff_fft_ctrl: ``c_load_beside_xform``
unload of one buffer beside the transform of the other                          ff_fft_ctrl: ``c_unload_beside_xform``
full buffer waiting for the butterfly unit                                      ff_fft_ctrl: ``c_xform_waits_for_unit``
transformed buffer waiting for the unload                                       ff_fft_ctrl: ``c_done_waits_for_unload``
unload stalled by the consumer, its FIFO full                                   ff_fft_ctrl: ``c_unload_stalled_fifo_full``
gap in a load                                                                   ff_fft_ctrl: ``c_load_gap``
inverse window loaded                                                           ff_fft_ctrl: ``c_inverse_window``
transform started                                                               ff_fft_ctrl: ``c_transform_starts``
block floating point: shift 2 at stage 0                                        ff_fft_ctrl: ``c_shift2_stage0``
block floating point: shift 2 at stage 1                                        ff_fft_ctrl: ``c_shift2_stage1``
block floating point: shift 1 at a later stage                                  ff_fft_ctrl: ``c_shift1_later_stage``
block floating point: shift 0 at a stage                                        ff_fft_ctrl: ``c_shift0_stage``
reference window out of the engine                                              ff_fft: ``c_reference_window_out``
payload window out of the engine                                                ff_fft: ``c_payload_window_out``
inverse window out of the engine                                                ff_fft: ``c_inverse_window_out``
output skid register in use                                                     ff_out: ``c_skid_used``
output held while the consumer stalls                                           ff_out: ``c_output_stalled``
clr_i in the clock of every event (overrun, restart, drop, nocfo, abandon)      ff_out: ``c_clr_with_*``
two windows abandoned by one pulse                                              ff_out: ``c_abandon_two``
a load and a buffer abandoned by one pulse                                      ff_out: ``c_abandon_load_and_buffer``
every count saturating at 255 (overrun, restart, drop, abandon)                 ff_out: ``c_*_count_saturated``
error case: rst_n in operation                                                  fft_framer: ``c_reset_in_operation``
window delivered at the ports                                                   fft_framer: ``c_window_delivered``
pulse while a window leaves the ports                                           fft_framer: ``c_pulse_while_delivering``
payload index wrap at the ports (payload 0 after 65,535)                        fft_framer: ``c_payload_index_wrap_out``
every sticky flag raised at the ports (overrun, restart, drop, nocfo, abandon)  fft_framer: ``c_flag_*``
==============================================================================  =============================================

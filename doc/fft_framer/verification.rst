Verification
============

The C reference model and the tests are written from this
specification by engineers other than the designers of the units.
Expected values come from the model or from an independent
implementation in a bench, never from the RTL.

Reference model
---------------

A bit-true C model of the whole block, called over DPI-C: front-end
pacing, ring and window geometry, the framing state machine (windows,
drops, restarts), the derotation phase and rotator, the transform with
its block floating point and the output order, all from section
*Bit-true arithmetic* and *Framing*. Beside it a double-precision DFT
scores SQNR, and an exact double-precision rotator checks the
rotator's error bound. Frames come from a generator of the model's own
(element C and random QPSK payload with a cyclic prefix, offset, taps,
AWGN, 12-bit quantization), seeded by names as in volley-sync (seed =
FNV-1a of the name, names listed in ``tests/cases/``).

Make targets and tests
----------------------

``make lint-fft_framer`` and ``make elab-fft_framer`` run for this
block as for volley_sync (the elaboration asserts five macro
instances: one RM_IHPSG13_1P_1024x64_c2_bm_bist, four
RM_IHPSG13_1P_256x32_c2_bm_bist, and no inferred memory).

=================  ==================================================================
test               checks
=================  ==================================================================
ff_model_self      model alone: its FFT against double precision on the SQNR inputs
                   (targets of *Bit-true arithmetic*), BFP bounds (no component
                   beyond 23172, normalized inputs within 2^13) on random,
                   full-scale, impulse, DC, single-bin and worst-case corner inputs,
                   rotator error bound, phase closed form against the incremental form
ff_model_numpy     the model against NumPy: its double-precision DFT against
                   ``numpy.fft``, its BFP transform and derotation against an
                   independent vectorized form, and the window starts, offsets and
                   too-old flags of frames through the block model
ff_unit_front      strobes at 15, 16, 17 clocks, continuous strobes, random gaps,
                   index wrap, early_o, reset in operation
ff_unit_ring       random reads and writes against a bench model, both lanes, wrap,
                   random initial contents never observed unwritten; words and
                   lanes seen through the behavioral model's array
ff_unit_derot      random samples and phases, all quadrants, both rails, back to
                   back and with gaps: every output against the model, latency
                   exactly DEROT_LAT
ff_unit_fft        the engine alone against the model: random, full-scale,
                   backed-off, tones at every bin, impulse, all-equal extremes,
                   inputs that force shift 2 at stages 0 and 1 (the only stages
                   where it can occur); forward and inverse;
                   loads with gaps, back-to-back windows, random stalls of
                   fout_ready_i; exponent and every bin exact; schedule assertions
ff_unit_framer     framer with loader, ring and derotator against the model's
                   framing: pulses in every state, restarts, ref_windows_i 0, 1, 2,
                   sym_count_i 0, 1, many, enable_i falling, nocfo, drops at the
                   deadline (a bench-driven ld_ready_i), index wrap; variants at
                   cp_len 0 (no back-off), 488 (reference 0 exactly at the
                   deadline, b = 8), 496 (reference 0 always dropped, b = 8) and
                   cp_len 5 with cp_backoff 16 (b = 5)
ff_top_frames      whole block against the model: seeded frames (pulse and cfo from
                   the model's truth), every value, bin, kind, index, exponent,
                   flags and counts exact
ff_top_stream      back-to-back symbols (cp_len = 0) and default cp_len, 16 clocks
                   per sample, 200 windows: no drop; window period and pulse-to-
                   last-bin latency printed against 6,144
ff_top_stall       random and long consumer stalls: only whole windows missing,
                   drop count equal to the model's, delivered windows exact
ff_top_sqnr        SQNR per window, full scale and 30 dB backed off (targets of
                   *Bit-true arithmetic*), printed
ff_top_vs          volley_sync driving the framer on seeded frames at 30 dB SNR:
                   payload subcarriers equalized by the true channel, the known
                   timing error tau and the back-off b (bin k times
                   exp(+j 2 pi k (b - tau) / 512)) give error-free QPSK decisions,
                   also at boundaries up to 8 samples late (tau <= b = 8, no
                   inter-symbol interference); misses printed
=================  ==================================================================

Every test runs with assertions on, random initial state and fixed
seeds, and includes a reset in operation.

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
                 derotator in order, 512 per window, first and last once
ff_framer        win_o only with ld_ready_i high and loader idle; never two loads
                 at once; a sent window is ready and present; state legal; the
                 pending window's start against s0 from its kind and index (back-off
                 included); the first window's phase equal to the closed form
ff_derot         ld_o follows rot_i by exactly DEROT_LAT clocks
ff_fft_*         no bank asked twice in a clock; reads only in even, writes only in
                 odd clocks of a stage; multipliers only in c3 and c4; a buffer in
                 one phase; normalized inputs within 2^13; no stored component
                 beyond 23172; 512 values per load; ld_ready_o falls after first
ff_out           valid/ready: data stable while valid and not ready; 512 values per
                 window, last on bin 511; counts saturate
===============  =================================================================

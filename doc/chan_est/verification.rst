Verification
============

The reference model and the tests are written from this specification
by engineers other than the designer of the units. Expected values come
from the model or from a reference in the bench, never from the RTL.
Every test runs with assertions on, random initial state and fixed
seeds (a seed is the 32-bit FNV-1a hash of a name listed in
``tests/cases/``), and includes a reset in operation; a test passes only
if it prints ``TEST PASSED``.

Reference model
---------------

C, in ``tests/chan_est/model/`` (prefix ``cem_``), called from the
benches over DPI-C (``tests/chan_est/common/cem_dpi_pkg.sv``).

==================  ==================================================================
part                what it computes
==================  ==================================================================
random numbers      xoshiro256** seeded through splitmix64, normal deviates by the
                    polar Box-Muller method: the only randomness of the benches
bit-true            the reciprocal of an entry by its closed form and, separately, by
arithmetic          the divider's own iteration (normalization, 14 non-restoring steps
                    a quotient, the final correction, the rounding by the signs); the
                    alignment, C_O, D, Ĥ with its shift and rounding; the log
                    converter with its tables computed from their definitions; h of
                    an offset, SN_c and the quality levels
block model         the whole block clock by clock, from *Schedule* and *Windows,
                    frames and errors*: input and output skid buffers, adv, stages S1
                    to S6, the RAM request register and the macro's two halves, the
                    sequencer's frame state, openings and replay, est_pass, the loader
                    with its sweep, grants, captures and divider time, the pending,
                    frame and estimate h, the quality sequence, events, flags and
                    counts, busy. It gives every output
                    port in every clock
double-precision    the channel chan_est estimates, from the frame's truth: the taps,
estimator           the true and the estimated offset, the true and the estimated
                    boundary and the framer's back-off phase (fft_framer, section
                    *Interface*, Phase of the bins). Analytic (a diagonal channel, the
                    residual offset as a phase at each window's middle) and numerical
                    (element C synthesized from its symbols, through the taps and the
                    offset, derotated exactly, a double-precision DFT); and SNR_bin
==================  ==================================================================

The frames come from volley_sync's generator with its *fixed
preamble*: with the option on, the short symbol and element C are drawn
from one named seed (``ce_preamble``), the same in every frame, and the
payload, taps and noise from the frame's own seed, so that the host
loads the reference once. The option is off by default; with it off
every stream of the generator is the same as before (240 streams of
every generator function hashed identically before and after the
option was added; ``make test-model_self``, ``test-model_numpy`` and
``test-top_e2e`` give identical logs). The generator also keeps the
frame's truth: element C's and each payload symbol's QPSK signs by bin,
and the taps.

The reference a bench loads is ``C_R,k = 8192 (±1 ± j)`` with the signs
of element C's symbol on bin k, and 0 on the unused bins; so
``Ĥ_k ≈ H_k Y_k / C_R,k`` in the units of *Targets*, and a payload bin
divided by Ĥ_k is ``8192 (±1 ± j)`` for a correct decision.

Benches
-------

====================  ===========================================================
bench                 what it holds
====================  ===========================================================
``tb_ce_div``         ce_div alone
``tb_ce_log``         ce_log alone
``tb_ce_ram``         ce_ram with the macro model; the bench's own image of both
                      halves of every word
``tb_ce_out``         ce_out against a reference of the skid buffer, adv, flags,
                      counts and busy in the bench
``tb_ce_est``         ce_est and ce_qual with ce_ram, wired as in the top level;
                      the bench plays the sequencer (S1's item and request, held
                      while adv is low) and the loader (squares, reads, writes)
``tb_ce_top``         chan_est against the block model in every clock; a stream
                      source with gaps and the hold rule, a consumer with random
                      ready and long stalls, a reference load driver, a monitor of
                      the output convention; scenarios by ``+test=``
``tb_ce_joint``       volley_sync, fft_framer and chan_est on one sample stream,
                      chan_est against the block model in every clock; the pulse
                      and offset from volley_sync or from the truth (``+pulse=``)
====================  ===========================================================

Tests
-----

Each test is run by ``make test-<name>`` (registered in
``tests/chan_est/tests.mk``). Run times are the simulation's wall time on one core of the machine
these were written on, builds excluded (the joint bench builds in about
two minutes, the ce_top bench in about six, the others in under a
minute).

==================  ==============================================================  ======
test                checks                                                          time
==================  ==============================================================  ======
ce_model_self       log tables against the values listed in *Bit-true arithmetic*,  4 s
                    their distance from rounding ties, the converter's error
                    (0.088 dB at worst over every cell edge, bound 0.090) and
                    monotonicity; the closed-form reciprocal against the
                    iteration on 417,573 operands (powers of two, extremes, every
                    sign combination, all pairs within ±64, random), quotient
                    range, rounding within 1/2, partial remainders in [-D, D),
                    relative error (worst -69.3 dB, bound -66.2); the Ĥ bound
                    (16383, bound 16389); the block model's latencies against
                    *Schedule* (sweep 512, LD_CLKS 35, LD_ZERO_CLKS 5, 17,920 for
                    a table, clear 513, PIPE_LAT 8, quality 12); every entry of HW
                    against c(m) by its definition (88 of 88 equal, the nearest
                    1.5e-4 of a unit from a tie), c(-m) = c(m), the common phase
                    below m = 32; h of offsets by hand (both sides of 352, ±2^15,
                    the 20-bit ends, cfo_valid low) and for every offset within
                    ±400 of each whole spacing; SN_c by hand; the pending, frame
                    and estimate h clock by clock
ce_model_truth      the double-precision estimator against fft_framer's bit-true    9 s
                    model: 24 noise-free frames, boundaries -8 .. +8, offsets over
                    ±3.5 spacings, estimates off by up to 80 LSB: 48 reference
                    windows within -44 dB (analytic) and -46 dB (numerical) of the
                    framer's bins. The framer's share of D: 240 noise-free frames,
                    offsets over ±3.5 spacings (32 of them within 0.01 spacings of
                    a multiple of 1/4 spacing), 150 to 400 LSB rms, 1 to 4 taps;
                    16 frames 40 to 60 cfo LSB from a whole spacing at 150 LSB rms
                    with four taps (each also against c(m) of the table's
                    definition plus the ADC's rounding), 16 frames 8 to 40 cfo LSB
                    from half a spacing: h and SN_c against the rule, 2 SX / SN and
                    the residue after the correction printed; fails if a frame
                    clips or a residue lies outside ±1.6e-5 of SX; 32 frames at 480
                    to 500 LSB rms print how many clip and their floor
ce_unit_div         6,569 divisions: done exactly 30 clocks after start, q_i, q_q,  0.2 s
                    f exact; powers of two and neighbours, N = 1 .. 2^31, every
                    sign combination, random; back to back and with gaps; 20
                    resets that cut a division (no done from it)
ce_unit_log         291,020 conversions two clocks after their request: every x     0.3 s
                    below 2^17, powers of two and neighbours to 2^42, random of
                    every length, zero
ce_unit_ram         45,855 reads and 46,148 writes, adv low in 20 % of the clocks;   0.2 s
                    the word and half mapping through the macro model's array;
                    reset
ce_unit_out         161,616 clocks: head, skid entry and adv; ready 100, 0 and      0.4 s
                    random, stalls to 400 clocks; flags, counts saturating, clr_i
                    in event clocks; busy; resets
ce_unit_est         71,755 items of every operation, random adv and long stalls:    0.4 s
                    every S6 value exact in every clock, 46 quality results at
                    Q_LAT (9 changed by the correction, 4 of them with h above
                    4096, 2 with SN_c clamped at 0), 3,380 loader squares and
                    their grants; frame_h_i changed around the estimate h's
                    capture clock (a capture one clock early or late would change
                    8 and 9 results); the package's HW against the model's; loader
                    reads and table writes in free slots; unswept bins; reset
ce_top_frames       two seeds: four tables (one of each kind), three frames after   1.0 s
                    each with random gaps and a consumer ready 90 %; equal copies
                    (SN = 0), zero windows, an exponent gap of 18, estimates near
                    their bound (16,000 or more)
ce_top_errors       every case of *Windows, frames and errors*, in sequence (see    1.2 s
                    below), 300 windows to saturate the counts
ce_top_stall        consumer stalls to 3,000 clocks in frames, replays and loads    0.4 s
ce_top_reset        12 resets in windows, replays, loads and the sweep               1.2 s
ce_top_load         the load-time figures; zero entries, extremes, loads            0.3 s
                    contending with reference windows
ce_top_rate         240 windows back to back at one value a clock, the framer's     2.2 s
                    pace of one window per 4,662 clocks, a replay; latencies
ce_top_random       three seeds of random tables, settings, frames, gaps, stalls    0.8 s
                    and resets
ce_top_clear        two seeds, eleven estimates each: a clear 1 and 200 clocks      1.2 s
                    after a two-copy estimate's opening (the second with gaps in
                    the stream), during a one-copy estimate and a replay, after
                    reference 1's last bin while a consumer stall holds bins 510
                    and 511; a clear in the opening clock of a two-copy, a
                    one-copy estimate and a replay, bin 0 loaded (every bin
                    masked, bin 0 included), and one before the opening; the next
                    estimate from the cleared table; a frame
                    after a reset that cut an estimate with a clear. Each estimate
                    window and quality strobe also against one computed from the
                    table standing after the opening clock: 400 unmasked bins and
                    q_bins_o 400 where the clear came later, none otherwise
ce_top_offset       two seeds, 136 two-copy estimates whose copy 1 is copy 0 plus   1.5 s
                    a perturbation of 0.5e-5 to 6e-5 of SX, so that the correction
                    shows in the quality: step fractions 0, 1, 63 .. 65, 127 and
                    random, negative and extreme offsets, offsets on both sides of
                    352 from a whole spacing; cfo_valid_i low; a pulse with
                    enable_i low; pulses inside reference 0, inside reference 1,
                    in the clocks before, at and after reference 0's opening and
                    during the quality sequence; two pulses before a frame; no
                    pulse since reset; a reset between pulse and frame; stalls; a
                    lost reference 1. Each estimate's quality also against one
                    computed in the bench from the h it drove and the copies it
                    sent (128 of 136 tell that h from the one a misreading gives)
ce_joint_a          volley_sync -> fft_framer -> chan_est, 26 frames (25 scored,    26 s
                    one cut by a reset in element C), 30 dB, offsets over ±3.5
                    spacings (±3.49 at the edges), 1 to 4 taps, consumer ready
ce_joint_b          the same, 26 frames (25 scored), consumer ready 90 %            29 s
ce_acc_nmse         20 frames at 30 dB, pulse and offset from the truth, offsets    20 s
                    to ±3.5 spacings with four taps
ce_acc_snr          130 frames: four at each of 10, 15, ... 30 dB, 50 at 35 dB and  100 s
                    60 at 40 dB (34 each with offset and taps drawn from the
                    name, 16 each with offsets whose copies lie 2 to 11 of 128
                    step fractions apart, where the rotator's share is under
                    1e-5 of SX, and at 40 dB 10 within 40 to 60 cfo LSB of a
                    whole spacing at 150 LSB rms with four taps), 150 to 400 LSB
                    rms; pulse and offset from the truth; fails if no frame took
                    h from the table
==================  ==============================================================  ======

In every ``ce_top_*`` and ``ce_joint``/``ce_acc`` test each output
port of chan_est is compared with the block model in every clock:
the stream (valid in every clock, every field while valid), in_ready_o,
ld_ready_o, ld_busy_o, tbl_complete_o, tbl_count_o, the five flags and
counts, the quality outputs and busy_o. In the joint benches the model's
input is the framer's output as it arrives, so the framer's own
correctness is not what is checked there (fft_framer's tests do that).

Targets
-------

=========================================  ==================  ==================  =================================
figure                                     target              test                measured
=========================================  ==================  ==================  =================================
values a clock, consumer ready             1, never held back  ce_top_rate         122,880 values in 122,880 clocks,
                                                                                   held back 0 clocks
framer held back by a replay               512 clocks          ce_top_rate         512 in a row
framer's drops and abandons, joint test    none                ce_joint_a, _b      none (50 frames)
estimate's last bin after reference 1's    8 clocks            ce_top_rate         8 in all 70
last
quality strobe after reference 1's last    12 clocks           ce_top_rate         12 in all 70
full table, 512 non-zero entries           17,920 clocks       ce_top_load         17,920
clear; sweep after reset                   513; 512 clocks     ce_top_load         513; 512
NMSE at 30 dB, every frame                 <= -32.0 dB         ce_acc_nmse,        worst -33.37 dB, mean -34.0 to
                                                               ce_joint_a, _b      -34.1 dB (70 frames)
SNR estimate, 10 to 40 dB, every frame     within ±1 dB        ce_acc_snr          130 of 130; worst -0.72 dB (40 dB,
                                                                                   150 LSB rms, near a whole spacing);
                                                                                   35 dB: mean -0.04, worst -0.46;
                                                                                   40 dB: mean -0.05, worst -0.72
QPSK decisions, first four payload         error-free in       ce_joint_a, _b      50 of 50 frames, 80,000
symbols, every active bin                  95 % of frames                          decisions without an error
=========================================  ==================  ==================  =================================

The joint tests also measure the SNR estimate at 30 dB (worst 0.58 dB)
and print per frame the timing error, the offset error, the NMSE, the
SNR estimate and its truth and the EVM; misses are printed by name.

Error cases
-----------

``ce_top_errors`` runs each case of section *Windows, frames and
errors*, the flags and counts compared with the model in every clock,
and fails if any event, the replay, or a clr_i in an event's clock was
never seen:

==============================================  =====================================
case                                            how
==============================================  =====================================
payload before any estimate                     payload windows right after reset
estimate from an incomplete table               half a table loaded, then a frame
single reference, configured                    ref_windows_i = 1
no references                                   ref_windows_i = 0
reference 0 lost (EST1, missing)                a frame without reference 0
reference 1 lost (replay, missing n)            frames without reference 1, first
                                                payload 1 and 3
reference 0 replaced                            two references 0 in a row
payloads missing inside a frame                 payload indices 1, 4, 5
a new frame without references                  the payload index steps back
payload index across 65,535 to 0                indices 65,534, 65,535, 0
value loads and a clear during a frame          transfers while reference 0 waits,
                                                a clear during an estimate pass (the
                                                estimate keeps its table), a clear
                                                and at once a frame whose estimate
                                                opens during its sweep (bins not yet
                                                swept read as unloaded)
clr_i, and clr_i in the clock of an event       nine times
counts saturating at 255                        300 payload windows
==============================================  =====================================

A value with bin != 0 outside a window (the rest of a window cut by a
reset) is run by ``ce_top_reset``, which keeps the stream going through
every reset.

Cover points
------------

The block model counts these events; each top-level test prints all
counts and fails if a cover point it is listed for stayed at zero.

========================================  ================================
cover point                               required in
========================================  ================================
two-copy estimate                         ce_top_frames, ce_top_rate, _clear
adv low; in_ready_o low                   ce_top_frames, ce_top_stall;
                                          adv low also ce_top_clear
SX <= 0; SN_c = 0                         ce_top_frames
alignment shift of 16 or more             ce_top_frames
estimate component of 16,000 or more      ce_top_frames
replay                                    ce_top_errors, _stall, _rate, _clear
estimate from reference 1 alone           ce_top_errors, ce_top_clear
reference 0 replaced                      ce_top_errors
clr_i with an event; event on a           ce_top_errors
saturated count
payload starts a frame without            ce_top_errors
references; payloads missing in a frame;
payload index wraps
estimate from an incomplete table         ce_top_errors
estimate bin not yet swept                ce_top_errors, _reset, _clear
clear during a frame                      ce_top_errors, ce_top_clear
loader write waits for the pass           ce_top_errors, _load, _clear
value outside a window dropped            ce_top_reset
zero entry; bin loaded again; fmin        ce_top_load
lowered
loader read waits for the stream;         ce_top_load
squares wait for a two-copy estimate
a pulse taken; a pulse with enable_i      ce_top_offset
low; with cfo_valid_i low; a pulse
between a reference window 0's opening
and its quality; a correction that
changes the converter's result
========================================  ================================

Not covered, and known limits
-----------------------------

* No line, branch or user coverage of the RTL has been measured for
  this block, and no formal proof or mutant run exists for it; the cover
  points above are counted in the model, not in the RTL.
* The unit benches of ce_div and ce_log check results and latency
  only; ce_div's busy_o is checked high only in the clock after start.
  ce_in, ce_seq and ce_load have no unit bench: they are checked
  through the whole block against the model.
* The joint tests run 50 frames at 30 dB with one seed each; frames
  missed by volley_sync would count against the 95 %, none was missed.
  The accuracy figures are over 70 frames (NMSE) and 130 frames (SNR);
  from 10 to 30 dB the SNR estimate's spread at one level is seen on
  four frames only.
* The SNR estimate's correction takes the signal to fill element C's
  400 of 512 bins; for a reference spectrum on n other bins the
  framer's share is n/400 of the one subtracted. It corrects only the
  framer's rotator: a residual offset error between the copies adds its
  own floor (about 48 dB below the signal at 0.0006 spacings), and a
  source without the framer's rotator (synthetic copies) wants
  ``sym_start_i`` low.
* All tests use the default configuration; the framer's cp_len and
  back-off are its defaults (128, 8) in the joint tests.

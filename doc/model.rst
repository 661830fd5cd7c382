Reference model
===============

The reference model is C (``tests/model/``), written from this
specification and called by the SystemVerilog testbenches over DPI-C.
It has three parts: a frame and channel generator, a bit-true
estimator that the RTL matches exactly, and a double-precision
Schmidl-Cox scorer that measures accuracy against the truth.

Random numbers
--------------

The model's only source of randomness is xoshiro256** (Blackman and
Vigna), implemented in the model and seeded through splitmix64 from a
64-bit seed. Normal deviates come from the polar Box-Muller method.
Tests name their seeds: the seed of a name is its 32-bit FNV-1a hash
(``vsm_seed``), and the names live in ``tests/cases/``.

Generator
---------

.. code-block:: text

   | lead-in noise | S x4 (4 x 64) | C x3 (3 x 512) | payload x n (128 + 512) | tail |

* Short symbol: 64-point inverse DFT of random QPSK on subcarriers
  +-1 .. +-12 (band-limited, no DC), four copies.
* Element C: 512-point inverse DFT of random QPSK on subcarriers
  +-1 .. +-200, three copies (the first is the guard).
* Payload symbols: 512-point inverse DFT of random QPSK on the same
  subcarriers, with a cyclic prefix of cp_len = 128 samples.
* All parts are scaled to the same mean power; ``rms`` sets the rms of
  each of I and Q at the ADC in LSB.
* Lead-in and tail: receiver noise only.
* Channel: up to four taps at delays 0 .. 7 samples, the first the
  strongest, with random complex gains normalized to unit power; then
  the carrier offset exp(j 2 pi f k), f = cfo_spacings / 512 cycles per
  sample; then complex white Gaussian noise at the stated SNR (signal
  power over noise power, both complex); then rounding to the nearest
  integer and clipping to [-2048, 2047].
* Truth: the boundary B = lead_in + 1792 (the first sample after
  element C on the first path) and the offset in spacings.

Fixed choices of the generator: ``rms`` is the signal's rms per
component after the unit-power channel, before the noise; tap 0 has
delay 0 and amplitude 1, tap k >= 1 a distinct random delay in 1 .. 7
and amplitude 0.5^k, all with random phases and normalized to unit
power; the offset phase is referenced to stream index 0; rounding is
floor(v + 0.5), then clipping; QPSK symbols are (+-1 +- j)/sqrt(2) and
each part is scaled by 1/sqrt(number of subcarriers); random draws are
made in the order short symbol, element C, payload, taps, noise. Noise,
tone and short-only streams report the boundary -1.

Fixed preamble. For the channel estimator, whose reference spectrum a
host loads once, ``vsm_gen_fixed_preamble`` draws the short symbol and
element C from one named seed, the same for every frame, and everything
else (payload, taps, noise) from the frame's seed. It is off by default;
with it off every stream is the same as before the option existed.
Accessors give a frame's element C and payload signs per bin and its
taps, for the benches' true channel.

Mains switching transients
--------------------------

A switching supply on the mains disturbs the line once or twice per
mains cycle. The generator makes three classes of such transients, on
a noise floor of complex power ``sigma^2`` (rms ``sigma / sqrt(2)`` per
component); a level is the peak power over ``sigma^2``, in dB, drawn
uniformly in its range:

=========  ======================================================  ==========
class      waveform (k = 0 .. len-1 from the transient's start)    level
=========  ======================================================  ==========
impulse    ``A e^(j phi)``, one random phase for the whole         20 .. 50 dB
           spike; len uniform in 1 .. 8
ringing    ``A e^(-k / tau) e^(j (2 pi f k + phi))``; tau          10 .. 40 dB
           log-uniform in 4 .. 256 samples, f uniform in
           -0.4 .. 0.4 cycles per sample; len = ceil(tau *
           ln(A / sigma)), where the envelope meets the noise
burst      complex Gaussian noise of power ``A^2``; len            10 .. 40 dB
           log-uniform in 16 .. 1000
=========  ======================================================  ==========

A is ``sigma * 10^(level / 20)``. A transient is added to the noise
before the 12-bit rounding and clipping, like the frame. Transients
come in trains, one class per train, each transient with its own
parameters, spaced by TRAIN_PERIOD = 2048 samples plus a jitter
uniform in -8 .. 8: the mains half cycle (50,000 samples at 5 MS/s
and 50 Hz) compressed so that a test sees thousands of transients.
A reaction to one transient that reaches the fine stage lasts until
p + 1799 and so can run into the next transient of the train; a test
counts, per class, the transients that began while the detector was
searching.

A *frame after a transient* is a frame of the generator above with one
transient of a given class whose last sample lies ``gap`` samples
before the frame's first short-section sample; the lead-in is
lengthened when the transient does not fit.

Random draws of a transient are made in the order class parameters
(level, then length or tau, then f), phase, waveform noise; the
frame's own draws follow those of its transient.

Fixed choices of the transient generator: a train starts its first
transient at index lead_in, draws its count - 1 jitters before any
transient, so that every class of one seed and count (and class 3)
gives the same length, and ends TRAIN_PERIOD + 2048 samples after the
start of its last transient; the receiver noise of the whole stream is
drawn last. A burst has no phase draw. Integer draws are ``1 + r mod 8``
(impulse length) and ``r mod 17 - 8`` (jitter) of one 64-bit output r;
a log-uniform value is ``lo * (hi / lo)^u`` and the burst length is
rounded to the nearest integer. After a transient, "gap samples before"
means the transient's last sample has index s - gap, s the first
short-section sample; the lead-in grows to gap + len - 1 if needed, so
that the transient starts at index 0 or later.

Bit-true estimator
------------------

It streams one accepted sample at a time, exactly as sections *Sample
frame and slot table*, *Bit-true arithmetic*, *Detection* and
*Readout* define it, with no notion of clocks: a decision on result(n)
is made when sample n is pushed and takes effect from n+3 as the
specification says. It keeps:

* the sliding P and R (the recursive update of the slot table, in
  35-bit wrap-around arithmetic) and, separately, the direct sums over
  the window; it checks that they agree at every sample;
* the threshold product, the compare, the CORDIC in both modes and the
  state machine;
* its own copy of the ring, and from it the header and sample bytes.

For every index it records which events the RTL must show and in
which frame cycle of that sample (section *Interface*, timing
reference). A result is *read* in SEARCH, MAXSEARCH and FINE up to E,
except results n+1 and n+2 after a restarting decision (FINE results
before ws are read and ignored; the RTL does not vector them, which
changes no decision); the model computes its fields for every frame
that ran. Arm clears the history.
The model cannot express frames cancelled in flight by an arm pulse:
it has no clocks, so a bench arms it between two samples.

DPI-C interface
---------------

Declared in ``tests/common/vsm_dpi_pkg.sv`` and ``tests/model/vsm.h``.

======================================  ====================================================
function                                meaning
======================================  ====================================================
vsm_seed(name)                          32-bit seed of a readable name
vsm_gen_frame(seed, snr_db, cfo,        generate a frame stream; returns its length
rms, lead_in, n_payload, n_taps)
vsm_gen_noise(seed, rms, n)             noise-only stream of n samples
vsm_gen_tone(cfo, rms, n)               a pure complex tone (never ends a MAXSEARCH)
vsm_gen_short_only(seed, snr_db, cfo,   the short section alone between noise: the
rms, lead_in, tail)                     coarse stage fires, the fine check fails
vsm_gen_transients(seed, cls, count,    noise with a train of count transients of class
rms, lead_in)                           cls (0 impulse, 1 ringing, 2 burst, 3 none: the
                                        same length of plain noise); rms per component
                                        of the noise; returns the length
vsm_gen_frame_after(seed, snr_db, cfo,  a frame after one transient of class cls, its
rms, lead_in, n_payload, n_taps, cls,   last sample gap samples before the short
gap)                                    section; returns the length
vsm_gen_transient_info(k, start, len,   the truth of transient k of the stream: start
level_db, tau, freq)                    index, length, level, tau and f (0 where the
                                        class has none); returns its class, -1 if none
vsm_gen_sample(k)                       sample k of the stream, {Q, I} in bits 23..0
vsm_gen_boundary(), vsm_gen_cfo()       the truth
vsm_est_reset()                         power-on state (IDLE)
vsm_est_arm(thresh)                     arm pulse with thresh_i
vsm_est_overrun()                       an early strobe since the last accepted sample
vsm_est_push(i, q)                      accept a sample; returns its index
vsm_est_events(idx)                     event mask of sample idx (below)
vsm_est_sums(idx, p_re, p_im, r)        direct sums of sample idx; returns 1 if it ran
vsm_est_result(idx, mag, ang, thr,      the result the detector read for idx; returns
rsc, cmp)                               1 if it was read
vsm_est_state()                         detector state, encoded as vs_state_e
vsm_est_cfo(), vsm_est_boundary(),      the estimate and its indices
vsm_est_peak(), vsm_est_last()
vsm_est_nbytes(), vsm_est_byte(k)       readout stream length (0 until frozen) and bytes
vsm_cordic_vec(x, y, mag, yres, ang)    one vectoring
vsm_cordic_rot(x, y, a, xo, yo, zres)   one rotation
vsm_thk(thresh)                         thK of a threshold
vsm_score(thresh, b_est, cfo_est)       double-precision scorer on the current stream;
                                        returns 1 if it detected a frame
======================================  ====================================================

Event mask of a sample (``VSM_EV_*``):

====  ==========  ==================================================
bit   name        meaning, frame cycle of this sample
====  ==========  ==================================================
0     DET_RISE    det_o rises in cycle 36
1     DET_FALL    det_o falls in cycle 36
2     CFO         cfo_valid_o rises in cycle 70 (sample E)
3     FREEZE      frozen_o rises in cycle 5 (sample F)
4     SYM         sym_start_o pulses in cycle 1
5     TIMEOUT     a search time-out was counted on this result
6     REJECT      a fine rejection was counted on this result
7     RAN         the frame ran (written and correlated)
8     RESTART     the sums restarted at this sample
9     CLIP        the sample is full scale
10    EDGE        an edge rejection was counted on this result (sample
                  E; DET_FALL is set with it, REJECT is not)
====  ==========  ==================================================

Double-precision scorer
-----------------------

Over the same generated samples, in double precision: the coarse
metric ``2|P|/R`` with L = W = 64 and R over the 128 samples that P
spans, against thresh_i/256, the maximum search with the same
max_search, the fine sum with L = 512, W = 1024 over the same
candidate window (a maximum on its edge is no detection), timing
B = argmax + 1, and the offset
cfo = (8 thc + wrap(thf - 8 thc)) with thc, thf from atan2. It scores
what the algorithm can do in exact arithmetic; the bit-true result is
scored against the same truth, and the difference is what the fixed
point costs.

Checks of the model itself
--------------------------

* sliding against direct sums over long random runs with restarts;
* the CORDIC against atan2 and hypot within the bounds of section
  *Bit-true arithmetic*;
* the correlation of a generated frame against NumPy, which computes
  the lagged products and window sums directly (``make test``).

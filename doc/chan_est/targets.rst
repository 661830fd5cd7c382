Targets
=======

The figures below are the specification's; the tests of section
*Verification* measure them, each by the make target named there. None
is rewritten from a result.

Throughput and latency
----------------------

=============================================  =============================  ==================
figure                                         target                         why
=============================================  =============================  ==================
sustained input rate                           one value per clock in every   section *Schedule*
                                               window kind, indefinitely
                                               (the framer: one window per
                                               4,662 clocks)
framer held back, consumer always ready        never, except 512 clocks of    section *Errors*
                                               replay in a frame that lost
                                               reference window 1
estimate's last bin after reference 1's last   8 clocks                       PIPE_LAT
quality strobe after reference 1's last        12 clocks                      6 + Q_LAT
full table, 512 non-zero entries               17,920 clocks after the sweep  LD_CLKS = 35
=============================================  =============================  ==================

Accuracy of the estimate
------------------------

The true channel of bin k, in the estimate's units, is
H_k = Y_k / C_R,k with Y_k the framer's noise-free bin of the element C
copy (taps, offset and timing, and the framer's back-off phase of its
section *Interface* included; the same factor is in both copies). With
X_c,k = Y_k + N_c,k (c = 0, 1, independent noise of power sigma^2 per
bin) the two-copy estimate is

.. code-block:: text

   Ĥ_k - H_k = (N_0,k + N_1,k) / (2 C_R,k)      E|Ĥ_k - H_k|^2 = sigma^2 / (2 |C_R,k|^2)

so the normalized mean square error over the active bins is

.. code-block:: text

   NMSE = sum |Ĥ_k 2^E_H - H_k|^2 / sum |H_k|^2  =  1 / (2 SNR_bin)

for a reference of constant magnitude (the model's QPSK element C),
where SNR_bin is the mean signal power per active bin over the noise
power per bin. The model's generator states its SNR over the whole
band of 512 bins while element C occupies 400 of them (+-1 .. +-200),
and its taps h_d have unit power over the whole band, so

.. code-block:: text

   SNR_bin = SNR + 10 log10(512/400) + 10 log10(mean of |G_k|^2 over the 400 active bins)

   G_k = sum_d h_d exp(-j 2 pi k d / 512)      the taps' response, mean 1 over 512 bins

For a flat channel the last term is 0 and SNR_bin = SNR + 1.07 dB;
with the model's taps it moves from frame to frame, within about
-1.9 to +0.9 dB for the generator's tap rule. At 30 dB, flat channel:

.. code-block:: text

   NMSE_ideal = -(31.07 + 3.01) dB = -34.08 dB

Target: **NMSE <= -32.0 dB in every frame at 30 dB SNR** with the
model's taps and offsets up to +-3.5 spacings, printed per frame with
its mean. The 2.1 dB of margin cover:

* the spread over 400 bins: the noise part is a sum of 800 squared
  Gaussians, 0.2 dB standard deviation, 1 dB at 5 sigma;
* the framer's rotator, a phase error up to pi/512 whose error vector
  lies about 49 dB below the signal (fft_framer, section *Bit-true
  arithmetic*), and its transform rounding (SQNR 52 dB or better): each
  adds under 0.1 dB at -34 dB;
* this block's rounding: the reciprocal (below -66 dB), the alignment
  and Ĥ's rounding (below -80 dB at any bin of a full-scale window);
* the residual offset after volley_sync's estimate (within 0.02
  spacings; measured below 0.001): a common phase of the two copies
  against the true channel of 0.006 rad at most, -44 dB.

Accuracy of the SNR estimate
----------------------------

Truth: the frame's own SNR_bin as defined above, the mean power of
its noise-free active bins over the generator's noise power per bin;
the accuracy bench takes it from the truth model, which computes it
from the generator's SNR and taps. Target: **q_snr_o / 16 within
+-1 dB of the truth in every frame, from 10 to 40 dB** (the
generator's SNR, so SNR_bin from 11.07 to 41.07 dB for a flat
channel).

The estimate is 2 SX / SN_c (section *Bit-true arithmetic*), with
these error terms:

* conversion: at most 0.18 dB;
* spread over 400 bins: SN is a sum of 800 squared Gaussians,
  0.22 dB standard deviation; SX adds 0.07 dB at 10 dB and less above;
* the framer's share of D. On noise-free frames 2 SX / SN lies between
  46.6 and 62.2 dB (``make test-ce_model_truth``: 240 frames over the
  offset range, 32 of them within 0.01 spacings of a multiple of 1/4
  spacing, 150 to 400 LSB rms per component), a share that moves with
  the offset as section *Bit-true arithmetic* derives; uncorrected it
  reads the estimate up to 1.05 dB low at 41 dB. After the correction
  the residue r = (SN - the correction) / SX lies between -5.2e-6 and
  +1.33e-5 on those frames, within 1.07e-5 further than 0.011 spacings
  from a multiple of 1/4 spacing; 16 frames 40 to 60 cfo LSB from a
  whole spacing at 150 LSB rms with four taps (where u (1 - u) alone
  left 2.6e-5) give +3.5e-6 to +1.27e-5, and 16 frames 8 to 40 cfo LSB
  from half a spacing -1.26e-5 to -3.1e-6 (same test, which fails above
  1.6e-5). At SNR_bin = 41 dB, 2 SX / SN_c moves by
  10 log10(1 + r x 12,600 / 2), so by at most 0.35 dB low and 0.36 dB
  high; at 35 dB by a third of that. Most of the positive residue is
  the ADC's rounding, below;
* the ADC's rounding, which the truth leaves out: 1/12 LSB^2 per
  component and copy, about 0.13 / rms^2 of SX in SN, 5.8e-6 at 150 LSB
  rms: 0.15 dB low at 41 dB, 0.05 dB at 35 dB.

The target holds for input that the ADC does not clip in the two
reference copies. Clipping differs between the copies (the offset
turns the peaks), reads as noise and takes the estimate low: of 32
noise-free frames at 480 to 500 LSB rms, 2 clip in the reference
copies, with 2 SX / SN of 45.3 and 47.9 dB and a residue up to 4.1e-5
(``make test-ce_model_truth``). In the model's frames element C stays
inside 12 bits up to 400 LSB rms per component (at most 1,603 LSB in
the 240 frames).

Above the target's range the residue limits any estimate from two
copies: there SN_c is a small difference of two sums and the estimate
scatters; where SN_c reaches 0, ``q_snr_o`` reads +4095 (no noise
measurable). Input without the framer's errors (a bench that writes
identical copies plus noise) is corrected only if ``sym_start_i``
brings an offset; with it low, h = 0 and nothing is subtracted.

The test prints every frame's estimate and truth and its error.

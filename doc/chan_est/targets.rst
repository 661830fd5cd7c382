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
* bias from what differs between the two copies besides the noise:
  the framer's rotator error and transform rounding, about 2.3e-5 of
  the signal in D on average by the analysis of section *Bit-true
  arithmetic*, would read the estimate 0.6 dB low at 40 dB (0.79 dB was
  measured before the correction, ``make test-ce_acc_snr``); the block
  subtracts 2^-15 SX from SN. The framer's share depends on the offset
  (the fraction of a table step between the copies): the model puts the
  floor of 2 SX / SN on noise-free frames at 48.3 to 54.5 dB, that is
  0.7e-5 to 3.0e-5 of the signal, so after the correction the estimate
  at 40 dB reads from about 0 to +0.7 dB off before the spread, at 35 dB
  within +0.2 dB, and at 30 dB and below the correction is under
  0.1 dB.

Above the target's range the framer's floor (48 to 55 dB) limits any
estimate from two copies: there SN_c is a small difference of two sums
and the estimate scatters; where SN_c reaches 0, ``q_snr_o`` reads
+4095 (no noise measurable). Input without the framer's errors (a bench
that writes identical copies plus noise) is over-corrected the same
way above about 45 dB.

The test prints every frame's estimate and truth and its error.

Verification
============

The reference model and the tests are written from this specification
by engineers other than the designer; expected values come from the C
model or from a rule of this specification written out in the bench,
never from the design. The model is clock-stepped: per clock it takes
``smp_valid_i``, ``smp_i_i``, ``smp_q_i``, ``enable_i``, ``hold_i``,
``target_i``, ``load_i`` and ``load_gain_i`` and returns every output,
bit for bit and clock for clock, following sections *Interface*,
*Configuration*, *Energy meter and level* and *Control law*. Its units
(front end, hold timeout, meter with converter, controller) step alone
for the unit benches. The closed-loop benches add the analog stage and
ADC of section *Control law*, driven by ``gain_o``.

Test signals
------------

The stage's model feeds the ADC with one of three signals of a given
mean power (the *input level*, section *Control law*), drawn from the
model's own generator (xoshiro256** seeded through splitmix64, a seed
per name):

==========  ===================================================================
signal      waveform
==========  ===================================================================
tone        a complex tone of seeded frequency and phase, white noise 30 dB
            below it
noise       complex white Gaussian noise
ofdm        OFDM-like frames back to back: four 64-sample short symbols (every
            eighth bin of +-1 .. +-12 of 64), then 4 .. 16 symbols of 512
            samples with a 64-sample cyclic prefix, QPSK on the subcarriers
            +-1 .. +-200 drawn per symbol; white noise 30 dB below
==========  ===================================================================

Mains switching transients can be added on top of any of them: the
three classes of volley_sync's generator (impulse, ringing, burst, its
model chapter, "Mains switching transients"), one every given number
of samples, their levels taken over the signal's mean power and
shifted by a given offset. No target test uses them: a transient is not
a constant-level input, and section *Control law* ("Transients") treats
it as a short level step.

``make test-agc_model_noise`` measures the window energy of each signal
at the ADC (50 dB, fixed gain, 2^23 samples per window size) and checks
the generator against the statistics that section *Control law* designs
for: the relative standard deviation of E / (N P) for noise within 5 %
of 1/sqrt(N) at every N from 64 to 4,096, each signal's mean power
within 0.05 dB of its level, the tone's fluctuation at most 0.05 dB for
N >= 1,024. At N = 1,024 it measured:

=================  =============  ==============  ========================
signal             std of E/(NP)  1 + 3.5 sigma   level - true, worst
=================  =============  ==============  ========================
tone               0.0014         0.021 dB        0.062 dB
noise              0.0312         0.451 dB        0.562 dB
ofdm               0.0152         0.225 dB        0.375 dB
noise, transients  2.02           9.07 dB         15.9 dB
=================  =============  ==============  ========================

(transients 20 dB below volley_sync's levels, one per 2,048 samples;
"worst" includes the converter's error, over 8,192 windows).

Every closed-loop test runs on any of the three signals
(``+signal=tone|noise|ofdm``; transients with ``+transients=<period>``
and ``+transient_offset=<dB>``). The targets' tests run on noise,
unless their name says otherwise. On noise-like input a seed name
``<name>`` becomes ``<name>/<signal>``, so that the same case list draws
new streams for each signal.

Error cases
-----------

==============================  =================================================
case                            behaviour
==============================  =================================================
strobe earlier than             discarded, ``overrun_o`` set; no measurement, no
clks_per_sample                 blanking count, not counted by the hold timeout;
                                pacing not restarted
full-scale sample               ``clip_o`` set, still measured; counts toward
                                clip_max
all-zero or tiny input          E < N gives level 0: the loop steps up to
                                ``gain_max`` and stays (``at_max_o``); no divider
clipping at ``gain_min``        clip, attack and proportional decisions change
                                nothing; ``at_min_o`` stays high, ``settled_o``
                                low
hold_i stuck high               gain frozen, no window completes; with
                                ``hold_max`` > 0 released after hold_max samples
                                (``hold_tmo_o``) until hold_i falls
enable_i low                    nothing measured or decided, ``settled_o`` low,
                                gain kept unless loaded
a load during a decision        the load wins; the events of its clock and the
                                two after are discarded
a load code outside the limits  clamped, ``load_clamp_o`` set
target_i changed while enabled  ignored until the next enable edge
illegal configuration           elaboration stops with ``$error``
==============================  =================================================

Assertions in the RTL
---------------------

==========  ===============================================================
module      property
==========  ===============================================================
agc_front   accepted strobes at least clks_per_sample apart; an early
            strobe never accepted, a timely one never discarded;
            overrun_o and clip_o rise only for their cause and follow it;
            the enable edge clears them
agc_mul     a response exactly one clock after each request, never
            otherwise
agc_hold    the effective hold only with hold_i; released at exactly
            hold_max samples, with hold_tmo_o, which rises only then and
            is cleared by the enable edge; the count below hold_max
agc_meter   multiplier requests only in frame cycles 1 and 2, a product
            in every accumulate cycle; no sample accepted while one is in
            the pipeline; no sample measured during blanking; a restart
            loads the blanking, clears the window and abandons the sample
            in flight; counts and the window energy within their bounds
agc_log     a level two clocks after each event, matching it; level
            within 0 .. 1110; octave within the table; zero energy gives
            level 0
agc_ctrl    the gain moves only by a load or by a decision committed with
            the hold low and enable_i high (not at the enable edge), two
            clocks after an event; a change by the loop at most the
            largest configured step, a proportional one at most
            acq_max_step, never zero, never against the error, never
            inside the band; always within [gain_min, gain_max]; a load
            sets the clamped code, restarts the meter, flags a clamp and
            lowers settled_o; no event used within three clocks of a
            load; gain_upd_o exactly when gain_o changed; at_min_o,
            at_max_o match gain_o; the registered band follows settled_o;
            without clipping, the gain falls only on an error above the
            band and rises only on one below; settled_o falls only on
            clipping, a window beyond the band, a load or enable_i low;
            rssi_o equals level_o minus the window's gain in dB
agc_loop    no change by the loop during blanking
==========  ===============================================================

Tests
-----

Each test is ``make test-<name>``; "noise" etc. is its input.

=======================  =============================================================
test                     what it checks
=======================  =============================================================
agc_model_self           the model's converter against double precision on every cell
                         edge and on random E for every window size (bound 0.170
                         dB); its meter against direct sums; its decisions at the band
                         and threshold edges in every state (settled, acquisition
                         window, after a low window, none of these), enable, hold,
                         loads and the discarded events; acq_recip and the
                         proportional step against double precision over every legal
                         acq_gain, db_per_code and dead_band (exact at the defaults,
                         never 0 outside the band)
agc_model_noise          the test signals' window statistics (section *Test signals*)
agc_unit_front           strobes at 7, 15, 16, 17 clocks, continuous strobes, random
                         gaps, both rails at both extremes, enable edges, reset in
                         operation
agc_unit_meter           meter, multiplier and converter against the model: every
                         window size 64 .. 4,096, random data at full scale, blanking,
                         hold and enable pulses in every frame cycle, clip_max 0 and
                         above, restarts in frame cycle 7 and in every frame cycle
                         0 .. 7 (loads: no request or event of the abandoned sample)
agc_unit_ctrl            six configurations (the shipped one, narrowed limits, wide
                         bands, a fixed gain, the largest reciprocal, slow steps)
                         against the model and the law written out in the bench:
                         directed band and threshold edges in the four states,
                         settled_o the clock after the decision and gain_o the clock
                         after the commit; then 200,000 random events at those edges,
                         hold in the decision and the commit clock, loads in any clock
                         (also in bursts, codes outside the limits), enable edges,
                         target changes, reset; restart_o and clear_o in their clock,
                         rssi_o against its definition
agc_unit_hold            hold_max 0, 1, 2, 3, 17, 300, 65,535 against the model: holds
                         of M - 1, M, M + 1 samples (hold_o high through the M-th
                         sample's clock, low from the next, hold_tmo_o then), random
                         holds around every M at random strobe spacings, one-clock
                         falls, enable edges, reset
agc_unit_cfg             agc_cfg_legal against the legal ranges and constraints of section
                         *Configuration* written out in the bench: every field at and one
                         beyond the ends of its range, gain_init around the limits, every
                         attack and decay pair, every dead_band, acq_gain and db_per_code
                         (the proportional step's constraint)
agc_top_bittrue          noise, open loop, the whole block against the model clock for
                         clock: level steps from silence to clipping, random gaps and
                         early strobes, hold and enable pulses, loads in any clock
                         (bursts, enable low, under hold), resets in operation
agc_top_bittrue_alt      the same at hold_max 500 and gain limits 8 .. 56 (timeouts,
                         clamped loads)
agc_loop_settle          T1, T2 on the tone: steps of +-3, +-10, +-20, +-40 dB (the 40
(_noise, _ofdm)          dB steps between 30 and 70 dB, the rise clipping the ADC) from
                         a settled loop at a seeded position of the window in
                         progress, five seeds each; settled_o within 6 windows and
                         within the bound of section *Control law*, final true error
                         within +-(D + e) (+-(D + H + e) without a change); no step
                         down after a step up; every window after a change up
                         measured at most +D. _noise and _ofdm: the same on noise and
                         on OFDM-like frames
agc_loop_steady          T3 on the tone: 10^6 accepted samples at a settled gain, true
(_noise, _ofdm)          errors -(D - e), 0, +(D - e); zero changes, settled_o high
agc_loop_nocycle_a       T2, T4 on noise: constant input 0 .. 100 dB in 0.5 dB steps
(_b, _c, _d)             from reset, in four runs of a quarter of the levels (steps
                         0-50, 51-100, 101-150, 151-200); after 6 windows no change
                         over 100 windows, at most one reversal, no step down after a
                         step up, every window after a change up at most +D
agc_loop_nocycle_tone    the same on the tone at every fourth level (0, 2, .. 100 dB)
agc_loop_hold            T5: hold pulses of 1 to 20,000 samples at random phase during
                         steps and clipping, loads inside some of them; the gain never
                         moves by the loop across an edge whose decision or commit
                         clock saw the hold; no decided window holds a gated sample;
                         the loop settles within D + H + e afterwards
agc_joint_volley         T5 with volley_sync: its det_o on hold_i through 40 frames on
                         noise; both blocks against their models, frames detected as
                         in volley_sync's target test
agc_loop_hold_timeout    T6 at hold_max 500: holds of M - 1, M, M + 1 and more
                         samples, new rises after a one-clock fall, level steps under
                         hold; hold_tmo_o exactly in the clock after the M-th sample
                         (every clock), the first window after a release ending with
                         the N-th sample after the M-th, loop changes after releases
agc_loop_rssi            T7 on noise: input levels 0 .. 100 dB (1 dB apart plus a
(_tone)                  seeded fraction), closed loop and loads to random codes; every
                         window without clipped samples and with E >= N within 0.17 dB
                         + the stage's gain error at the code of the window's true
                         input level (its samples' mean power, summed in the bench,
                         less the stage's true gain); the error against the level set
                         at the input printed. _tone: the same on the tone
agc_loop_rssi_floor      the bottom of the RSSI's range: db_per_code 64, rssi_offset
                         1023, all-zero input from the enable edge; every window reads
                         level 0 and the loop climbs to gain_max; rssi_o against its
                         definition at every window, the lowest -5055 at gain_max,
                         8 windows there
agc_loop_load            T8: loads with the loop enabled, disabled (manual mode: the
(_clamp)                 gain stays, settled_o low) and under hold, in every clock of a
                         sample's frame, in bursts; the code in the next clock, the
                         update strobe, settled_o low, the events of three clocks
                         discarded, the next window ending blank_len + N samples
                         after the load. _clamp: gain limits 8 .. 56, codes outside
                         clamped and flagged
agc_loop_impulses        section *Control law*, "Transients": mains impulses (1 .. 8
                         samples, 20 .. 50 dB over the signal, clipped by the ADC) one
                         every 2,048 samples for 200 windows on a loop settled at the
                         target: no gain change
agc_loop_clip            a +30 dB burst of 300 samples on a settled loop: the first
                         step down with the (clip_max + 1)-th full-scale sample of the
                         window, at least two in the burst, recovery
agc_loop_fade            20 dB fades over 200,000 samples: true error within D + H + e
                         and two windows of drift, no step down on a falling fade
agc_loop_enable          enable low periods, a new target latched at one edge and
                         ignored while enabled; four enable pulses inside the last
                         frame of a window (the window decided in the clock after the
                         edge against the new target, with the proportional step of
                         the law)
agc_loop_reset           resets in operation: gain_init, every flag, level_o and rssi_o
                         cleared; the loop settles again
agc_loop_early           early strobes and random gaps in the closed loop: discarded,
                         flagged, a 20 dB rise still settled
=======================  =============================================================

Every test prints ``TEST PASSED`` only when all its checks passed; a
figure of this specification names the make target that measures it.
Tests written after this specification that fail stay in the suite and
are listed as known issues.

Cover points
------------

The block is registered for ``make coverage``: every bench of the block
(the joint bench included) is built once with Verilator line, branch and
user coverage and the cover modules of ``tests/agc_loop/coverage/``,
bound into every instance of their unit, so the unit benches and the
top level feed the same points and the RTL carries none. ``make
coverage`` merges the data of the block's tests and writes
``build/coverage/agc_loop/report.txt``; it fails unless each module has
90 % of its lines and 90 % of its branches covered and every cover
point below is hit, and its summary line is ``coverage agc_loop: N
modules passed, N failed; cover points: N hit, N missed``. The
exclusions, each with its reason, are in
``tests/agc_loop/coverage/exclusions.vlt``: the benches' and the cover
modules' own lines, code that runs only at elaboration, and branches
that the units' contracts rule out.

Points that depend on the configuration are hit by the benches that
configure it: clamped loads at gain limits 8 .. 56 (``agc_unit_ctrl``,
``agc_top_bittrue_alt``, ``agc_loop_load_clamp``), the hold timeout at
hold_max > 0 (``agc_unit_hold``, ``agc_top_alt``'s tests).

===============================================================  =============================================
cover point                                                      sampled in
===============================================================  =============================================
decision: clip step                                              agc_ctrl: covergroup ``cg_agc_decision``
decision: in band                                                agc_ctrl: covergroup ``cg_agc_decision``
decision: proportional step up                                   agc_ctrl: covergroup ``cg_agc_decision``
decision: proportional step down                                 agc_ctrl: covergroup ``cg_agc_decision``
decision: tracking attack                                        agc_ctrl: covergroup ``cg_agc_decision``
decision: tracking decay                                         agc_ctrl: covergroup ``cg_agc_decision``
proportional step clamped at +acq_max_step                       agc_ctrl: ``c_acq_clamp_up``
proportional step clamped at -acq_max_step                       agc_ctrl: ``c_acq_clamp_down``
proportional step in the acquisition window                      agc_ctrl: ``c_acq_in_window``
proportional step up on the second low window                    agc_ctrl: ``c_acq_up_second_low``
tracking decay on the first low window                           agc_ctrl: ``c_decay_first_low``
settled loop kept in band by the hysteresis                      agc_ctrl: ``c_inband_by_hysteresis``
decision in the clock after an enable edge                       agc_ctrl: ``c_decision_after_enable_edge``
commit clamped at gain_min                                       agc_ctrl: ``c_commit_clamped_min``
commit clamped at gain_max                                       agc_ctrl: ``c_commit_clamped_max``
error case: clipping at gain_min                                 agc_ctrl: ``c_clip_at_min``
change dropped by hold in the commit clock                       agc_ctrl: ``c_commit_dropped_hold``
change dropped by enable_i low in the commit clock               agc_ctrl: ``c_commit_dropped_disable``
change dropped by a load in the commit clock                     agc_ctrl: ``c_commit_dropped_load``
window end under hold, not decided                               agc_ctrl: ``c_event_under_hold``
load with the loop running                                       agc_ctrl: ``c_load_enabled``
load with enable_i low (manual mode)                             agc_ctrl: ``c_load_manual``
load under hold                                                  agc_ctrl: ``c_load_under_hold``
load in two clocks in a row                                      agc_ctrl: ``c_load_burst``
error case: load code below gain_min, clamped                    agc_ctrl: ``c_load_clamp_low``
error case: load code above gain_max, clamped                    agc_ctrl: ``c_load_clamp_high``
event discarded after a load                                     agc_ctrl: ``c_event_discarded``
negative RSSI                                                    agc_ctrl: ``c_rssi_negative``
meter restart in every frame cycle 0 to 7 of a sample in flight  agc_meter: covergroup ``cg_agc_restart``
sample blanked after a change                                    agc_meter: ``c_blank_sample``
last blanked sample                                              agc_meter: ``c_blank_last_sample``
sample gated by hold                                             agc_meter: ``c_gated_by_hold``
sample gated by enable_i low                                     agc_meter: ``c_gated_by_disable``
sample gated by a hold or disable pulse in its frame             agc_meter: ``c_gated_by_lost_gate``
window end event                                                 agc_meter: ``c_window_end``
clip-count event before the window end                           agc_meter: ``c_clip_over``
error case: window of mean power below 1 LSB^2 (level 0)         agc_meter: ``c_window_below_one_lsb``
hold released by the timeout                                     agc_hold: ``c_release``
hold_i falls after a release and rises again                     agc_hold: ``c_fall_after_release``
release in the enable-edge clock                                 agc_hold: ``c_release_at_clear``
hold ending before its timeout                                   agc_hold: ``c_hold_ends_before_release``
error case: strobe one clock before clks_per_sample              agc_front: covergroup ``cg_agc_front_strobe``
strobe exactly clks_per_sample after the last accepted one       agc_front: covergroup ``cg_agc_front_strobe``
strobe one clock after clks_per_sample                           agc_front: covergroup ``cg_agc_front_strobe``
strobe spacings far early and later                              agc_front: covergroup ``cg_agc_front_strobe``
error case: early strobe discarded, overrun_o set                agc_front: ``c_early_overrun``
error case: full scale on both rails of I                        agc_front: covergroup ``cg_agc_front_rail``
error case: full scale on both rails of Q                        agc_front: covergroup ``cg_agc_front_rail``
clip_o cleared by the enable edge                                agc_front: ``c_clear_clip``
overrun_o cleared by the enable edge                             agc_front: ``c_clear_overrun``
load while the meter blanks                                      agc_loop: ``c_load_while_blanking``
gain change by the loop                                          agc_loop: ``c_change_by_loop``
error case: tiny input, loop held at gain_max                    agc_loop: ``c_at_max``
loop settled                                                     agc_loop: ``c_settled``
===============================================================  =============================================

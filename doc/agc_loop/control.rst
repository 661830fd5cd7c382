Control law
===========

The decision
------------

agc_ctrl decides once per event of the meter, in the event's frame
cycle 6 (the *decision clock*), from the level of ``lvl_i`` and the
target latched at the last enable edge, and commits the decision in
cycle 7 (the *commit clock*). Every quantity is an integer; D is
``dead_band``, H is ``hyst``, A is ``acq_thresh``, levels, D, H and A
are in 1/16 dB; "hold" is the effective hold of section *Interface*.

.. code-block:: text

   en_edge   = enable_i && !en_q                 (en_q: enable_i of the previous clock)
   allowed   = enable_i && en_q && !hold && !discard
   discard   = load_i in this clock or in one of the two before
   err       = level - target                    (signed, 12 bits)
   band      = settled ? D + H : D               (settled: settled_o, the state left
                                                  by the previous decision)
   low       = err < -A
   acq       = acq_win || err > A || (low && low_q)
                                                 (acq_win: acquisition window; low_q: the
                                                  previous decided window was low, below)
   prop      = floor((err * acq_recip + 2^9) / 2^10)     err * k / db_per_code, rounded
   pstep     = max(-acq_max_step, min(acq_max_step, prop))

   decision  = NONE      unless lvl_i.valid && allowed; otherwise
               CLIP      if clip_over
               INBAND    else if win_end && -band <= err <= band
               ACQUIRE   else if win_end && acq
               ATTACK    else if win_end && err > band
               DECAY     else if win_end                         (err < -band)

   delta     = -clip_step      CLIP
               -pstep          ACQUIRE
               -attack_step    ATTACK
               +decay_step     DECAY
               0               otherwise

The decision and its code change ``delta`` are registered at the end of
the decision clock. In the commit clock

.. code-block:: text

   commit    = delta != 0 && enable_i && en_q && !hold && !load_i
   new gain  = max(gain_min, min(gain_max, gain + delta))    if commit
               gain                                          otherwise

``gain_o`` takes the new gain at the end of the commit clock;
``gain_upd_o`` is high in the next clock (frame cycle 8) exactly when it
differs from the old one, and then the meter restarts at the end of the
commit clock (blanking, empty window). A decision that cannot move the
gain (a step down at ``gain_min``, a step up at ``gain_max``), or whose
commit finds hold, a low ``enable_i`` or a load, changes nothing and
does not restart the meter: the window in progress goes on.
``at_min_o`` and ``at_max_o`` are the comparisons of the new gain with
the limits, registered with it. A load (section *Interface*) sets the
gain instead, in any clock.

``prop`` rounds half up (floor of x + 1/2). With the constraint of
section *Configuration* every ACQUIRE moves at least one code, and
``prop`` has the sign of ``err``: a level above the band steps the gain
down, one below steps it up, as ATTACK and DECAY do.

The *acquisition window* flag ``acq_win`` is set by the enable edge, by
a load and by every CLIP decision, and cleared by every other decision
(INBAND, ACQUIRE, ATTACK, DECAY); it is 1 after reset. So the first
window decided after enable, after a load and after a clip step takes
the proportional step whenever it is outside the band, and later
windows take it only beyond +-A.

Upward, beyond -A, the proportional step needs two windows in a row:
the flag ``low_q`` is set by a DECAY or ACQUIRE decision whose window
was low (err < -A), cleared by every other decision, and cleared in any
clock with ``enable_i`` low, hold or a load; it is 0 after reset. The
first low window therefore takes a tracking DECAY (``decay_step``), the
next one, if still low, the proportional step, and so on while the
windows stay low. The reason is the receive signal itself: OFDM frames
come with gaps of line noise well below them, and a gap that fills one
whole window (1,024 samples, 205 us at 5 MS/s) would otherwise pull the
gain up by the whole gap, so that the next frame's preamble arrives that
much too hot and clips. With the confirmation, a gap takes the
proportional step up only if two windows in a row read below -A;
otherwise it costs at most two tracking decays (the window that leaves
the settled band, and the next if it is still below -D). At the
defaults that spares any gap shorter than about 1.4 windows from a loop
settled at the target, and about 0.7 windows from one settled D + e
below it; a longer gap can read as a fall of the level.
No rule that acts on the second low window can do better: a real fall
at 0.3 of a window and a gap from there for 1.9 windows give the same
two windows, and waiting for a third would take the falls of section
*Settling bound* past their 6 windows. A real fall of the level costs
one window more (section *Settling bound*). Downward no confirmation is
needed: a level that rises is clipping or about to.

``settled_o`` becomes 0 in any clock in which ``enable_i`` is low and
after a load, 1 after INBAND, 0 after CLIP, ACQUIRE, ATTACK and DECAY
(whether the gain moved or not), and otherwise holds. The dead band is
thus a hysteresis: a loop that is not settled must measure within +-D
to settle, a settled one leaves only on a window beyond +-(D + H) or on
clipping. The band is a register that follows ``settled_o``, so the
compare in the decision clock has no select in front of it.
``settled_o`` follows the decision clock (frame cycle 7), the gain the
commit clock (cycle 8).

``level_o`` and ``rssi_o`` take the level and the RSSI of every event
with win_end that is not discarded, whatever the decision (also while
``enable_i`` is low), with a pulse on ``level_valid_o`` and
``rssi_valid_o``; a clip event alone does not update them.

``target_i`` is latched at the end of the enable edge clock; since
``allowed`` needs ``en_q``, no decision is taken in that clock, and every
later one uses the new target.

Hold and blanking: the loop changes the gain only at the end of a clock
in which the hold is off and ``enable_i`` is high (checked in the
decision clock and again in the commit clock), and never while the
blanking counter is above 0 (every event comes from a counted sample,
which blanking excludes, and a change at sample n restarts the meter
before sample n+1 can be classified). A change by the loop is at most
``max(attack_step, decay_step, clip_step, acq_max_step)`` codes, a
proportional one at most ``acq_max_step``, and every change, a load's
included, lands in ``[gain_min, gain_max]``. These are the RTL's
assertions, too.

Pipeline of the decision
------------------------

The proportional product is the one piece of new arithmetic; it is
kept out of the commit clock so that each clock holds at most one
carry chain after its flops:

=====  ==========================================================================
cycle  agc_ctrl
=====  ==========================================================================
6      err = level - target; band and threshold compares; by shifts and adds
       the registered (target * acq_recip + 2^9 - 1) minus level * acq_recip,
       which over 2^10, floored, is -prop (the negated step, rounding err half
       up); clamp; decision; delta, settled, level_o, rssi_o registered
7      gain + delta, clamp to the limits, compare with the old gain (the meter's
       restart); gain registered
8      gain_o, gain_upd_o, at_min_o, at_max_o visible
=====  ==========================================================================

``target * acq_recip`` is a register loaded with the target at the enable
edge, and the gain in dB of ``rssi_o`` (``gain * db_per_code +
rssi_offset``) a register loaded with every new code, so both always
agree with the target and the code they belong to.

The analog gain stage the loop assumes
---------------------------------------

The loop itself knows nothing but codes and ``db_per_code``; the steps,
the dead band and the targets below are chosen for this stage, and the
bench models it.

=====================  ==========================================================
property               assumed
=====================  ==========================================================
gain law               monotone in the code, nominal 1 dB per code
                       (``db_per_code`` = 16), codes 0 .. 63 (63 dB of range)
step error             every one-code step is 1 dB x (1 + g_c), abs(g_c) <= 0.10,
                       fixed per code (g = 0.10); an s-code step is therefore
                       s dB within +-0.10 s dB
gain error             G(c) - G(32) within +-0.10 x abs(c - 32) dB of the nominal
                       c - 32 dB (at most 3.2 dB at the ends of the range): the
                       sum of the step errors between c and 32
settling               within 48 accepted samples of ``gain_upd_o`` (9.6 us at
                       5 MS/s); ``blank_len`` = 64 covers it
ADC                    12 bits per rail, round to nearest, clip to -2048 .. 2047
=====================  ==========================================================

The bench's stage holds the old gain for 8 samples after ``gain_upd_o``,
then moves linearly in dB to the new gain over 40 samples, and draws
each g_c from its seed. The *input level* of a test is the mean power,
in dB re 1 LSB^2, that reaches the ADC at gain code 32; at code c the
ADC sees it shifted by G(c) - G(32). ``rssi_offset`` = -512 makes
``rssi_o`` that input level, within the gain error above.

Measurement error of a window
-----------------------------

A window's level differs from the true mean power at the ADC by the
converter's error (below 0.170 dB, section *Energy meter and level*)
and by the window's own fluctuation, which depends on the input.

* **Noise-like input** (line noise, OFDM). For complex Gaussian noise of
  mean power P, E / (N P) is chi-square with 2N degrees of freedom
  divided by 2N: mean 1, relative standard deviation 1/sqrt(N), 0.136
  dB at N = 1,024. Its quantiles at five standard deviations
  (Wilson-Hilferty) are +0.660 dB and -0.698 dB at N = 1,024; a window
  falls outside them with a probability of 5.7e-7. The closed-loop
  tests decide of the order of 10^5 windows, so the expected number of
  windows beyond five deviations in the whole suite is 0.06. The rules
  below use e_f = 0.70 dB. An OFDM window fluctuates less than noise
  (every whole symbol carries the same energy, only the partial ones at
  the window's ends vary): the bench's OFDM-like frames give a relative
  standard deviation of 0.0152 at N = 1,024 against 0.0312 for its noise
  (``make test-agc_model_noise``), so noise is the case to design for.
* **Tone** (the bench's complex tone with white noise 30 dB below it):
  at most 0.05 dB.

.. code-block:: text

    e = 0.17 + e_f = 0.87 dB       measurement error bound of a window, noise-like input

=============  ======  ======  ======  ======
N              256     512     1,024   2,048
5 sigma, dB    -1.44   -1.00   -0.70   -0.49
e, dB          1.61    1.17    0.87    0.66
=============  ======  ======  ======  ======

The window stays at N = 1,024 in acquisition too. A shorter one would
make acquisition steps faster but land less precisely: at 256 samples
e = 1.61 dB, and the landing rule below would then need D >= 3.1 dB.
With N = 1,024 the settling target is met with a margin (section
*Settling bound*), so nothing is gained by switching windows.

The rules and the defaults
--------------------------

With D the half dead band, H the hysteresis, a = attack_step, d =
decay_step, c = clip_step, k = acq_gain / 16, all steps in dB (1 dB per
code), g = 0.10 and e = 0.87 dB:

* **No overshoot on a tracking decay.** A decay is taken only when the
  measured error is below -D, so the true error is below -D + e; after
  a step of at most d(1 + g) the next window measures less than -D + 2e
  + d(1 + g). The rule

  .. code-block:: text

      d (1 + g) + 2 e <= 2 D          defaults: 2.2 + 1.74 = 3.94 <= 4.50 dB   (margin 0.56)

  makes that at most +D: a decay is never followed by an attack or by a
  step back down on a constant, unclipped input.
* **No overshoot on a proportional decay.** A proportional step of s
  codes up needs a measured error of at most -(s - 1/2) / k, and at
  least beyond -A (beyond -D in an acquisition window); the true error
  was within e of it, and the step adds at most s(1 + g). The next
  window measures at most +D when, for every s the law can take,

  .. code-block:: text

      s (1 + g) - m_min(s) + 2 e <= D       m_min(s) = max((s - 1/2) / k, first level beyond the threshold)

  Levels are multiples of 1/16 dB, so m_min(s) is the first multiple
  whose ``prop`` is s. At the defaults (k = 0.875) the left side is
  largest at s = 3 in an acquisition window (m_min = 2.875 dB): 3.3 -
  2.875 + 1.74 = 2.165 <= 2.25 dB (margin 0.085 dB); outside acquisition
  windows (m_min = 3.0625 dB) 1.98 dB; and for larger s it falls by
  about 1/k - (1 + g) = 0.043 dB a code (s = 4: 2.08, s = 5: 2.05). k (1 + g) < 1 is what makes it fall: the proportional step
  aims short of the target by at least the stage's step error, and that
  is why k is 0.875 and not 1.
* **No move once settled.** An INBAND decision taken while not settled
  uses the band +-D, so the true error is then within +-(D + e); every
  later window on the same unclipped input measures within +-(D + 2e),
  and the rule

  .. code-block:: text

      2 e <= H                        defaults: 1.74 <= 2.00 dB   (margin 0.26)

  keeps that inside the settled band +-(D + H): the gain never moves
  again. The margin covers a fluctuation of 0.83 dB in either window,
  5.9 standard deviations at N = 1,024.
* **No limit cycle.** On a constant, unclipped input the changes are
  therefore zero or more steps down (clip, attack, proportional), then
  zero or more steps up (decay, proportional), then none: at most one
  reversal, after which the gain only rises, and it stops for good at
  the first INBAND decision or at a limit, at every input level. A loop
  at a limit with the error outside the band stays there (``at_min_o``
  or ``at_max_o``, ``settled_o`` low) without moving.
* **Asymmetry and clipping.** ``attack_step`` >= ``decay_step``. Clipping
  does not wait for a window: the (clip_max + 1)-th clipped sample of a
  window steps down at once by c, so a large rise of the input costs a
  few blanking intervals, not windows, and the window after a clip step
  is an acquisition window. A clip step may overshoot below the band;
  the proportional step up then returns without overshoot.

The defaults follow from these rules at e = 0.87 dB. k = 0.875 is the
largest multiple of 1/16 with k (1 + g) < 1 and a landing rule that a
dead band of a little over 2 dB meets; D = 36 (2.25 dB) meets it with
0.085 dB to spare (35 would leave 0.02 dB, 34 fails). H = 2.0 dB is 2e
rounded up to a whole dB, 0.26 dB to spare (28, 1.75 dB, would leave
0.01 dB). a = d = 2: the tracking steps act only within +-A = 3 dB,
where the proportional step would take 2 or 3 codes anyway, and a
2-code decay meets the tracking rule with 0.56 dB to spare. A = 3 dB
keeps the tracking region to one or two steps. The clip
step (10 codes) takes a +40 dB overload below clipping in three or four
steps, and ``clip_max`` = 8 lets the longest impulse of the mains model
(8 samples) pass without a clip step. ``acq_max_step`` = 40 lets one
step cover a 40 dB fall (35 codes at k = 0.875) and bounds the step
error of one change to 4 dB.

Settling bound
--------------

Start: the loop is settled on a constant input; the input level steps by
S dB at sample u of the window in progress; every gain the loop needs
lies inside the limits; hold is low; e and g as above.

Steps that change nothing. While settled the loop moves only on a window
beyond +-(D + H). A step that leaves the true error within +-(D + H - e)
(3.38 dB at the defaults) changes nothing: the loop stays settled with a
true error within +-(D + H + e) = +-5.12 dB. A step beyond +-(D + H +
e) (5.12 dB) always forces a change.

Proportional contraction. A proportional step from a true error E moves
it to E' with

.. code-block:: text

    |E'| <= max( (1 - k (1 - g)) |E| + (1 - g)(k e + 1/2),           short of the target
                 (k (1 + g) - 1) |E| + (1 + g)(k e + 1/2) )          past it, at most D - e
         =  max(0.2125 |E| + 1.135, 1.387 - 0.0375 |E|)  dB at the defaults

so from 40 dB one window leaves at most 9.64 dB, the next 3.18 dB, then
at most two more decisions (a proportional or tracking step, then at
most one tracking step of 2 codes) reach a window inside +-D. Every
decision costs one window and, after a change, one blanking interval.
A fall of the level costs one window more: its first low window takes a
tracking decay of 2 codes, and the proportional steps start with the
second.

The bound below takes, at every window, the measurement error (+-e) and
the stage's step error (+-g for every code of the step) in the worst
direction independently, and the step at the worst position u of the
window in progress (whose level is the mix of the two levels), with the
confirmation of upward steps. For
upward steps that clip the ADC it adds the clip phase: while the ADC's
mean power is at least that of a full-scale tone (2047^2, 66.2 dB), at
least 29.0 % of noise samples have a clipped rail, so the 9th clipped
sample comes within 80 samples (except with a probability of 3.8 x
10^-5 for each clip step; 10^-7 would take 104 samples) and each clip
step costs at most 80 + 64 samples; from +40 dB three clip steps of at
least 9 dB bring the power below 66.2 dB, and at most one more clip step
(at most one window and a blanking interval) can follow before the
acquisition window.

=======  ===========================  =============================
S (dB)   T(S), samples to settled_o   windows of 1,024
=======  ===========================  =============================
+3       4,224 when it forces one     4.1
-3       5,312 when it forces one     5.2
-10      5,072                        5.0
-20      6,080                        5.9
-40      6,080                        5.9
+10      4,144                        4.0
+20      4,784 (clip phase included)  4.7
+40      4,784 (clip phase included)  4.7
=======  ===========================  =============================

A 3 dB step from a loop settled near the target changes nothing (it
stays within 3.38 dB); from a loop settled up to 3.12 dB off, it may
force a change. One that leaves the true error beyond D + H + e (5.12
dB) forces it at once, and the row gives that case. One that leaves it
between D + H - e and D + H + e (3.38 to 5.12 dB) may leave the loop
settled, and each later window then leaves the settled band by chance:
such a step may force its change at any later window; the row's time
then counts from that window. The change moves the gain toward the
target, and no dead band on a noisy window can bound when it comes.

Every row is within 6 windows of the default length (6,144 samples),
blanking included; the largest, 6,080 samples for falls of 20 and 40
dB, leaves 64 samples, so the confirmation of upward steps uses up
nearly all of the bound's margin. The loop settles on a window measured
within +-D, so after the last change the true error is within +-(D + e)
= +-3.12 dB of the target in every case.

The figures are the bound's: the recursion above searched exhaustively,
every window's measurement error on a 0.05 dB grid over +-e, both ends
of the step error, and the step's position u in steps of 16 samples.
They are computed, not measured; the tests of section *Targets* measure
the bench's.

Transients
----------

A mains switching transient adds its energy E_t to one window. A settled
loop with a true error E ignores it while the window's level rise
10 log10(1 + E_t / (N P)) stays below D + H - e - E. The ADC clips an
impulse, so its energy is at most 8 samples of 2 x 2048^2: at the
default target (50 dB) a rise of at most 2.19 dB, and at most 8 clipped
samples, which ``clip_max`` = 8 lets pass (``make test-agc_loop_impulses``
runs impulses on a settled loop). A ringing or a burst with more
energy than that moves the gain like a short level step; the next
windows, on the original level, bring it back within the settling bound
of the step it caused.

Targets
-------

Measured by the tests of section *Verification* with the bench's
analog stage, at the defaults and ``target_i`` = 800 (50.0 dB), on
noise-like input (white Gaussian noise and the bench's OFDM-like
frames) and on the tone; the make targets are ``test-`` and the name:

=====  ==========================================================  ==============================
name   target                                                      make targets (``test-``)
=====  ==========================================================  ==============================
T1     after a step of the input level of +-3, +-10, +-20, +-40    agc_loop_settle_noise,
       dB (the upward 40 dB one clipping the ADC): settled_o       agc_loop_settle_ofdm,
       within 6 windows (6,144 samples) of the step, blanking      agc_loop_settle (tone)
       included, and the final true error within +-(D + e) =
       +-3.12 dB (+-5.12 dB when the step changed nothing);
       judged 6 windows after the step; a step that leaves the
       true error between D + H - e and D + H + e may instead
       force its first change at any later window; the loop
       then settles within +-(D + e) within the row's time from
       the start of that window, every change toward the target
T2     no decay (tracking or proportional) is ever followed by a   the T1 tests,
       step down, in every step response and on every constant     agc_loop_nocycle_a to _d,
       unclipped input                                             agc_loop_nocycle_tone
T3     no gain change over 10^6 accepted samples of constant       agc_loop_steady_noise,
       input whose level is inside the dead band                   agc_loop_steady_ofdm,
                                                                   agc_loop_steady (tone)
T4     no limit cycle on constant input anywhere in the range:     agc_loop_nocycle_a to _d
       input levels from 0 to 100 dB in 0.5 dB steps; after        (noise, a quarter of the
       T(40) samples no change over 100 windows, at most one       levels each),
       reversal before                                             agc_loop_nocycle_tone
                                                                   (every fourth level)
T5     with hold_max = 0, gain_o never changes across a clock      agc_loop_hold,
       edge at which the hold is high except by a load, also       agc_joint_volley
       through frames of volley_sync's det_o; no decided window
       holds a sample whose frame saw hold
T6     with hold_max = M > 0, a hold is released exactly at the    agc_loop_hold_timeout
       end of frame cycle 0 of the M-th accepted sample under
       hold, hold_tmo_o rises then, and the next rise of hold_i
       holds again
T7     rssi_o within 0.17 dB plus the stage's gain error at the    agc_loop_rssi,
       code in use (the bench's G(c) - G(32) - (c - 32), at most   agc_loop_rssi_tone
       0.10 abs(c - 32) dB) of the window's true input level: the
       mean power of the window's ADC samples less the stage's
       true gain; every window without clipped samples and with
       E >= N, input levels 0 to 100 dB
T8     a load sets gain_o in the next clock, clamped to the        agc_loop_load,
       limits with load_clamp_o, restarts the meter, lowers        agc_loop_load_clamp
       settled_o, discards the events of its clock and the two
       after, with the loop enabled and disabled
=====  ==========================================================  ==============================

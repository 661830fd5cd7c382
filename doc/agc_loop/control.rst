Control law
===========

The decision
------------

agc_ctrl decides once per event of the meter, in the event's frame
cycle 6 (the *decision clock*), from the level of ``lvl_i`` and the
target latched at the last enable edge. Every quantity is an integer;
D is ``dead_band``, H is ``hyst``, levels, D and H are in 1/16 dB.

.. code-block:: text

   en_edge   = enable_i && !en_q                 (en_q: enable_i of the previous clock)
   allowed   = enable_i && en_q && !hold_i       (this clock)
   err       = level - target                    (signed, 12 bits)
   band      = settled ? D + H : D               (settled: settled_o, i.e. the state
                                                  left by the previous decision)

   decision  = NONE      unless lvl_i.valid && allowed; otherwise
               CLIP      if clip_over
               ATTACK    else if win_end && err >  band
               DECAY     else if win_end && err < -band
               INBAND    else if win_end
   new gain  = max(gain - clip_step,   gain_min)    CLIP
               max(gain - attack_step, gain_min)    ATTACK
               min(gain + decay_step,  gain_max)    DECAY
               gain                                 otherwise

At the end of the decision clock ``gain_o`` takes the new gain;
``gain_upd_o`` is high in the next clock exactly when it differs from the
old one, and then the meter restarts (blanking, empty window). A
decision that cannot move the gain (a step down at ``gain_min``, a step
up at ``gain_max``) changes nothing and does not restart the meter: the
window in progress goes on. ``at_min_o`` and ``at_max_o`` are the
comparisons of the new gain with the limits, registered with it.

``settled_o`` becomes 0 in any clock in which ``enable_i`` is low, 1
after INBAND, 0 after CLIP, ATTACK and DECAY (whether the gain moved or
not), and otherwise holds. The dead band is thus a hysteresis: a loop
that is not settled must measure within +-D to settle, a settled one
leaves only on a window beyond +-(D + H) or on clipping. The band is a
register that follows ``settled_o``, so the compare in the decision
clock has no select in front of it.

``level_o`` takes the level of every event with win_end, whatever the
decision (also under hold), with a pulse on ``level_valid_o``; a clip
event alone does not update it.

``target_i`` is latched at the end of the enable edge clock; since
``allowed`` needs ``en_q``, no decision is taken in that clock, and every
later one uses the new target.

Hold and blanking: the gain changes only at the end of a clock in which
``hold_i`` is low, and never while the blanking counter is above 0
(every event comes from a counted sample, which blanking excludes, and a
change at sample n restarts the meter before sample n+1 can be
classified). A change is at most ``max(attack_step, decay_step,
clip_step)`` codes and always lands in ``[gain_min, gain_max]``. These
are the RTL's assertions, too.

The analog gain stage the loop assumes
---------------------------------------

The loop itself knows nothing but codes; the steps, the dead band and
the targets below are chosen for this stage, and the bench models it.

=====================  ==========================================================
property               assumed
=====================  ==========================================================
gain law               monotone in the code, nominal 1 dB per code, codes 0 .. 63
                       (63 dB of range)
step error             every one-code step is 1 dB x (1 + g_c), abs(g_c) <= 0.10,
                       fixed per code (g = 0.10)
settling               within 48 accepted samples of ``gain_upd_o`` (9.6 us at
                       5 MS/s); ``blank_len`` = 64 covers it
ADC                    12 bits per rail, round to nearest, clip to -2048 .. 2047
=====================  ==========================================================

The bench's stage holds the old gain for 8 samples after ``gain_upd_o``,
then moves linearly in dB to the new gain over 40 samples, and draws
each g_c from its seed. The *input level* of a test is the mean power,
in dB re 1 LSB^2, that reaches the ADC at gain code 32; at code c the
ADC sees it shifted by G(c) - G(32).

Measurement error. A window's level differs from the true mean power
at the ADC by at most e = 0.25 dB: the converter's bound of 0.17 dB
(section *Energy meter and level*) plus 0.05 dB of window-to-window
fluctuation of the bench's test signal (a complex tone of seeded
frequency and phase with white noise 30 dB below it, N >= 1,024), with
margin.

For a noise-like input (an OFDM signal, white noise) the window energy
itself fluctuates, by about 3.5 / sqrt(N) relative at 3.5 standard
deviations: 0.45 dB at N = 1,024, so e = 0.62 dB. The rules below then
ask for ``dead_band`` >= 32 (2 dB) or ``decay_step`` = 1 with the
other defaults, and ``hyst`` >= 20 (1.25 dB); the targets are stated
for the bench's tone and the shipped defaults.

The law and why it cannot oscillate
-----------------------------------

With D the half dead band, H the hysteresis, a = attack_step and c =
clip_step (in dB, 1 dB per code), d = decay_step, g and e as above:

* **No overshoot on a decay.** A decay is taken only when the measured
  error is below -D (below -(D + H) when settled), so the true error is
  below -D + e; after a step of at most d(1 + g) it is below -D + e +
  d(1 + g), and the next window measures less than -D + 2e + d(1 + g).
  The rule

  .. code-block:: text

      d (1 + g) + 2 e <= 2 D          defaults: 2.2 + 0.5 = 2.7 <= 3.0 dB

  makes that at most +D: a decay is never followed by an attack or by a
  step back down on a constant, unclipped input.
* **No move once settled.** An INBAND decision taken while not settled
  (after reset, an enable edge or any step decision) uses the band +-D,
  so the true error is then within +-(D + e); every later window on the
  same unclipped input measures within +-(D + 2e), and the rule

  .. code-block:: text

      2 e <= H                        defaults: 0.5 <= 0.5 dB

  keeps that inside the settled band +-(D + H): the gain never moves
  again. Without it a true error between D - e and D + e would rest in
  band for a number of windows and then leave on one noisy window.
* **No limit cycle.** On a constant, unclipped input the changes are
  therefore zero or more steps down (attack or clip), then zero or more
  decays, then none: at most one reversal, after which the gain only
  rises, and it stops for good at the first INBAND decision or at a
  limit, at every input level. A loop at a limit with the error outside the
  band stays there (``at_min_o`` or ``at_max_o``, ``settled_o`` low)
  without moving.
* **Asymmetry.** ``attack_step`` >= ``decay_step``: the loop leaves a
  clipping or too-loud input fast and approaches from below slowly,
  without overshoot. Clipping does not wait for a window: the
  (clip_max + 1)-th clipped sample of a window steps down at once, so a
  large rise of the input costs a few blanking intervals, not windows.

Settling bound
--------------

Start: the loop is settled on a constant input (its first window in
band measured within +-D, so the true error is within +-(D + e)); the
input level steps by S dB at one sample; every gain the loop needs lies
inside the limits; hold is low.

While settled the loop moves only on a window beyond +-(D + H). A step
that leaves the true error within +-(D + H - e) therefore changes
nothing: the loop stays settled, with a measured error within +-(D + H)
and a true error within +-(D + H + e). A step that takes it beyond
+-(D + H + e) (always so for S > 2D + H + 2e, 4 dB at the defaults)
forces the first change; in between, the first change may come in any
later window, or never. After any change the loop is unsettled and
steps on every window outside +-D, exactly as without hysteresis, until
it settles with a measured error within +-D.

Each step down moves the true error by at least min(a, c)(1 - g), each
decay by at least d(1 - g); the loop stops stepping once the true error
is within +-(D - e). The first change while settled asks for more error
than the later ones, never less, so it only removes changes from the
count:

.. code-block:: text

    n_up(S)   = ceil((S + 2e) / (min(a, c) (1 - g)))
              + max(0, ceil((max(a, c) (1 + g) - 2D + 2e) / (d (1 - g))))
    n_down(S) = ceil((S + 2e) / (d (1 - g)))

gain changes at most for a rise and a fall of S dB; the second term of
n_up pays back the undershoot of the last step down. Every change comes
at most one blanking interval and one window after the previous one
(the first after the window in progress at the step, or the one after
it, when the step forces it), and one more window in band raises
``settled_o``:

.. code-block:: text

    T(S) <= (n(S) + 2) (N + blank_len) samples from the step to settled_o

When the first change is not forced, T(S) counts from the start of the
window that decides it instead of from the step.

=======  =======  ====================  =========  ====================
S (dB)   n_up     T_up (samples)        n_down     T_down (samples)
=======  =======  ====================  =========  ====================
3        4        6,528                 2          4,352
10       5        7,616                 6          8,704
20       7        9,792                 12         15,232
40       11       14,144 (2.8 ms)       23         27,200 (5.4 ms)
=======  =======  ====================  =========  ====================

Figures at the defaults (N = 1,024, blank_len = 64, D = 1.5 dB, a = c =
6 dB, d = 2 dB, g = 0.10, e = 0.25 dB, H = 0.5 dB), 5 MS/s for the
times. The hysteresis changes none of them. After a change the final
true error is within +-(D + e) = +-1.75 dB of the target; a step that
changes nothing leaves it within +-(D + H + e) = +-2.25 dB.

Targets
-------

Measured by the tests of section *Verification* with the bench's
analog stage, at the defaults and ``target_i`` = 800 (50.0 dB, a tone
33 dB above the ADC's noise floor and 16 dB below clipping):

=====  ==========================================================  ===================
name   target                                                      make target
=====  ==========================================================  ===================
T1     after a step of the input level of +-3, +-10, +-20, +-40    test-agc_loop_settle
       dB: at most n(S) gain changes, settled_o within T(S)
       samples, and the final true error within +-1.75 dB
       (+-2.25 dB when the step changed nothing)
T2     no decay is ever followed by a step down, in every step     test-agc_loop_settle
       response and on every constant input                        test-agc_loop_nocycle_a
                                                                   .. _d
T3     no gain change over 10^6 accepted samples of constant       test-agc_loop_steady
       input whose level is inside the dead band
T4     no limit cycle on constant input anywhere in the range:     test-agc_loop_nocycle_a
                                                                   .. _d (a quarter of
                                                                   the levels each)
       input levels from 0 to 100 dB in 0.5 dB steps; after
       T(40) samples no change over 100 windows, at most one
       reversal before
T5     gain_o never changes across a clock edge at which hold_i    test-agc_loop_hold
       is high; no decided window holds a sample whose frame saw
       hold
=====  ==========================================================  ===================

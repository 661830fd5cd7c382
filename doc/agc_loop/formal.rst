Proofs
======

``make formal`` runs SymbiYosys on the block's proof harnesses in
``tests/agc_loop/formal/`` together with volley_sync's. A harness
instantiates one unit (the blanking proof: the whole block), keeps its
own reference of the rules of this specification on the unit's ports,
and states each property in the one-expression form that Yosys reads
with ``read_slang``. Every input is free: the events, levels, enable,
hold, target and loads of the controller, the strobes and samples of
the whole block. Each proof starts in reset, and reset may come again
in any clock. Each is an unbounded proof by k-induction; an undecided
or timed-out proof fails the target like a failed one. ``make
formal-<proof>`` runs one; the summary line is ``formal agc_loop: N
proved, N failed; bounded checks passed: N``.

Properties
----------

===============  ======================================================  ============  =====
proof            properties                                              engine        depth
===============  ======================================================  ============  =====
agc_ctrl         gain within [gain_min, gain_max] in every clock, loads  smtbmc yices  3
                 included; no change by the loop with the hold high in
                 the decision or the commit clock, nor unless enable_i
                 was high through both and the clock before (no
                 decision at the enable edge); a change only from an
                 event two clocks before, always with a meter restart
                 in the commit clock, and a restart without a load
                 always a change; step bound: a window moves the gain
                 by at most max(acq_max_step, attack_step,
                 decay_step), a proportional decision by at most
                 acq_max_step, a clip by at most clip_step; the
                 proportional step equal to the law's rounded and
                 clamped -floor((err * acq_recip + 2^9) / 2^10) and
                 never 0; load rule: the clamped code in the next
                 clock, load_clamp_o exactly the sticky flag of
                 clamped loads (cleared by the enable edge), a meter
                 restart in the load's clock, settled_o low after it,
                 no level_o and no change from the events of the
                 load's clock and the two after; settled rule:
                 settled_o equal to a reference (set by a window in
                 the band of the current state, cleared by a clip or a
                 window beyond it, by a load and while enable_i is
                 low); gain_upd_o exactly when gain_o changed;
                 at_min_o, at_max_o; rssi_o equal to level_o minus
                 the window's gain in dB; shipped configuration
agc_ctrl_alt     the same at gain limits 8 .. 56, gain_init 20,          smtbmc yices  3
                 attack 3, decay 1, clip 5, acq_max_step 6, dead_band
                 20, hyst 10, acq_thresh 40, db_per_code 24, acq_gain
                 16 (acq_recip 43), rssi_offset 100: clamped loads,
                 a proportional maximum below the range
agc_ctrl_wide    the same at db_per_code 64, rssi_offset 1023, the       smtbmc yices  3
                 rest shipped: the largest gain in dB of the legal
                 range, where rssi_o reaches -5055
agc_blanking     the whole block, shipped configuration: a change by     smtbmc yices  4
                 the loop (a meter restart without a load) never while
                 the meter blanks; no sample measured within blank_len
                 accepted samples of a restart (a reference blanking
                 count); no change but by a load while hold_i is high;
                 gain within limits
agc_hold_m0      hold_max 0 (shipped): the effective hold is hold_i,     smtbmc yices  3
                 hold_tmo_o stays low
agc_hold_m1      the effective hold high exactly while hold_i is high    smtbmc yices  3
(_m3, _m500,     and fewer than hold_max accepted samples came under it
_m65535)         (an independent count, restarted in any clock with
                 hold_i low); hold_tmo_o set in the clock after the
                 release, sticky, cleared by the enable edge (a release
                 in that clock sets it again); hold_max 1, 3, 500,
                 65,535
===============  ======================================================  ============  =====

Step bound, hold, load and settled rules are proved on agc_ctrl at its
ports; "no change in hold" holds for the effective hold, which
agc_hold's proofs relate to ``hold_i`` (equal to it before a timeout);
"no change during blanking" needs the meter, the converter and the
controller together and is proved on the whole block. The meter's
window arithmetic and the converter's level are left to the benches
(``agc_unit_meter`` against the model's direct sums and converter).

The k-induction proofs carry strengthening invariants on the units'
own state against the harness's reference, named ``a_inv_*``: in
agc_ctrl the enable and target latches, the scaled target term, the
load history, the registered band, the change in flight (zero without
an event, bounded by the event's kind, zero under hold, disable or a
load), the gain in dB and the RSSI of the last window; in the blanking
proof the frame pipeline (the front end's pacing counter counts the
clocks of the frame in flight, the meter's stages, the converter's two
and the change in flight follow it, a counted sample in flight means
no restart since) and the blanking counter; in agc_hold the count.

Concurrent assertions
---------------------

Each property is also a concurrent assertion at the end of its unit,
run in every Verilator bench:

============  ================================================================
unit          assertions
============  ================================================================
agc_ctrl      a_within_limits, a_no_change_in_hold, a_no_change_disabled,
              a_change_from_event, a_restart_is_change, a_step_bound,
              a_acq_step_bound (never 0, within acq_max_step),
              a_acq_change_bound, a_load_sets_gain, a_load_clamp_flag,
              a_load_clamp_rise, a_load_restarts, a_load_unsettles,
              a_discard_after_load, a_settled_only_enabled,
              a_settled_kept, a_settled_rise, a_upd_when_changed,
              a_limit_flags, a_rssi_consistent
agc_loop      a_change_outside_blanking
agc_meter     a_no_count_while_blank, a_restart_blanks, a_restart_abandons
agc_hold      a_release_exact, a_tmo_on_release, a_tmo_rise_on_release,
              a_tmo_cleared
============  ================================================================

The exact value of the proportional step is checked in simulation
against the model (``agc_unit_ctrl``, the bit-true top-level runs)
rather than by a concurrent assertion.

Planted faults
--------------

Each proof was run once on a copy of the tree with one fault planted
(never in ``rtl/``); each failed:

============  ==========================================  ===========================
proof         fault                                       failed assertion
============  ==========================================  ===========================
agc_ctrl      a commit not dropped by hold                a_no_change_in_hold
                                                          (induction)
agc_ctrl_alt  the scaled target term off by one           a_inv_target_term
                                                          (induction)
agc_blanking  meter classifies no sample as blanked       a_no_count_while_blanking
agc_blanking  events discarded only in the load's clock   a_inv_delta (induction)
agc_hold_m3   release after hold_max + 1 samples          a_inv_count (induction)
============  ==========================================  ===========================

"(induction)": the fault needs more clocks than the base case covers
(a decision after an enable edge and an event, a window end after 1,024
counted samples, three accepted samples), so
the proof fails in its induction step, from a state that satisfies
every invariant.

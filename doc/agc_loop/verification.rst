Verification
============

The reference model and the tests are written from this specification
by engineers other than the designer; expected values come from the C
model, never from the design. The model is clock-stepped: per clock it
takes ``smp_valid_i``, ``smp_i_i``, ``smp_q_i``, ``enable_i``,
``hold_i``, ``target_i`` and returns every output, bit for bit and clock
for clock, following sections *Interface*, *Energy meter and level* and
*Control law*. The closed-loop benches add the analog stage and ADC of
section *Control law*, driven by ``gain_o``.

Error cases
-----------

==============================  =================================================
case                            behaviour
==============================  =================================================
strobe earlier than             discarded, ``overrun_o`` set; no measurement, no
clks_per_sample                 blanking count; pacing not restarted
full-scale sample               ``clip_o`` set, still measured; counts toward
                                clip_max
all-zero or tiny input          E < N gives level 0: the loop decays to
                                ``gain_max`` and stays (``at_max_o``); no divider
clipping at ``gain_min``        clip and attack decisions change nothing;
                                ``at_min_o`` stays high, ``settled_o`` low
hold_i stuck high               gain frozen, no window completes
enable_i low                    nothing measured or decided, ``settled_o`` low,
                                gain kept
target_i changed while enabled  ignored until the next enable edge
illegal configuration           elaboration stops with ``$error``
==============================  =================================================

Assertions in the RTL
---------------------

==========  ===============================================================
module      property
==========  ===============================================================
agc_front   accepted strobes at least clks_per_sample apart; an early
            strobe never accepted and sets overrun_o; clip_o follows a
            full-scale sample
agc_mul     a response exactly one clock after each request
agc_meter   multiplier requests only in frame cycles 1 and 2 of a counted
            sample, a product in cycles 2 and 3; no sample accepted and
            no restart while one is in the pipeline; a restart (gain
            change) only outside blanking and three clocks after an
            event; no counted sample while blanking; counts and the
            window energy (at most N * 2^23) within their bounds
agc_log     a level exactly two clocks after each event and never
            otherwise; level within 0 .. 1110; octave within the table;
            zero energy gives level 0
agc_ctrl    gain_o changes only across an edge where hold_i is low,
            enable_i and its previous value high and blanking is over (the
            meter's restart follows every change); by at most the largest
            step; always within [gain_min, gain_max]; gain_upd_o exactly
            when gain_o changed; at_min_o, at_max_o match gain_o; the
            registered band is +-D, or +-(D + H) while settled_o is high;
            without clipping, gain_o falls only when err is above the
            band and rises only when it is below; settled_o falls only on
            clipping, a window beyond the band or enable_i low
==========  ===============================================================

Tests
-----

=====================  ===============================================================
test                   what it checks
=====================  ===============================================================
agc_model_self         the model's converter against double precision on every cell
                       edge and on random E for every window size (bound 0.170 dB);
                       its meter against direct sums
agc_unit_front         strobes at 7, 15, 16, 17 clocks, continuous strobes, random
                       gaps, both rails at both extremes, enable edges, reset in
                       operation
agc_unit_meter         meter, multiplier and converter against the model: every
                       window size 64 .. 4,096, random data at full scale, blanking,
                       hold and enable pulses in every frame cycle, clip_max 0 and
                       above, restarts
agc_unit_ctrl          decisions against the model on random levels, targets and
                       configurations: dead band edges (err = +-D, +-(D + 1)) when
                       not settled and +-(D + H), +-(D + H + 1) when settled, hyst
                       0 and above, limits, hold in the decision clock, enable
                       edges
agc_top_bittrue        open loop, the whole block against the model clock for clock
                       on seeded random streams with level steps, clipping, early
                       strobes, hold and enable pulses, reset in operation, random
                       initial state
agc_loop_settle        T1, T2: closed loop, steps of +-3, +-10, +-20, +-40 dB (the
                       40 dB steps between 30 and 70 dB of input level), five seeds
                       each; prints changes and settling samples against n(S), T(S)
agc_loop_steady        T3: 10^6 accepted samples at a settled gain, input levels
                       inside the dead band (at -D + e, 0, +D - e); zero changes
agc_loop_nocycle_a     T2, T4: constant input 0 .. 100 dB in 0.5 dB steps, in four
(and _b, _c, _d)       runs of a quarter of the levels each (steps 0-50, 51-100,
                       101-150, 151-200) so that they share the cores
agc_loop_hold          T5: closed loop with volley_sync-like hold pulses (1 to 20,000
                       samples, random phase) during steps and clipping
=====================  ===============================================================

Every test prints ``TEST PASSED`` only when all its checks passed; a
figure above names the make target (``make test-<name>``) that measures
it. Tests written after this specification that fail stay in the suite
and are listed as known issues.

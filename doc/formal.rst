Proofs
======

``make formal`` runs SymbiYosys on the proof harnesses in
``tests/formal/``. A harness instantiates one unit (the engine proof:
three units and a ring of its own), keeps its own reference of the
rules of this specification on the unit's ports, and states each
property in the one-expression form that Yosys reads with
``read_slang``. Inputs are free except where an assumption below
narrows them; every assumption is the guarantee of the unit that drives
the input, proved in that unit's own harness.

Each proof prints one line (name, engine, result, seconds); the target
ends with ``formal: N proved, N failed`` and fails if any proof does. A
proof that fails, is undecided, times out or crashes counts as failed,
and so does one whose status file or log lacks PASS. ``make
formal-<proof>`` runs one proof. Outputs are in ``build/formal/``.

Properties
----------

=============  ==================================================  ==============  ==========
proof          properties                                          engine          bound
=============  ==================================================  ==============  ==========
front_cps16    accepted strobes at least clks_per_sample apart     smtbmc yices,   unbounded
               except across the arm pulse; acceptance exactly     k-induction
               the pacing rule; an early strobe is not accepted,
               not counted (the index of every accepted sample
               counts the accepted ones) and sets overrun_o;
               clip_o and overrun_o fall only after an arm pulse
               and equal the reference flags; clks_per_sample 16
front_cps255   the same at clks_per_sample 255                     smtbmc yices,   unbounded
                                                                   k-induction
cordic         an answer exactly 16 clocks after acceptance and    smtbmc yices,   unbounded
               only then, with the request's mode; a flush         k-induction
               cancels the operation in flight (no answer after a
               flush for a request before it); ready exactly when
               idle or in the answer clock, never with a flush
sync           the level two clocks after the pin; a one-clock     smtbmc yices,   unbounded
               pulse in the clock after its first high clock       k-induction
mul            response, tag and exact product one clock after     smtbmc yices,   unbounded
               every request; none after a flush or without a      k-induction
               request
ring_ram       a read returns the last sample written to its       smtbmc yices,   unbounded
               address, for any address, in the next clock; one    k-induction
               lane per write; BIST port tied off
slot_sched     one RAM access per clock (table slots of frames in  smtbmc yices,   unbounded
               flight and readout reads never meet); reads A, B,   k-induction
               C and the write at their slots with the addresses
               of section *Sample frame and slot table*; readout
               ready exactly when the next clock has no table
               slot, its read the next access and its answer one
               clock later; no two frames in one multiplier slot;
               multiplier requests exactly in slots 2 to 16, each
               with the table's accumulate command (accumulator,
               sign, load on restart frames, leaving terms only
               if n - W >= t0 or n - WR >= t0) and operands
               (masks included); frame end in cycle 18 with index
               and configuration
readout        ro_valid_o only while frozen_i; data and last       smtbmc yices,   unbounded
               stable while valid and set a clock before it        k-induction
               rises; valid rises only after ro_next_i low;
               ro_last_o exactly on byte HDR_LEN + 3 N_CAP;
               nothing after it until arm (valid, last and data
               low); ring reads one at a time, in order from the
               first captured address, never more than N_CAP
detect         legal states only; det_o only in FINE to FROZEN,    smtbmc yices,   unbounded
               cfo_valid_o only in POST and FROZEN, frozen_o       k-induction
               exactly in FROZEN; restart commands one clock
               long, their index after the last presented sample
               and less than 2^15 ahead; CORDIC requests only
               when it is ready
engine         at every result P(n) and R(n) equal the direct      smtbmc yices    unbounded
               sums of section *Restart*, and the result carries   and bitwuzla,
               its frame's configuration, on the reduced           induction in
               configuration below                                 four groups
engine_slide   a window sum one sample on is the previous sum      smtbmc yices    unbounded
               with the entering terms added and the leaving                       (no state)
               ones taken away, for any terms, windows of 2 and 4
=============  ==================================================  ==============  ==========

The k-induction proofs carry strengthening invariants on the unit's own
state (counters, pipeline, configuration, against the reference), named
``a_inv_*`` in the harness (``INV_*`` in the engine harness) and proved with
the properties.

Assumptions
-----------

===============  ==================  ================================================
assumption       harnesses           reason
===============  ==================  ================================================
reset            all                 the proof starts in reset, as the chip does;
                                     reset may come again at any clock
arm pulse        front, slot_sched,  one clock long: vs_sync's registered edge pulse
                 readout, detect,    (proof sync)
                 engine
strobes          slot_sched,         at least clks_per_sample apart except across an
                 detect, engine      arm pulse, index 0 after arm and one more a
                                     sample: the front end's guarantee (proof front)
restarts         slot_sched, engine  only after a sample since arm, one pending at a
                                     time, index ahead of the next sample and never
                                     that of the sample in its own clock: the
                                     detector's contract, it restarts on results at
                                     t0 = n + 3 (proof detect)
run_o            engine              high from the clock after the arm pulse until
                                     the freeze, then low until the next arm: the
                                     detector's run_q
thK              engine              stable after the arm pulse: the detector latches
                                     it then
frozen, header   readout             frozen_i falls only after an arm pulse, the
                                     header holds still while frozen, N_CAP <= depth:
                                     the detector
ring answers     readout             a granted read is answered two clocks later
                                     unless an arm pulse comes between: the scheduler
                                     (proof slot_sched, a_grant_answer)
results, CORDIC  detect              a result in cycle 18 of every running frame with
                                     its index and configuration; the CORDIC ready
                                     and answering as proved (proofs slot_sched,
                                     engine, cordic); the values of results and
                                     answers are free
ring addresses   ring_ram            below depth = 4096: the scheduler masks its
                                     addresses to the depth
sample range     engine              I and Q are 2-bit signed values: the reduced
                                     configuration, below
slide lemma      engine              the window sums slide as proof engine_slide
                                     proves for any terms
===============  ==================  ================================================

The ring proof runs over a proof model of the SRAM macro written from
its datasheet (one access per clock, masked write, registered read,
arbitrary contents at start), neither the simulation model nor the
PDK's.

The engine invariant
--------------------

The harness connects vs_slot_sched, vs_mul and vs_corr to a ring of its
own on a reduced configuration: short_len 2 (coarse L = W = 2, WR = 4),
fine_lag 3, fine_win 4 (WR = 4), depth 8. Strobe timing, arm pulses,
reset, the freeze, restart commands (index and configuration) and
readout reads are free within the assumptions above. I and Q are
restricted to 2-bit signed values (-2 .. 1): the proof covers which
terms enter and leave, the lags, masks, restarts, signs, loads and the
35-bit wrap-around sums, and leaves the 12-bit products to the
simulation benches (``unit_engine`` and the top-level checker, both
against direct sums).

The harness keeps a shadow shift register of the last nine samples of
the running frames (L + W of the fine configuration for the newest frame
and the one before it, zero before the arm point) and forms P and R of a
frame from the definitions of sections *Bit-true arithmetic* and
*Restart*: P over k = max(t0, n-W+1) .. n, R over
k = max(t0, n-WR+1) .. n, as window sums of the products of the shadow
at each position. A frame tracker follows the newest frame and the one
before it (context, frame cycle). The invariants, immediate assertions
over one clock, pin every register of the three units and the ring to
the shadow and that context, cycle by cycle of the slot table:

* the scheduler's stages, frame end, context, masks and leave
  conditions, sample registers, RAM requests in slots 1 to 4 (address,
  destination, write data) and no table destination outside them;
* the ring words at the lagged addresses equal to the shadow (x[n] from
  cycle 5), the read register, the operand words A, B and C;
* the multiplier's request in slots 2 to 16 (command; operands and
  product in slots 2 to 13), its response one clock later;
* each accumulator: the sum of the frame before until the newest
  frame's first product lands, then, product by product, that sum plus
  the landed terms, and from cycle 11 (R), 13 (P real) and 15 (P
  imaginary) the newest frame's direct sum.

The step from the frame before to the newest frame is the slide lemma:
the window sum one sample on equals the previous window sum with the
entering terms added and, once the window is full, the leaving ones
taken away. It is written once, in ``fv_engine_sums_pkg``, proved on free
35-bit terms for windows of 2 and 4 (proof ``engine_slide``, tasks
``slide_w2`` and ``slide_w4``), and assumed by the engine harness on its
own terms.

The invariants and properties fall into four groups: control (the
tracker, the scheduler, the ring, the multiplier), R, the real part of
P and its imaginary part. Each group is one task, proved by induction
over one clock with the other groups as its hypothesis one clock
earlier (``GOAL`` of the harness): each task's induction step is the
step of the whole set for its group, and each hypothesis at a clock is
proved by its own task's base case or step at the clock before, so the
four tasks together prove the whole set. The planted faults below show
each group failing on its own faults.

**Run** (each task of ``tests/formal/engine.sby`` through
``run_proof.sh`` as ``make formal`` runs its proofs, six in parallel on 8
cores beside other builds): ``slide_w2`` 1 s, ``slide_w4`` 27 s,
``control`` 28 s, ``sum_r`` 24 s, ``sum_pre`` 48 s, ``sum_pim`` 53 s,
all proved. The same invariants as one task (every group a goal) did
not finish (stopped after 15 minutes with yices, 9 with bitwuzla), and earlier
attempts without the per-cycle invariants did not decide either (abc
pdr 7 minutes; k-induction over 20 clocks, step undecided after 15
minutes). With 12-bit samples no group finished within 27 minutes. The
task ``bounded`` (abc bmc3, 40 clocks from reset, the properties alone,
205 s) is the check that stood in for the proof before.

Concurrent assertions
---------------------

Every property is also a concurrent assertion in the assertion section
of its unit (for the engine, a check at every result in the benches),
run in every Verilator bench:

=============  ================================================================
unit           assertions
=============  ================================================================
vs_front       a_accept_spacing, a_early_discarded, a_timely_accepted,
               a_index_sequence, a_clip_sticky, a_overrun_sticky, a_arm_clears
vs_cordic      a_rsp_when_due, a_rsp_only_due (a flush clears the answer due),
               a_req_only_idle, a_rsp_one_clock
vs_sync        a_rise_after_edge, a_rise_on_every_edge, a_rise_one_clock
vs_mul         a_rsp_follows_req, a_no_rsp_without_req, a_tag_only_with_rsp
vs_ring_ram    a_addr_in_range, a_read_xor_write, a_write_mask_one_lane,
               a_rsp_after_read (read data: unit_ring_ram against its own
               model)
vs_slot_sched  a_one_ram_source, a_frame_spacing, a_grant_free_slot,
               a_grant_drives_ram, a_grant_answers, a_mul_only_in_slots,
               a_mul_slot_tag, a_mul_slot_leave, a_e_operand, a_frame_end_runs
vs_readout     a_valid_only_frozen, a_data_stable_while_valid,
               a_valid_rise_after_data, a_last_on_final_byte,
               a_silent_after_last, a_stream_len, a_one_read_at_a_time
vs_detect      a_state_legal, a_det_states, a_cfo_valid_states, a_frozen_state,
               a_restart_one_clock, a_restart_future, a_cordic_req_ready
engine         no concurrent assertion: the top-level checker compares P and R
               with the model's direct sums at every result of every top-level
               test, and unit_engine with its own direct sums
=============  ================================================================

Planted faults
--------------

Each proof was run once on a copy of the tree with one fault planted
(never in ``rtl/``); each failed:

============  ======================================  ==============================
proof         fault                                   failed assertion
============  ======================================  ==============================
front_cps16   a strobe one clock early accepted       a_accept_rule,
                                                      a_accept_spacing,
                                                      a_early_discarded
front_cps16   overrun_q not sticky                    a_overrun_sticky,
                                                      a_overrun_value
cordic        a flush keeps the answer of the         a_inv_rsp_valid
              cancelled operation
sync          pulse from the first synchronizer       a_rise_on_edge
              stage
mul           flush ignored                           a_rsp_follows_req
ring_ram      lane select from address bit 1          a_read_returns_written
slot_sched    readout ready in RAM slot 4             a_ready_in_free_slots
slot_sched    R's leaving terms on P's condition      a_mul_command (induction)
readout       valid raised without waiting for        a_valid_rise_next_low
              ro_next_i low
readout       ro_last_o one sample early              a_inv_bytes (induction)
detect        t0 = n + 1 instead of n + 3             a_restart_future (induction)
engine        x[n-L] never masked                     the scheduler's context
                                                      (control; induction); P
                                                      (bounded)
engine        a subtraction without its carry in      R, P real and imaginary
                                                      parts (sum_r, sum_pre,
                                                      sum_pim; induction); P's
                                                      imaginary part (bounded)
engine_slide  leaving terms only once n - W > t0      a_slide
============  ======================================  ==============================

"(induction)": the fault shows only after more clocks than the base
case covers (a restart decision needs at least 128 samples, the last
byte of a readout at least 33 handshakes), so the proof fails in its
induction step, from a state that satisfies every invariant.

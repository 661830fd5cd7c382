Proofs
======

``make formal`` runs SymbiYosys on the proof harnesses of this block in
``tests/fft_framer/formal/`` beside volley_sync's. A harness instantiates
one unit (the framer's: the framer with the front end and the loader that
feed it), keeps its own reference of the rules of this specification on
the unit's ports and states each property in the one-expression form
that Yosys reads with ``read_slang``. Inputs are free except where an
assumption below narrows them; every assumption is the guarantee of the
unit that drives the input, proved in that unit's own harness, or the
contract of section *Units and ports*.

Every proof is unbounded: k-induction with smtbmc and yices at depth 4,
with strengthening invariants on the unit's own state against the
harness's reference (named ``a_inv_*``), proved with the properties. A
proof that fails, is undecided, times out or crashes fails the target.
``make formal-<proof>`` runs one; outputs are in ``build/formal/``.
Measured with ``make formal-<proof>`` on a loaded machine (8 cores, load
about 30): ff_engine 5 to 41 s, ff_out 4 to 21 s, ff_derot 3 to 10 s, each
ff_framer task 31 to 107 s.

Properties
----------

===================  ======================================================  ==========
proof                properties                                              bound
===================  ======================================================  ==========
ff_engine            *one owner per bank port*: each clock at most one       unbounded,
                     phase claims a bank (the load the bank of its value's   k-induction
                     address in the load pointer's buffer, the transform
                     both banks of the transform pointer's buffer, the
                     unload the bank of its bin in the unload pointer's
                     buffer), and the bank's request in the next clock is
                     exactly its owner's (write, read, the transform's
                     read or write); *each buffer in exactly one phase*,
                     each sequence only on a buffer in its own phase (load
                     on EMPTY or LOAD, transform on FULL or XFORM, unload
                     on DONE or UNLOAD); *load handshake*: every value with
                     ``valid`` taken (no back pressure), ``ld_ready_o``
                     high exactly while the load pointer's buffer is EMPTY,
                     held until ``first`` is taken, low the clock after it,
                     the buffer FULL after its 512th value; *unload
                     handshake*: a value on ``fout_o`` not taken is held,
                     bins 0 .. 511 in order, ``last`` on bin 511, exponent
                     and meta constant through a window, values only from
                     the buffer in UNLOAD; *no partial window*: a buffer in
                     UNLOAD stays there until its bin 511 is taken, abandon
                     or not; *the abandon rule*: in the abandon clock no
                     value taken, no access of the load or the transform
                     formed and no unload started; from the next clock
                     every buffer not unloading EMPTY, the transform
                     stopped, ``ld_ready_o`` high, the load and transform
                     pointers at the buffer that is not unloading (the
                     unload pointer's if none is); ``abandon_bufs_o`` the
                     number of buffers in FULL, XFORM or DONE
ff_out               *the output hold rule*: a value on the ports not taken  unbounded,
                     holds every ``out_*_o``; every value taken from the     k-induction
                     engine reaches the ports once and in order, and only
                     those; *whole windows at the ports*: bins in order,
                     ``out_last_o`` on bin 511, kind, index, exponent and
                     inverse constant through a window; ``fout_ready_o``
                     high exactly while the skid entry is free; every
                     sticky flag set by its event and cleared by
                     ``clr_i`` (an event in the ``clr_i`` clock kept),
                     the abandon flag for n > 0; every count one per event
                     and the abandon count n per abandon event (0 .. 3 as
                     the inputs allow), saturating at 255; ``busy_o``
ff_derot             ``ld_o`` is ``rot_i`` exactly DEROT_LAT clocks later,   unbounded,
                     with ``first``, ``last`` and meta, unless an abandon    k-induction
                     came in the clock it entered or one of the three
                     after; ``last_o`` is ``ld_o``'s valid last
ff_framer_cp128      *the window geometry*: a reference window starts at     unbounded,
                     s0 - 1536 - cp_len - b (copy 0) or 512 later (copy 1);  k-induction
                     the first window of a list is reference 0, reference
                     1 or payload 1 by ``ref_windows_i`` (3 acts as 2), at
                     its place against s0; each advance moves reference 0
                     to reference 1 (start + 512), reference 1 to payload 1
                     and payload k to payload k + 1 (start + 512 + cp_len);
                     the window sent with ``win_o`` is the pending one; the
                     first window's phase is -cfo d mod 2^25 (cp128 and cp0
                     only, below); *load handshake*: ``win_o`` only for a
                     ready and present window with D <= 2032, while
                     ``ld_ready_i`` is high and the loader idle, in LOAD,
                     one load at a time; a drop only of a window too old;
                     *the abandon rule*: ``abandon_o`` exactly in the clock
                     after every pulse, ``abandon_load_o`` exactly when the
                     framer was in LOAD in the pulse clock without
                     ``ld_last_i``, every pulse to WAIT with no command in
                     the abandon clock, the restart event for a pulse
                     outside IDLE; *both references in every state*: the
                     first window of a pulse (no other pulse in the two
                     clocks after it) is decided two clocks after it and,
                     with the ring full, sent; ``ld_last_i`` only in LOAD
                     or the abandon clock; *the loader*: every accepted
                     sample written in its cycle 1 at its address, a write
                     only then, never two reads in a row, reads that walk
                     the commanded window from its first sample, 512
                     samples to the derotator with ``first`` and ``last``
                     on the first and the 512th and the phase stepped by
                     -cfo, none outside a window, after an abandon the
                     loader idle, its FIFO empty, nothing sent, no read on
                     the port and the answer of a read in the abandon clock
                     dropped; ``wr_idx_o`` and ``fill_o``; cp_len 128,
                     cp_backoff 8
ff_framer_cp487      the same at cp_len 487, cp_backoff 8 (cp_len + b =      unbounded,
                     495, reference 0 decided at D = 2031 or 2032)           k-induction
ff_framer_cp495_bo0  the same at cp_len 495, cp_backoff 0 (cp_len + b =      unbounded,
                     495)                                                    k-induction
ff_framer_cp0        the same at cp_len 0 (no back-off)                      unbounded,
                                                                             k-induction
===================  ======================================================  ==========

The payload geometry is proved as the list's recurrence, the first
window at its place and every advance by one symbol period, not as the
closed form s0 - 512 - b + (k - 1)(512 + cp_len): that closed form needs
a multiplication by the symbol period in the invariant, whose
bit-level identity (k + 1) P = k P + P the solver did not close within
ten minutes at cp_len 487. By induction over the windows of a list the
recurrence gives the closed form, and the RTL's ``a_window_geometry``
checks the closed form in every bench. For the same reason the first
window's phase is proved only at cp_len 128 and 0 (tasks that define
``FV_PHASE``); at 487 and 495 the product with cp_len - b did not close
within ten minutes, and ``a_first_window_phase`` and the benches check
it.

The harnesses state their own window starts from section *Windows*
(not from ``ff_pkg``'s functions) and their own phase arithmetic.

Assumptions
-----------

=================  ============  ====================================================
assumption         harness       reason
=================  ============  ====================================================
reset              all           the proof starts in reset, as the chip does; reset
                                 may come again at any clock
load port          ff_engine     a window's ``first`` only while ``ld_ready_o`` is
                                 high, then 512 values in order with gaps, ``last``
                                 on the 512th, nothing after an abandon but a new
                                 ``first``; in the abandon clock ``ld_i`` is free:
                                 the framer (``win_o`` only while ``ld_ready_i``,
                                 proof ff_framer), the loader (512 samples, first
                                 and last, proof ff_framer) and the derotator
                                 (proof ff_derot)
butterfly class    ff_engine     ``bf_cls_i`` is 0, 1 or 2: ff_fft_bfly's class
                                 function; the butterfly's values are free
engine stream      ff_out        ``fout_o`` held while not taken, bins in order with
                                 ``last`` on bin 511, exponent and meta constant
                                 through a window (proof ff_engine)
ring answers       ff_framer     a read is answered in the next clock, with any
                                 data (ff_ring_ram; the data: ``ff_unit_ring``)
derotator          ff_framer     ``ld_last_i`` is the loader's ``last`` DEROT_LAT
                                 clocks later, cleared by an abandon (proof
                                 ff_derot)
ld_ready           ff_framer     high in the clock after an abandon (proof
                                 ff_engine, ``a_abandon_empties``); free otherwise
=================  ============  ====================================================

No harness narrows the samples, the strobes (the front end's pacing is
in the framer's harness), the pulse, the offset, the settings, the
consumer's ready or ``clr_i``.

Concurrent assertions
---------------------

Every property is also a concurrent assertion at the end of its unit,
run in every Verilator bench of the block:

==============  ================================================================
unit            assertions
==============  ================================================================
ff_fft_ctrl     a_bank_one_owner, a_bank_request_owner, a_state_legal,
                a_buffer_one_phase_ld_xf, a_buffer_one_phase_ld_ul,
                a_buffer_one_phase_xf_ul, a_load_taken, a_first_when_ready,
                a_ready_is_free, a_ready_held, a_ready_falls_after_first,
                a_last_is_512th, a_full_after_last, a_fout_hold,
                a_fout_bins_in_order, a_pop_in_unload, a_unload_whole,
                a_one_unloading, a_abandon_no_new_work, a_abandon_empties,
                a_abandon_stops_transform, a_abandon_pointers,
                a_abandon_bufs_exact
ff_fft          a_fout_last_on_bin, a_no_output_when_idle
ff_out          a_hold_while_stalled, a_stream_exact, a_bins_in_order,
                a_last_on_final_bin, a_window_meta_constant, a_flags_rule,
                a_counts_rule, a_abandon_counted, a_abandon_saturates,
                a_abandon_flag, a_busy_rule
ff_derot        a_latency, a_no_spurious, a_flushed, a_window_length,
                a_meta_follows
ff_framer       a_state_legal, a_window_geometry (the closed form),
                a_first_window_kind, a_first_window_phase, a_win_when_free,
                a_win_ready_present, a_one_load_at_a_time, a_drop_not_present,
                a_pulse_to_wait, a_abandon_only_after_pulse,
                a_abandon_load_counted, a_no_command_after_pulse,
                a_restart_rule, a_last_only_in_load
ff_loader       a_write_in_cycle_1, a_write_address, a_write_only_sample,
                a_no_read_after_read, a_read_address, a_win_when_idle,
                a_rot_sequence, a_first_last_once, a_abandon_stops,
                a_abandoned_answer_dropped, a_written_index
fft_framer      a_abandon_frees, a_first_window_decided, a_first_window_sent
                (with the ring full: never dropped)
==============  ================================================================

Planted faults
--------------

Each proof was run once on a copy of the tree with one fault planted
(never in ``rtl/``); each failed:

==================  ================================================  ===========================
proof               fault                                             failed assertion
==================  ================================================  ===========================
ff_engine           a DONE buffer starts its unload in the abandon    a_abandon_no_work
                    clock                                             (induction)
ff_engine           after an abandon the pointers always at the       a_abandon_pointers
                    buffer after the unload pointer's
ff_engine           a load value taken in the abandon clock           a_abandon_no_work
ff_engine           an abandon empties a DONE buffer's neighbour in   a_unload_whole,
                    UNLOAD instead of the DONE one                    a_out_from_unload,
                                                                      a_abandon_pointers
                                                                      (induction)
ff_engine           the transform's second bank request in the load   a_bank_request
                    pointer's buffer                                  (induction)
ff_out              ``fout_ready_o`` tied high (no skid protection)   a_ready_registered
                                                                      (induction)
ff_out              the abandoned load not counted                    a_counts, a_flags
ff_derot            an abandon does not clear ``last``                a_latency, a_last_o
                                                                      (induction)
ff_framer_cp128     ``abandon_load_o`` also for a load whose last     a_abandon_load
                    value came in the pulse clock                     (induction)
ff_framer_cp487     the deadline one sample late (D <= 2033)          a_win_ready_free
                                                                      (induction)
ff_framer_cp128     a read formed in a clock with a sample write      a_inv_loader (induction)
ff_framer_cp128     reference 0 one sample late                       a_reference_geometry,
                                                                      a_first_window
                                                                      (induction)
ff_framer_cp128     the answer of a read in the abandon clock pushed  a_abandon_answer_dropped
                                                                      (induction)
ff_framer_cp128     a window started in the clock after the pulse     a_win_is_pending
                    (before the first window is formed)               (induction)
==================  ================================================  ===========================

"(induction)": the fault needs more clocks from reset than the base case
covers (a load of 512 values, a transform of 4,662 clocks), so the proof
fails in its induction step, from a state that satisfies every
invariant.

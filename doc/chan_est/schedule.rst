Schedule
========

The stream path is a pipeline of eight stages, S0 to S7, that every
value of every window passes, one value per clock. The RAM port and the
eight multipliers belong to fixed stages; the load port takes the
resources in clocks the stream leaves free, by fixed rules. Everything
below is exact to the clock; the reference model follows it.

Pipeline
--------

A stage is the register an item occupies during one clock; in that
clock the logic after the register works on it.

=====  ==================================  ==============================================
stage  register                            work in the clock
=====  ==================================  ==============================================
S0     input stage head (ce_in)            the sequencer classifies the value, forms its
                                           item and its RAM request
S1     item and RAM request register       the access executes on the macro's pins
       (ce_seq)                            (a write of the copy half, or a read)
S2     item (ce_est)                       the macro drives the word read (clock-to-out)
S3     the macro's word, captured with no  entry decode and mask, alignment of X0 and
       logic, and the item                 X1, C_O, D; the multipliers' operands formed
S4     multiplier operand registers        eight products
S5     product registers                   P = C_O x q (two adds); quality sums updated
                                           at the end of the clock
S6     P (or the payload value)            Ĥ rounded and shifted; the output value
S7     output stage head (ce_out)          on the ``out_*`` ports
=====  ==================================  ==============================================

Advance. The output stage is a two-entry skid buffer (head S7 and one
skid entry, as in fft_framer's output stage). *adv* is a flop: high
while the skid entry is empty. In a clock with adv high every stage
S0 .. S6 passes its item on (S6's output value enters the output
stage: into the head if the head is empty or taken in that clock, else
into the skid entry). In a clock with adv low nothing in S0 .. S6
moves: no value is taken from S0, no RAM access executes, no
multiplier or product register loads, no sum changes. The skid entry
fills at the end of a clock in which the head is not taken and S6
delivers, and empties (into the head) at the end of a clock in which
the head is taken: adv is low from the clock after the first until the
clock after the second, and the pipeline holds, whole, meanwhile.

Input stage. The same two-entry structure: ``in_ready_o`` (a flop) is
high while its skid entry is empty, and low in reset and in the first
clock after it; S0 is its head. S0's value is *taken* in a
clock with adv high unless the sequencer holds it for a replay
(section *Errors*). A value taken at the input port in clock t is in
S0 in t + 1 and, with every clock advancing, on the output ports in
t + 8 (PIPE_LAT).

``busy_o`` is a flop: high in the clock after one in which the input
stage, any of S1 .. S6 or the output stage holds a value (a STORE item
counts in S1 only), or a replay runs.

An estimate item also carries the *unswept* bit, set when the item is
issued (in S0, or the replay's issue clock) if the table is being
swept and its bin is at or above the sweep pointer (the number of
sweep writes granted so far); such a bin reads as unloaded, whatever
the RAM holds. Since every granted write has executed before the
item's read, the bit only matters for words the sweep has not reached.

The sweep state an estimate reads is the one standing after its
opening clock, held until its last bin is issued, so that the whole
estimate sees one table (section *Errors*, "Load during a frame"):

==========================  ==============================================
clear taken in clock        the estimate's bins
==========================  ==============================================
before the opening clock    unswept from the pointer reached at the
                            opening (the pass then holds the sweep's
                            writes, so the pointer stands still)
the opening clock           every bin unswept, bin 0 included (the
                            sweep state after that clock: pointer 0)
after the opening clock     untouched: the held state still applies; the
                            sweep runs after the pass and the next
                            estimate sees the cleared table
==========================  ==============================================

The sequencer holds the state in two registers written in the opening
clock from the loader's sweep flag and pointer, or (sweeping, 0) if
the loader takes a clear in that clock.

What an item does in each stage, by operation:

======  =========================  ===========  ==========================  ================
op      S1 (RAM)                   S3           S4, S5 (multipliers)        S6, S7 (output)
======  =========================  ===========  ==========================  ================
NONE    dropped at S0 (no item)    --           --                          --
STORE   write copy half of word    --           --                          -- (consumed)
        bin: {Q, I} of the value
EST2    read word bin              X0 from the  M0 .. M3: C_O x q;          Ĥ, estimate kind
                                   word, X1     M4, M5: D^2; M6, M7:
                                   from item    X1a x X0a; sums
EST1    read word bin              X = X1 from  M0 .. M3                    Ĥ, estimate kind
                                   item
EST1R   read word bin              X = X0 from  M0 .. M3                    Ĥ, estimate kind
                                   the word
PASS    none (the port is free)    --           --                          value unchanged
======  =========================  ===========  ==========================  ================

RAM port
--------

One single-port RM_IHPSG13_1P_512x64_c2_bm_bist, one access per clock,
word = bin:

.. code-block:: text

   bits 63 .. 32   table half: the entry of bin k (ce_ent_t)
   bits 31 .. 0    copy half:  X0,k of reference window 0, {Q[15:0], I[15:0]}

A write sets the bit mask of its half only; a read returns the whole
word in the clock after it executes (``rsp_o``, with the owner of the
read). BIST ports inactive, A_DLY = 1, write-through never used. The
macro's address, data, mask and enables come from the request register
(S1); ``A_MEN`` is the request's valid and adv (one gate). Its output
goes into the S3 register with no logic in between (6.48 ns
clock-to-out at the slow corner).

The request register is loaded at the end of every clock with adv
high, with the first of:

1. the stream's request, if S0's value is taken as STORE, EST2 or EST1,
   or a replay bin is issued (EST1R);
2. the loader's pending read;
3. the loader's pending write, unless an estimate pass is running
   (``est_pass``, below);
4. nothing.

In a clock with adv low it holds, and its request executes in the next
clock with adv high. So a loader request granted at the end of clock c
executes in the first clock after c with adv high, and nothing can
execute before it.

``est_pass`` is a flop: set at the end of the clock in which an
estimate window (EST2, EST1) opens or a replay starts, cleared at the
end of the clock in which its last bin is issued. While it is set the
table does not change. The writes before an estimate's opening clock
have all executed by the end of that clock (the opening clock itself
carries the stream's request), so an estimate sees the table as it
stands after its opening clock, and the table status (count,
completeness, fmin) it reads in that clock is that table's.

Ports per clock, by window (one value per clock):

====================  ==================  ==============================================
window in S0          RAM port            free for the loader
====================  ==================  ==============================================
reference 0           write, every value  no (reads and writes wait for a gap)
reference 1, replay   read, every value   no; writes also wait for the end of the pass
payload               --                  every clock (reads and writes)
no value              --                  every clock
====================  ==================  ==============================================

Multipliers
-----------

Nine signed multipliers (``ce_mul``); M0 .. M7 with operand registers
in S4 and product registers in S5, each used at most once per clock:

=====  ==============  ==============  =============================================
name   unit            operands        products of
=====  ==============  ==============  =============================================
M0     ce_est          17 x 14         C_O.re x qi   (every estimate item)
M1     ce_est          17 x 14         C_O.im x qq
M2     ce_est          17 x 14         C_O.re x qq
M3     ce_est          17 x 14         C_O.im x qi
M4     ce_qual         17 x 17         D.re^2 (EST2 items), or a^2 of the loader
M5     ce_qual         17 x 17         D.im^2 (EST2 items), or b^2 of the loader
M6     ce_qual         16 x 16         X1a.re x X0a.re (EST2 items)
M7     ce_qual         16 x 16         X1a.im x X0a.im (EST2 items)
M8     ce_qual         28 x 14         (SX >> 14) x h, once per two-copy estimate
                                       (clock A + 1 of the quality sequence)
=====  ==============  ==============  =============================================

M8 is outside the stream stages: its operands are the SX sum and the
estimate's h, both registers, and its product register loads in one
clock of the quality sequence, stalled or not.

The loader's squares (``|C_R,k|^2 = a^2 + b^2``) enter M4 and M5 at the
end of a clock with adv high in which S3 holds no EST2 item; they are in
the S5 product registers, tagged as the loader's, from the next clock
with adv high on. A two-copy estimate thus always owns M4 and M5, and
the loader waits at most one reference window.

Load port
---------

``ld_ready_o`` is a flop, high only in the loader's IDLE state. A
transfer is taken in a clock t where ``ld_valid_i`` and ``ld_ready_o``
are both high; ``ld_ready_o`` is low from t + 1.

================  ==========================================================================
state             behaviour
================  ==========================================================================
SWEEP             after reset and after a clear: one pending write of the unloaded code per
                  bin, bins 0, 1, ..., 511 in order; the sweep pointer counts the granted
                  writes; after bin 511's write is granted, IDLE
IDLE              ``ld_ready_o`` high. A clear transfer: count = 0, fmin = 15, pointer = 0,
                  SWEEP. A value transfer: a, b and the bin latched, ISSUE
ISSUE             the read of the bin's word is pending and, unless a = b = 0, the squares;
                  each is granted by its rule above; WAIT once both are granted
WAIT              the old entry is captured in the clock its response arrives and, unless
                  zero, the squares in the clock they are first in S5 (N = a^2 + b^2
                  registered), whether that clock is still in ISSUE or already in WAIT;
                  at the end of the clock in WAIT in which both are captured: WRITE for a
                  zero entry, else NORM
NORM              one clock: the divider's start clock (normalization); then DIV
DIV               until the divider's done clock (DIV_CLKS = 30 clocks after start),
                  then WRITE
WRITE             the write of the entry (active code, or the zero code) is pending, from
                  the divider's done clock on; at the end of the clock it is granted:
                  count + 1 if the old entry was unloaded (zero quotients, f != 0), fmin =
                  min(fmin, f) for an active entry, ``ld_ready_o`` high (IDLE)
================  ==========================================================================

With no contention (the stream leaves the port and M4, M5 free, adv
high), a value transfer in clock t runs:

======  ===============================================================
clock   loader
======  ===============================================================
t       transfer taken
t + 1   ISSUE: read and squares granted
t + 2   the read executes; M4, M5 multiply
t + 3   old entry and squares captured; N registered
t + 4   NORM: divider start, normalization registered
t + 5   divider: 14 iterations for q_i (t + 5 .. t + 18), 14 for q_q
        (t + 19 .. t + 32), rounding (t + 33)
t + 34  done; WRITE: the write granted; count, fmin, ``ld_ready_o``
        registered
t + 35  ``ld_ready_o`` high, ``tbl_count_o`` updated; the write
        executes; the next transfer may be taken (LD_CLKS = 35)
======  ===============================================================

A zero entry (a = b = 0): ISSUE in t + 1, the old entry in t + 3, WRITE
in t + 4, ``ld_ready_o`` high in t + 5 (LD_ZERO_CLKS = 5). A clear in
clock t: SWEEP from t + 1, a write granted in each clock t + 1 .. t + 512,
``ld_ready_o`` high in t + 513. After reset the sweep's writes are
granted in the first 512 clocks after reset is released.

``ld_busy_o`` is the inverse of ``ld_ready_o``. A full table of 512
non-zero entries, offered in every clock that ``ld_ready_o`` is high,
loads in 512 x 35 = **17,920 clocks** (224 us) after the sweep when the
block sees no reference window meanwhile. Each reference window delays
a pending loader access by at most its 512 clocks, and a pass delays a
pending write by at most its 512 clocks; a consumer that holds the
output (adv low) holds the loader's waits as well.

Quality sequence
----------------

Let A be the clock with adv high in which the last bin of a two-copy
estimate is in S5 (its products enter the sums at the end of A). Then,
in clocks the stream's stall does not touch:

=====  ===============================================================
clock  quality unit
=====  ===============================================================
A + 1  SX into the log converter's first stage (ce_log); M8 forms
       (SX >> 14) x h
A + 2  n into the first stage; SN_c formed from SN and M8's product
       (section *Bit-true arithmetic*) and registered
A + 3  SN_c into the first stage; LG(SX) registered
A + 4  LG(n) registered
A + 5  LG(SN_c) from the converter; the outputs formed and registered
A + 6  ``q_valid_o`` high, ``q_*`` hold the new values (Q_LAT = 6)
=====  ===============================================================

n goes through the converter before SN_c so that the product and the
subtraction each have a clock of their own. The sums restart with the
first bin of each two-copy estimate; the next such estimate is at
least 1,024 values later, so the sequence never overlaps itself.

Frame offset
------------

The h of the correction (section *Bit-true arithmetic*, the framer's
share of D) passes three registers; the first two are 0 after reset,
the third is always loaded before it is read:

==========  ===========================================================
register    loaded at the end of
==========  ===========================================================
pending h   a clock with ``sym_start_i`` and ``enable_i`` high (ce_ofs):
            h of ``cfo_i`` if ``cfo_valid_i`` is high, else 0
frame h     the clock in which a reference window 0 opens (op STORE,
            ce_ofs): the pending h standing in that clock, so a pulse in
            the opening clock itself counts for the next opening
estimate h  the clock with adv high in which a two-copy estimate's first
            bin enters the sums (ce_qual, with the common exponent): the
            frame h
==========  ===========================================================

The frame h cannot change between its reference window 0's opening and
the estimate's first bin in S5: no other window opens meanwhile. The
estimate h is held through the quality sequence, while the next
frame's reference window 0 may already have opened.

Throughput and latency
----------------------

* One value per clock in every window kind: a window of 512 values
  passes in 512 clocks, against the framer's one window per 4,662
  clocks sustained (its transform) and its unload of one bin per clock.
  The block keeps up indefinitely and never delays the framer while its
  own consumer takes every value: the framer then sees a consumer that
  is always ready, and its own deadline rules (fft_framer, sections
  *Framing* and *Performance*) hold unchanged.
* The replay (a frame that lost reference window 1, section *Errors*)
  holds the framer's payload window 512 clocks at S0. The framer drops a
  waiting window only after thousands of clocks (a real-time payload
  window survives 24,336 clocks of stall, fft_framer section
  *Performance*); the replay costs the framer no window.
* Estimate latency: bin k of the estimate is on ``out_*`` 8 clocks
  after bin k of reference window 1 is taken (PIPE_LAT), its last bin 8
  clocks after reference window 1's last; the quality strobe 12 clocks
  after it (6 to S5, Q_LAT = 6).
* Table load time: 17,920 clocks for 512 non-zero entries, plus 513 for
  a clear (512 after reset).

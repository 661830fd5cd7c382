Windows, frames and errors
==========================

Opening a window
----------------

The sequencer looks at windows, not at values. A window *opens* in the
clock (adv high, no replay running) in which its first value, bin 0,
is in S0 and no window is open; it closes when its value with
``last`` is taken. A value with bin != 0 while no window is open (a
stream that arrives cut) is taken and dropped (op NONE).

Each opening reads the window's kind and index, ``ref_windows_i``
(3 acts as 2, call it nref) and the frame state F, and decides the
window's operation, its events and the next F. m is the index of the
last payload window of the current frame (0 after an estimate), E0 the
exponent of the stored reference window 0. For a payload window of
index n, delta = (n - m) mod 2^16, and the window *continues the
frame* if 1 <= delta < 2^15 (NEW_FRAME_DELTA).

=====================  ===========  ==============================  ========================  ========
window (kind, index)   F            operation                       events                    next F
=====================  ===========  ==============================  ========================  ========
reference, 0           F_REF0       STORE; E0 latched (the older    missing + 1               F_REF0
                                    window 0 is replaced)
reference, 0           other        STORE; E0 latched                --                        F_REF0
reference, != 0        F_REF0       EST2: two-copy estimate         incomplete if the table   F_EST,
                                                                    is not complete           m = 0
reference, != 0        other        EST1: estimate from this        single; missing + 1 if    F_EST,
                                    window alone                    nref = 2; incomplete      m = 0
payload, n             F_REF0       replay (EST1R: estimate from    single; missing +         F_EST,
                                    window 0 alone, 512 clocks),    ((n - 1) mod 2^16) + 1;   m = n
                                    then PASS                       incomplete
payload, n             F_EST        PASS, continues the frame       missing + delta - 1       F_EST,
                                                                                              m = n
payload, n             F_EST,       PASS, a new frame whose         noest; missing + nref +   F_NOEST,
                       F_NOEST      references are all missing      ((n - 1) mod 2^16)        m = n
                                    (does not continue)
payload, n             F_NOEST      PASS, continues the frame       noest; missing +          F_NOEST,
                                                                    delta - 1                 m = n
payload, n             F_NONE       PASS                            noest                     F_NOEST,
                                                                                              m = n
=====================  ===========  ==============================  ========================  ========

"incomplete" is an event only when ``tbl_complete_o`` is low in the
opening clock. An index of a reference window other than 0 is copy 1
(the framer sends 0 and 1 only).

The estimate window of an opening, its meta:

* kind: estimate (2);
* index: bits 1 .. 0 the copies used (2 for EST2, 1 for EST1, EST1R),
  bit 2 = the table was incomplete in the opening clock, others 0;
* exponent: E_H = Ec + 1 - fmin, with Ec = max(E0, E1) for EST2, E1
  for EST1, E0 for EST1R, and fmin the table's at the opening.

A clear taken in the opening clock itself masks every bin of that
estimate; its exponent is then free (still formed from the fmin before
the clear, it scales only zeros), and its incomplete bit follows
``tbl_complete_o`` in that clock, before the clear.

A replay: in the opening clock of the payload window (F_REF0), the
sequencer issues replay bin 0 into S1 instead of taking the payload
value; bins 1 .. 511 follow in the next clocks with adv high; the
payload window is open from its opening clock with op PASS, and its
bin 0 is taken in the first clock with adv high after bin 511 was
issued. Reference window 0 is read back from the copy half with its
table entries in the same accesses; the copy half is not written
meanwhile (the payload waits in S0).

Frame, estimate pass
--------------------

* ``est_pass``: from the end of an EST2 or EST1 opening (or the start
  of a replay) to the end of the clock its last bin is issued.
* *During a frame* (the load rule below): F = F_REF0 or ``est_pass``
  high, that is from the end of the opening clock of the frame's first
  reference window to the end of the clock in which the estimate's
  last bin is issued.

Load during a frame: the rule
-----------------------------

A load transfer (a value or a clear) is accepted during a frame like
at any other time; the table does not change under an estimate (the
writes wait while ``est_pass`` is high, section *Schedule*), so every
estimate is made from one table, the one standing after its opening
clock, and a host that reloads while frames run changes the table
between two estimates, never inside one. The transfer raises the
*ldframe* event: the host learns that its table changed while a frame
was in progress, so the frame's estimate may come from the old table
(if the transfer came after the opening) or the frame's two reference
copies straddle the change. A host that wants a frame from a complete
new table clears, reloads all 512 bins, and waits for
``tbl_complete_o``; every estimate in between is flagged incomplete.

Why not back-pressure the load port during a frame: a frame's start
is known only at its first reference window, and a lone reference
window 0 whose frame never continues would hold the port for ever.

Events, flags and counts
------------------------

======================  =============================================  ==============  =================
event                   cause                                          flag            count (sat. 255)
======================  =============================================  ==============  =================
noest                   a payload window opens without an estimate     ``noest_o``     ``noest_cnt_o``
                        of its frame (table above); it is passed
                        through unchanged
single                  an estimate from one reference window (EST1,   ``single_o``    ``single_cnt_o``
                        EST1R)
incomplete              an estimate opens while fewer than 512 bins    ``incomplete_   ``incomplete_
                        are loaded since the last clear                o``             cnt_o``
ldframe                 a load transfer (value or clear) taken         ``ldframe_o``   ``ldframe_cnt_o``
                        during a frame
missing                 windows of the sequence reference 0,           ``missing_o``   ``missing_cnt_o``
                        reference 1, payload 1, 2, ... found missing   (if the number  (adds the number,
                        at an opening (table above): the framer's      is > 0)         saturating)
                        drops and abandoned windows
======================  =============================================  ==============  =================

Timing: an opening in clock T raises its events in T + 1 (registered
in the sequencer); a load transfer in clock t raises ldframe in t + 1
(registered in the loader); the output stage sets the flag and adds
to the count at the end of that clock, so flags and counts change in
T + 2 and t + 2. ``clr_i`` in clock c clears every flag and count at the
end of c; an event in c is kept (its flag set, its count = its number,
saturated). Reset clears them.

What is and is not counted as missing: the windows between two
openings of the same frame that the sequence expects (references per
nref; payload indices in steps of 1); the reference window 1 of an
older window 0 replaced by a new one; the references and earlier
payloads of a frame that starts with a payload. Not counted: the
payload windows after the last one seen of a frame (the block does not
know the frame's length), and a frame lost whole.

Other cases
-----------

=======================================  ==============================================
case                                     behaviour
=======================================  ==============================================
payload before any estimate (after       passed through unchanged, noest
reset, or ``ref_windows_i`` = 0)
zero reference value                     the bin is unused: masked in every estimate,
                                         Ĥ = 0, not in the quality sums; no division
bin never loaded since the clear         masked like a zero value, the estimate flagged
                                         incomplete
load of a bin loaded before              the entry replaced; count unchanged
clear during a frame                     the sweep's writes wait for the pass, like any
                                         write; bins not yet swept read as unloaded
                                         in estimates that open after the clear (or
                                         in its clock); an estimate already open
                                         keeps its table
consumer stalls                          the whole pipeline holds (adv low), then the
                                         input stage fills and ``in_ready_o`` falls;
                                         nothing is lost or reordered; the loader's
                                         waits hold too
reset in operation                       every stage empties, F = F_NONE, no window
                                         open, the table is swept again; the copy half
                                         is written before it is read in every frame
=======================================  ==============================================

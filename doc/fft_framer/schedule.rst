Schedule of memory ports and multipliers
========================================

Every memory port and every multiplier has a fixed owner in every
clock. The tables below give each use in clocks relative to a named
event; the residues show that overlapping work never asks for a port
twice in one clock. Assertions at the end of the modules check each
row (section *Verification*).

Ring port
---------

Counted in frame cycles of accepted sample n (cycle 0: the front end
presents n).

=======  ===================  =============================================
cycle    ring port            note
=======  ===================  =============================================
0        loader read or idle  ``smp_i.valid``: the loader forms the write
1        **write n**          address n mod 2048, lane mask of n's lane
2 .. 15  loader read or idle  a read is formed in the clock before only if
                              no sample is presented in that clock
=======  ===================  =============================================

The write always wins: the loader forms its next request at the end of
each clock, a write if the front end presents a sample in that clock,
else a read if it wants one. So at 16 clocks per sample 15 clocks of
every 16 are free for reads. The loader issues at most one read every
two clocks (a word is two samples and the derotator takes one sample a
clock), so a window of 512 samples takes at most 256 + 1 reads and
about 512 x 16/15 + 4 = 551 clocks at 16 clocks per sample.

Read data is on ``rsp_o`` in the clock after the read and is captured
by the loader at the end of that clock.

Clock by clock, the loader forms a read in clock c (on the port in
c + 1) when it holds a window with samples left to read, no sample is
presented in c, no read is on the port in c, and its four-sample FIFO
has room: the count after this clock's push and pop plus the samples
of the new read is at most 4. A read of the word of sample a brings
two samples if a is even and two or more are left, else one. The
answer is pushed into the FIFO in the clock after the read; in every
clock in which the FIFO is not empty one sample is popped, with its
phase, into the loader's output register (``rot_o`` the next clock).

Butterfly
---------

Stage s (0 .. 8) of a window starts at clock T_s; butterfly j
(0 .. 255) of the stage reads in clock t = T_s + 2j (cycle c0) and
writes in t + 7 (cycle c7). a and b are its two addresses (section
*Bit-true arithmetic*), in banks pa = parity(a) and pb = parity(b) =
1 - pa.

=====  ===============  ===============  =========================  ==========================
cycle  bank pa          bank pb          multipliers M0, M1         datapath
=====  ===============  ===============  =========================  ==========================
c0     **read a**       **read b**       --                         addresses, twiddle index
                                                                    from flops
c1     --               --               --                         data out; A, B captured
                                                                    (bank swap); C, S from ROM
c2     --               --               --                         normalize by shift(s); sum,
                                                                    difference; C, S registered
                                                                    (held for c3 and c4)
c3     --               --               d.re x C,  d.im x S        products registered
c4     --               --               d.im x C,  d.re x S        t.re formed
c5     --               --               --                         t.im formed
c6     --               --               --                         write data registered,
                                                                    BFP class of both results
c7     **write a**      **write b**      --                         sum at a, t at b
=====  ===============  ===============  =========================  ==========================

Residues modulo 2 (relative to T_s): bank reads {0}, bank writes {1},
M0 and M1 {1, 0} (butterfly j in clocks 2j+3 and 2j+4, butterfly j+1 in
2j+5 and 2j+6). Each bank sees exactly one access per clock while a
stage runs, and the multipliers one product pair per clock.

Stage boundary: the last read of stage s is in T_s + 510, its write in
T_s + 517. Stage s+1 starts at T_{s+1} = T_s + 518 = T_s + STAGE_CLKS.
Every location is then written (an in-place stage reads each address
once and writes it once) and the shift of stage s+1, decided from all
512 results of stage s, is known from the end of T_s + 516, in time
for its first use in cycle c2 of stage s+1 (T_s + 520). Within a stage
a read never meets a write of the same stage to the same address in
the wrong order: each address is read once and then written once.

Load, transform, unload of one buffer
-------------------------------------

=====================  ==================================  ===========================
phase                  bank use                            clocks
=====================  ==================================  ===========================
load value n           write x = n in the clock after it   512 values, gaps allowed
                       is on ``ld_i`` (one bank a clock)
transform              the butterfly table, both banks     T_0 .. T_0 + 4661;
                                                           T_0 >= clock after the
                                                           last load write
unload bin k           read x = bitrev9(k), one bank a     from T_0 + 4662, one bin a
                       clock; data the next clock          clock while ready
=====================  ==================================  ===========================

Buffer phases, clock by clock
-----------------------------

========  ================================================  ===============================
phase     entered in the clock after                        left
========  ================================================  ===============================
EMPTY     reset; bin 511 taken from ``fout_o``; an abandon   ``first`` taken from ``ld_i``
          (every phase but UNLOAD)
LOAD      ``first`` taken (the buffer named by the load      ``last`` taken, or an abandon
          pointer)
FULL      ``last`` taken                                    transform start, or an abandon
XFORM     transform start: the first clock in which the     after T_0 + 4,660, or an
          buffer is FULL, no transform runs and it is the   abandon
          transform pointer's buffer (T_0 the clock after)
DONE      the last clock of the transform (T_0 + 4,660)     first unload read formed, or
                                                            an abandon
UNLOAD    the first unload read formed (the unload          bin 511 taken from ``fout_o``
          pointer's buffer, its FIFO has room)
========  ================================================  ===============================

Unload, clock by clock: in clock c the engine forms the read of bin k
(on the bank in c + 1, the value on ``fout_o`` from c + 4) when the
unload pointer's buffer is in DONE or UNLOAD, bins are left, and its
four-entry output FIFO has room for it and for the reads of clocks
c - 1 .. c - 3: count + reads in flight + 1 <= 4, plus one if a value
is taken from ``fout_o`` in c. A value is taken from ``fout_o`` in
every clock in which it is valid and ``fout_ready_i`` is high. ff_out
drives ``fout_ready_o`` high while its skid register is empty; its
output register takes a value when it is empty or its value is taken
at the port, and a value the engine hands over while the output
register is held goes into the skid register.

The load, transform and unload pointers each step to the other buffer
when their phase ends (``last`` taken, transform's last clock, bin 511
taken). An abandon points the load and transform pointers at the
buffer that is not unloading; if none is unloading, at the unload
pointer's buffer; if bin 511 of the unloading buffer is taken in the
abandon clock itself, all three point to the other buffer.

A buffer is in exactly one phase at a time, and the butterfly unit
serves one buffer at a time. So the load of one buffer overlaps the
transform or the unload of the other, the unload of one overlaps the
transform of the other, and no bank is ever shared between two
phases.

Derotator
---------

``ff_derot`` takes at most one sample per clock and has four real
multipliers of its own (12 x 16 bits), each used once per sample:

=====  =========================================================
clock  work (sample on ``rot_i`` in clock d0)
=====  =========================================================
d0     table index k from the phase, registered with the sample
d1     C_k and S_k from the table, registered
d2     I x C, Q x S, I x S, Q x C registered
d3     sums, rounding, shift registered
d4     value on ``ld_o`` (DEROT_LAT = 4)
=====  =========================================================

Multiplier count of the block: four in the derotator, two in the
butterfly unit (one complex product every two clocks). No other
multiplier exists; constant products (cfo times a window step) are
shift-and-add terms.

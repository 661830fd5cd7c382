Readout
=======

When frozen_o rises the readout sends the header and then the N_CAP
captured samples, oldest first, one byte per handshake.

Handshake
---------

.. code-block:: text

   ro_data_o   ==X====== byte k ============X==== byte k+1 ======
   ro_valid_o  ____/^^^^^^^^^^^^\_______________/^^^^^^^^^^\____
   ro_next_i   _________/^^^^^^^^^^^^\________________/^^^^^^^
                 |  |   |       |     |        |  |
                 |  |   host    block host     |  block raises valid
                 |  |   takes   drops drops    |  (next low, data
                 |  |   byte k  valid next     |   stable a clock)
                 |  block raises valid
                 block sets data

Four phases on the synchronized ro_next_i (sync_next):

1. The block sets ro_data_o and ro_last_o, and no earlier than the
   next clock, with sync_next low, raises ro_valid_o.
2. The host takes the byte and raises ro_next_i.
3. On the rising edge of sync_next the block drops ro_valid_o and
   fetches the next byte.
4. The host drops ro_next_i; the block goes back to phase 1.

ro_data_o and ro_last_o change only while ro_valid_o is low.
ro_valid_o is never high unless frozen_o is. After the host has taken
the byte with ro_last_o, ro_valid_o stays low, ro_data_o and ro_last_o
return to 0, and frozen_o stays high until the next arm. An arm pulse
mid-readout drops ro_valid_o in the next clock, without ro_last_o. The
readout never makes the host wait on the ring for more than a few
clocks: a sample is read in one request, whose data come back two
clocks after the grant.

Handshake latencies, counted in clocks of ``clk``, with r the clock in
which the readout sees sync_next high (the synchronized ro_next_i its
flops sample at the end of r), F the first clock of frozen_i high
inside the block (cycle 5 of frame F), g a ring read's grant clock and
a an arm pulse:

=============================================  ===========================================
event                                          on the pins from
=============================================  ===========================================
header byte 0 on ro_data_o                     F + 1 (cycle 6 of frame F); the read of
                                               sample 0 is requested from F + 1
ro_valid_o rises for a byte set in clock d     c + 1, c the first clock >= d with
                                               sync_next low (d + 1 when it is low)
ro_valid_o falls                               r + 1
next byte: header, byte 1 or 2 of a sample,    r + 1, with the fall of ro_valid_o
or byte 0 already in the capture register
next byte: byte 0 waiting for the ring         g + 4 (the answer is in g + 2)
read of sample k + 1 requested                 from the clock byte 2 of sample k appears;
                                               held until granted, low from g + 1
after the last byte                            ro_valid_o, ro_data_o, ro_last_o 0 from r + 1
arm pulse                                      ro_valid_o, ro_data_o, ro_last_o and the
                                               read request 0 from a + 1; an answer to an
                                               earlier grant is dropped
=============================================  ===========================================

Stream
------

The stream is HDR_LEN = 33 header bytes followed by 3 * N_CAP sample
bytes, 33 + 3 * N_CAP bytes in all; ro_last_o is set with the last.

Let F be the last written index and N_CAP = min(depth, samples
written since arm), counted by a saturating counter. The capture is
the samples first = F - N_CAP + 1 .. F; sample k of the stream
(k = 0 .. N_CAP-1) is ring address (first + k) mod 4096, sent as
word[7:0], word[15:8], word[23:16] of ``{Q, I}``. Only samples written
since arm are ever sent.

Header byte map (multi-byte fields little-endian):

=====  ======  =================================================================
byte   width   field
=====  ======  =================================================================
0      8       FORMAT_ID = 0x02
1      8       flags: bit 0 clip, bit 1 overrun, bit 2 edge rejection (a fine
               maximum on a window edge was rejected since arm), bit 3 short
               capture (N_CAP < depth), bits 7..4 zero
2-3    16      N_CAP
4-5    16      boundary position within the capture, B - first
6-7    16      coarse maximum position within the capture, p - first
8-9    16      coarse angle thc (signed)
10-11  16      fine angle thf at the fine maximum, before the rotation (signed)
12-13  16      fine residual thr (signed)
14-16  24      cfo, 20 bits sign-extended to 24
17-20  32      coarse peak mag(p) = K|P(p)|
21-24  32      R_scaled(p), the coarse R at the peak
25-28  32      fine peak fmag = K|Ps_f(nf)|
29     8       search time-out count (saturating)
30     8       fine rejection count (saturating)
31     8       edge rejection count (saturating)
32     8       check byte: XOR of bytes 0 to 31
=====  ======  =================================================================

The clip and overrun flags of the header are clip_o and overrun_o as
seen in cycle 0 of frame F: clip covers samples 0 to F, overrun every
early strobe before the strobe of F. Format 0x02 differs from 0x01 in
bit 2 of the flags (0x01: the accepted fine maximum was on an edge,
which 0x02 never accepts) and in byte 31, the edge rejection count,
before the check byte.

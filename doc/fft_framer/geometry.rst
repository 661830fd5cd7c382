Windows, ring and buffers
=========================

Window geometry
---------------

With s0 the pulse's sample, B = s0 - 512 - cp_len the boundary (the
first sample after element C, the start of payload symbol 1's cyclic
prefix) and b = min(cp_backoff, cp_len) the back-off (section
*Configuration*), every window starts b samples before its nominal
place:

.. code-block:: text

   ... C0 (guard)      | C1 (copy 1)         | C2 (copy 2)         | CP   | payload 1           | CP   | payload 2
                        B-1024          B-513 B-512             B-1 B      B+cp             s0-1 s0     s0+cp
                    |<--- ref window 0 -->|<--- ref window 1 --->|     |<--- payload 1 ----->|      |<--- payload 2
                    B-1024-b                               B-1-b       B+cp-b          s0-1-b       s0+cp-b
                    |<b>|                                              |<b>|                     ^ pulse (refers to s0)

==============  =====  ==========================================  =========================
window          kind   samples                                     start - s0
==============  =====  ==========================================  =========================
reference 0     REF 0  [B - 1024 - b, B - 513 - b]                 -1536 - cp_len - b
reference 1     REF 1  [B - 512 - b, B - 1 - b]                    -1024 - cp_len - b
payload k >= 1  PAY k  [s0 - 512 + (k-1)(512 + cp_len) - b,        -512 + (k-1)(512 +
                       ... + 511]                                  cp_len) - b
==============  =====  ==========================================  =========================

Why the back-off: volley_sync's boundary may be late by up to 8
samples (its timing target). A window placed exactly at a late boundary
takes the first samples of the next symbol (inter-symbol
interference, below). A window moved b samples into the cyclic prefix takes none as
long as the boundary is at most b late, less the channel's delay
spread; an early boundary moves it further into the prefix. Inside the
prefix the window is a cyclic shift of the symbol, so its bins differ
from those of the unshifted window only by a known linear phase
(section *Interface*). A payload window backs into its own cyclic
prefix; reference 1 backs into the end of copy 1, reference 0 into the
end of the copy before it (volley_sync's preamble has three copies of
C, the first a guard), and C is periodic, so both are the same cyclic
shift. A frame with no copy before copy 1 puts its b samples before
element C into reference 0. At cp_len = 0 there is no prefix, b = 0
and the windows are the nominal ones.

``ref_windows_i`` = 2 frames references 0 and 1, = 1 reference 1 only
(the newer copy), = 0 none. Then payload 1, 2, ... up to
``sym_count_i`` (or until ``enable_i`` is low when it is 0). Windows are
framed in this order, which is also the order of their first samples,
and every window is delivered in that order.

At the pulse, references 0 and 1 and payload 1 are already in the
ring: the backlog. Payload k >= 2 is framed in real time: it becomes
ready when its last sample, s0 - 512 + (k-1)(512 + cp_len) - b + 511,
has been written, b samples before the symbol's own last sample.

Boundary errors
---------------

With tau = (estimated B) - (true B), positive when the estimate is
late, every window sits tau - b samples after its nominal place (the
derotation takes the estimate's B as its reference, so the phase ramp
follows the estimate). Let s be the channel's delay spread in samples.

=========================  ==================================  =========================================
boundary error             payload windows                     reference windows
=========================  ==================================  =========================================
-(cp_len - b - s) <= tau   a cyclic shift of the symbol: no    inside element C: no interference
<= b                       interference; bin k times
                           exp(+j 2 pi k tau / 512) besides
                           the back-off's phase (section
                           *Interface*)
tau > b (late beyond the   the last tau - b samples come from  reference 1: its last tau - b samples come
back-off)                  the next symbol's cyclic prefix:    from payload 1's prefix (interference);
                           inter-symbol interference           reference 0 moves into copy 2 of C and is
                                                               unaffected up to tau = 512 + b
tau < -(cp_len - b - s)    the first samples come from the     both move into the copy before theirs:
(early beyond the prefix)  previous symbol's tail and its      unaffected while b - tau <= 512 - s
                           channel echo: interference          (reference 0 then reaches the guard
                                                               copy's start)
=========================  ==================================  =========================================

Beyond the back-off the interference grows with every sample: for
m = tau - b late samples, independent symbols of equal power put about
2m/512 of the window's energy into an error spread over all bins
(about -24 dB at m = 1, -17 dB at m = 5, -14 dB at m = 10), an
estimate, not measured. Reference 1 then differs from reference 0, so
a channel estimate from both also degrades. Within the back-off (at
the defaults: up to 8 samples late and 120 - s early, which covers
volley_sync's timing target of 8 samples either way) nothing is lost.

Lookback ring
-------------

The ring holds RING_DEPTH = 2,048 samples on one single-port
RM_IHPSG13_1P_1024x64_c2_bm_bist (1,024 words of 64 bits, 336 x 784 um,
7.35 ns clock-to-out at the slow corner). Sample n is at ring address
a = n mod 2048: word a >> 1, lane a mod 2, lane 0 in bits 23..0 and
lane 1 in bits 55..32 (bits 31..24 and 63..56 are written as zero and
never read). A write sets the bit mask of its lane only; a read returns
the whole word, both lanes, in the next clock. BIST ports inactive,
A_DLY = 1. Every accepted sample is written, in its cycle 1; the ring
is never cleared and ``fill`` (samples written since reset, saturating
at 2,048) tells which addresses hold real samples.

The framer reads a window word by word: a window of 512 samples takes
256 reads if its first sample is even and 257 if odd (the first and
last words contribute one lane).

Window buffers
--------------

Two buffers, each holding one window of 512 complex values of
2 x 16 bits. A buffer is two *banks*; bank b of buffer u is one
RM_IHPSG13_1P_256x32_c2_bm_bist (256 words of 32 bits, 119 x 417 um,
5.19 ns clock-to-out slow) behind the wrapper ``ff_fft_buf_ram``. Value
at buffer address x (0 .. 511) is in

.. code-block:: text

   bank = parity(x) = x[8] ^ x[7] ^ ... ^ x[0]
   row  = x[8:1]
   word = {Q[15:0], I[15:0]}

The two operands of a radix-2 butterfly differ in exactly one address
bit, so they always lie in different banks: each bank sees one read
and one write per butterfly. The load (natural order) and the unload
(bit-reversed addresses) touch one value, one bank, per clock.

Why single-port macros at half rate. A buffer of two
RM_IHPSG13_2P_256x32_c2_bm_bist (two ports each) would allow a
butterfly every clock, 2,304 clocks a transform, at 96,267 um^2 a macro
and four complex products a clock. Two single-port banks allow a read
of both operands in one clock and a write of both results in another,
so one butterfly every two clocks: 9 x 518 = 4,662 clocks a transform.
With the load of the other buffer overlapping, a window every 4,662
clocks (serial: about 5,750 from first load to last unload) meets the
6,144-clock budget (section *Performance*) at half the macro area
(4 x 49,489 um^2 = 197,954 um^2 instead of 385,066 um^2) and half the
multipliers (two real multipliers, each complex product spread over two
clocks). Larger single macros do not help: a 512 x 32 buffer would
need two accesses per clock for a butterfly.

Macros of the PDK considered (``$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram``,
datasheets in ``doc/``, clock-to-out at the slow corner):

=================================  ===========  =======  ===========================
macro                              area um^2    t_cq ns  use
=================================  ===========  =======  ===========================
RM_IHPSG13_1P_1024x64_c2_bm_bist   263,946      7.35     ring (2,048 samples, 1 macro)
RM_IHPSG13_1P_2048x64_c2_bm_bist   491,634      9.05     4,096 samples: twice the need
RM_IHPSG13_1P_256x32_c2_bm_bist    49,489       5.19     bank (4 macros)
RM_IHPSG13_2P_256x32_c2_bm_bist    96,267       5.32     dual-port bank: not needed
RM_IHPSG13_1P_512x32_c2_bm_bist    79,720       6.45     one buffer: one access a clock
RM_IHPSG13_2P_512x32_c2_bm_bist    150,650      6.62     one buffer, two ports: 2 acc.
RM_IHPSG13_1P_256x64_c2_bm_bist    93,181       5.22     two values a word: no gain
=================================  ===========  =======  ===========================

Total macro area: 263,946 + 197,954 = 461,900 um^2 (five instances).

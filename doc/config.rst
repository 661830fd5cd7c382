Configuration
=============

One configuration struct, ``vs_cfg_t`` in ``vs_pkg``, is the only
parameter of every module that needs one. ``VS_CFG_DEFAULT`` is the
shipped configuration and the only one the tests run. The widths of
the datapath (section *Bit-true arithmetic*) are derived for the
default geometry and are package constants, not fields: a field may
only move inside its legal range, which keeps every width exact.

=================  =======  ===================  ==========================================
field              default  legal range          meaning
=================  =======  ===================  ==========================================
clks_per_sample    16       16 .. 255            minimum clocks between accepted strobes;
                                                 the slot table needs 16
short_len          64       64                   coarse lag and window (SHORT_LEN)
fine_lag           512      512                  fine lag (element C symbol length)
fine_win           1024     1024                 fine window
depth              4096     4096                 ring depth in samples (one macro)
post_extra         256      16 .. 1024           samples written after the window end
max_search         320      16 .. 1000           samples the compare may hold after a
                                                 crossing before a search time-out
r_min              4096     1 .. 2^30            energy floor on the scaled R
fine_cand_start    1400     see below            fine window start, samples after the
                                                 coarse maximum p
fine_cand_len      400      1 .. 600             fine window length in samples
cp_len             128      0 .. 511             cyclic prefix of a payload symbol
=================  =======  ===================  ==========================================

Constraints between fields
--------------------------

* ``fine_cand_start >= max_search + 3 + fine_win``: every fine window
  position is a full, sliding 1024-sample sum and passes the compare's
  hold-off (the fine restart is at most ``max_search + 3`` samples
  after p).
* ``fine_cand_len + 3 < fine_lag + cp_len``: the symbol-start sample
  lies after the decision that fixes it.
* ``fine_cand_start + fine_cand_len + post_extra <= depth - 2*short_len``:
  the coarse maximum and the boundary are inside the capture.

Package constants
-----------------

==============  =====  ============================================================
name            value  meaning
==============  =====  ============================================================
SAMPLE_W        12     I and Q width
IDX_W           16     accepted-sample index width (wraps; see *Detection*)
ADDR_W          12     ring address, log2(depth)
PROD_W          24     one real product (12 x 12 signed)
ACC_W           35     P real, P imaginary and R accumulators
RSC_W           31     R after the fine scaling (R_scaled)
THK_W           11     thK, unsigned, 10 fraction bits
THR_W           41     thK * R_scaled
CIN_W           32     CORDIC input components
CGUARD          4      CORDIC guard bits below the input LSB
CORD_W          38     CORDIC x and y registers
COUT_W          34     CORDIC x and y outputs (x >>> CGUARD)
ZW              20     CORDIC angle register, 2^20 units per circle
ANG_W           16     angle at the interface, 2^16 units per circle
CFO_W           20     cfo_o
FINE_SHIFT      3      right shift of the fine sums before the CORDIC and compare
K_Q             1686   round(K * 1024), K the 16-iteration CORDIC gain
CMP_SHIFT_C     11     left shift of the magnitude in the coarse compare
CMP_SHIFT_F     10     left shift of the magnitude in the fine compare
WR_COARSE       128    coarse energy window, 2 * short_len (derived)
WR_FINE         1024   fine energy window, fine_win (derived)
HDR_LEN         33     header bytes
FORMAT_ID       0x02   header format byte
SYM_PERIOD      640    fine_lag + cp_len (derived from the configuration)
==============  =====  ============================================================

=============================================
chan_est: channel estimator from element C
=============================================

chan_est is a companion block of volley-sync, the next block of the
receive chain after fft_framer. It takes the framer's stream of
512-bin windows, estimates the channel on every subcarrier from the two
reference copies of element C,

.. code-block:: text

   H_k = C_O,k / C_R,k ,   C_O,k = X0,k + X1,k   (the two copies, aligned)

and delivers the estimate as a window of its own kind, in place of
reference window 1, followed by the payload windows passed through
unchanged. Per frame it also reports the signal level, the noise level
and the SNR of the reference copies in 1/16 dB.

The block is usable alone: its own package ``ce_pkg``, configuration
struct ``ce_cfg_t``, file lists (``rtl/chan_est/chan_est.f`` for
synthesis, ``rtl/chan_est/chan_est_sim.f`` for simulation), tests and
flow settings. It shares no file with the other blocks; the only
coupling is the stream convention of the receive chain (section
*Interface*).

Why a reciprocal table. The reference spectrum C_R of element C changes
only when the host loads it, so the block divides once per loaded bin,
at load time, and keeps ``R_k = conj(C_R,k) / |C_R,k|^2`` in a table. Per
frame it then multiplies, one complex product per bin, at the framer's
rate of one value per clock: no division ever runs in the frame's path,
and the serial divider can be as small as one adder (radix 2, section
*Bit-true arithmetic*).

Why one RAM macro. The table (reciprocal, its exponent and a mask code)
and the copy buffer (reference window 0, kept until reference window 1
arrives) are two halves of the same 64-bit word of one
RM_IHPSG13_1P_512x64_c2_bm_bist: a bin of reference window 0 writes the
copy half, a bin of reference window 1 reads both halves in one access,
and the load port writes the table half in clocks the stream leaves
free (section *Schedule*).

.. code-block:: text

                 +--------------------------------------------------------------------+
   in_*  ------->| ce_in --S0--> ce_seq ==req==> ce_ram (1P_512x64: {R_k, X0_k})      |
   (framer's     | skid, hold    |  windows,          | rsp (both halves)             |
    stream)      |               |  frame state,      v                               |
                 |               |  replay       ce_est: align, C_O, D, 4 multipliers,|
   ref_windows_i>|               |  events            Ĥ = C_O x R, rounding           |
                 |               |                    |  \                            |
   ld_*  ------->| ce_load ------+--(squares)---> ce_qual: 5 multipliers, sums,       |
                 |  ce_div (radix 2, non-restoring)   |   correction, ce_log (1/16 dB)|
                 |  sweep, table count, fmin          |        ^                      |
   sym_start_i,  |                                    |        | frame h              |
   cfo_i, ... -->| ce_ofs: pending and frame h -------|--------+  (store_open: ce_seq)|
                 |                                    v                               |
   clr_i ------->| ce_out: skid, advance, flags, counts, busy                         |
                 +--------------------------------------------------------------------+
                      out_* (estimate, payload windows), q_*, flags, counts, ld_ready_o

.. toctree::
   :maxdepth: 2

   interface
   units
   config
   arithmetic
   schedule
   errors
   targets
   verification

====================================================
fft_framer: cyclic-prefix stripper and 512-point FFT
====================================================

fft_framer is a companion block of volley-sync. It watches the same
12-bit I/Q sample stream, keeps the last 2,048 accepted samples in its
own lookback ring, and on volley_sync's symbol-start pulse cuts the
stream into 512-sample windows: up to two reference windows over the
last two copies of element C, then every payload symbol with its
cyclic prefix stripped. Each window is rotated by the offset estimate,
transformed by a memory-based 512-point FFT with block floating point,
and delivered as 512 subcarrier values in natural order on a
valid/ready stream. A new pulse abandons the windows of the previous
one that have not begun to leave, so both reference windows of every
pulse are framed for every legal cyclic prefix.

The block is usable alone: its own package ``ff_pkg``, configuration
struct ``ff_cfg_t``, file lists (``rtl/fft_framer/fft_framer.f`` for
synthesis, ``rtl/fft_framer/fft_framer_sim.f`` for simulation), tests
and flow settings. It shares no file with volley_sync; the only
coupling is the three signals of section *Interface* (samples, pulse,
offset).

Why a lookback ring: volley_sync fixes the boundary B only after its
fine window ends, and its pulse comes 512 + cp_len samples after B.
Element C, which a channel estimator needs, has passed by then. The
framer therefore writes every accepted sample into its ring and frames
backwards from the pulse.

.. code-block:: text

                 +----------------------------------------------------------------+
   smp_*_i ----->| ff_front --smp--> ff_loader ==port==> ff_ring_ram (1P_1024x64)  |
                 |  pacing, index      |   ^ win / done                           |
   sym_start_i ->| ff_framer ----------+---+  (window list, phases, drops, abandon)|
   cfo_i ------->|     |               v                                          |
   enable_i ...->|     |          ff_derot (table rotator, 4 multipliers)         |
                 |     |               v ld                                       |
                 |     |          ff_fft: 2 buffers x 2 banks (1P_256x32),         |
                 |     |          one butterfly / 2 clocks, 2 multipliers, BFP    |
                 |     v               v fout                                     |
                 |  flags -------> ff_out (skid buffer, sticky flags, counts)     |
                 +----------------------------------------------------------------+
                                     out_*_o valid/ready, flags, counts

.. toctree::
   :maxdepth: 2

   interface
   units
   config
   geometry
   schedule
   arithmetic
   framing
   performance
   verification
   formal

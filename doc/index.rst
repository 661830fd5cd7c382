======================================
volley-sync: frame trigger and capture
======================================

volley-sync watches the receive ADC samples of a powerline adapter's
line-diagnostic port, fires on an OFDM preamble by delayed
autocorrelation (Schmidl-Cox), estimates the carrier frequency offset
with one serial CORDIC, freezes a 4096-sample ring of raw samples
around the frame and reads all of it out on a few pins.

The background is Róka, "The Design of a PLC Modem and its
Implementation using FPGA Circuits", Journal of Electrical Engineering
60(1), 2009: section 3.2 (frame detection by autocorrelation over a
short-symbol window), section 3.3 (coarse offset from the short
symbols, fine offset from element C with a 512-sample delay summed over
a 1024-sample window) and section 4 (the realization of Fig. 7: delay
FIFO, conjugate product, accumulator, threshold state diagram and a
vectoring CORDIC). volley-sync keeps that structure and makes every
number exact: integer sums that never drift, a divider-free threshold,
and one multiplier and one single-port SRAM shared by a fixed slot
table.

.. code-block:: text

              +-------------------------------------------------------------+
   smp_*_i -->| vs_front --> vs_slot_sched ==RAM==> vs_ring_ram (1 macro)    |
              |  pacing       |  16-slot table  \                            |
              |  clip/ovr     |                  ==MUL==> vs_mul (12x12)     |
   arm_i ---->| vs_sync       v                                              |
   ro_next_i->| vs_sync     vs_corr (P, R, thK*R) --> vs_detect <--> vs_cordic|
              |                                        |   det/cfo/sym/frz   |
              |                         vs_readout <---+ header             |
              +-------------------------------------------------------------+
                                            ro_data_o, ro_valid_o, ro_last_o

.. toctree::
   :maxdepth: 2

   interface
   units
   config
   slots
   arithmetic
   detect
   readout
   model
   verification
   formal

Companion blocks
----------------

Blocks of the same receiver, each with its own top module, package,
configuration struct, file list and tests, each usable alone:

.. toctree::
   :maxdepth: 1

   fft_framer/index
   agc_loop/index
   chan_est/index

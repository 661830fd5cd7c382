Interface
=========

Ports of ``chan_est``
---------------------

Every output is driven from a flop. "Sync" means synchronous to the
rising edge of ``clk``; "quasi-static" means sampled where the text
says and held stable by the integrator around it. Widths are the
package constants of section *Units*.

==================  =====  ===  ============  =====  ==============================================
port                width  dir  timing class  reset  meaning
==================  =====  ===  ============  =====  ==============================================
clk                 1      in   clock         --     80 MHz, the only clock
rst_n               1      in   async assert  --     active low; released synchronously
in_valid_i          1      in   sync          --     input value valid (the framer's out_valid_o)
in_ready_o          1      out  sync          0      the block takes the value
in_i_i              16     in   sync          --     real part of the bin, two's complement
in_q_i              16     in   sync          --     imaginary part
in_bin_i            9      in   sync          --     bin k, 0 .. 511, natural order
in_last_i           1      in   sync          --     bin 511, last of the window
in_kind_i           1      in   sync          --     0 reference window, 1 payload window
in_index_i          16     in   sync          --     reference: copy 0 or 1; payload: symbol
                                                     number 1, 2, ... (wraps at 2^16)
in_exp_i            5      in   sync          --     block exponent of the window, 0 .. 18
ref_windows_i       2      in   quasi-static  --     reference windows the framer sends per
                                                     frame: 0, 1, 2 (3 acts as 2); read when a
                                                     window opens (section *Errors*)
sym_start_i         1      in   sync          --     the framer's pulse (volley_sync's
                                                     sym_start_o): takes the frame's offset
cfo_i               20     in   sync          --     the framer's offset estimate (volley_sync's
                                                     cfo_o), signed, 2^-25 cycles per sample
cfo_valid_i         1      in   sync          --     the framer's cfo_valid_i: low, offset 0
enable_i            1      in   quasi-static  --     the framer's enable_i, read with
                                                     sym_start_i: low, the pulse is ignored
ld_valid_i          1      in   sync          --     load transfer valid
ld_ready_o          1      out  sync          0      the load port takes the transfer
ld_clear_i          1      in   sync          --     with ld_valid_i: the transfer is a clear
ld_bin_i            9      in   sync          --     bin of the loaded reference value
ld_i_i              16     in   sync          --     real part of C_R,k, two's complement
ld_q_i              16     in   sync          --     imaginary part of C_R,k
ld_busy_o           1      out  sync          1      dividing, sweeping or writing the table
tbl_complete_o      1      out  sync          0      all 512 bins loaded since the last clear
tbl_count_o         10     out  sync          0      bins loaded since the last clear, 0 .. 512
out_valid_o         1      out  sync          0      output value valid
out_ready_i         1      in   sync          --     consumer takes the value
out_i_o             16     out  sync          0      real part (estimate: Ĥ_k mantissa)
out_q_o             16     out  sync          0      imaginary part
out_bin_o           9      out  sync          0      bin k, natural order
out_last_o          1      out  sync          0      bin 511, last of the window
out_kind_o          2      out  sync          0      1 payload window, 2 estimate window
                                                     (0 and 3 never leave the block)
out_index_o         16     out  sync          0      payload: the input's index; estimate:
                                                     bits 1..0 copies used (1 or 2), bit 2
                                                     made from an incomplete table, others 0
out_exp_o           6      out  sync          0      signed exponent: payload 0 .. 18 (the
                                                     input's), estimate -14 .. 19
out_mask_o          1      out  sync          0      estimate: bin unused (no reference value);
                                                     payload: 0
q_valid_o           1      out  sync          0      one clock: new quality values
q_signal_o          13     out  sync          0      signal level per active bin, 1/16 dB, signed
q_noise_o           13     out  sync          0      noise level per active bin, 1/16 dB, signed
q_snr_o             13     out  sync          0      SNR, 1/16 dB, signed
q_bins_o            10     out  sync          0      active bins summed, 0 .. 512
clr_i               1      in   sync          --     clears the sticky flags and the counts
noest_o             1      out  sync          0      sticky: a payload window without estimate
single_o            1      out  sync          0      sticky: an estimate from one reference
incomplete_o        1      out  sync          0      sticky: an estimate from an incomplete table
ldframe_o           1      out  sync          0      sticky: a load transfer during a frame
missing_o           1      out  sync          0      sticky: a window of the sequence missing
noest_cnt_o         8      out  sync          0      payload windows without estimate, saturating
single_cnt_o        8      out  sync          0      single-reference estimates, saturating
incomplete_cnt_o    8      out  sync          0      estimates from an incomplete table, sat.
ldframe_cnt_o       8      out  sync          0      load transfers during a frame, saturating
missing_cnt_o       8      out  sync          0      missing windows, saturating at 255
busy_o              1      out  sync          0      a value or a replay in the stream path
==================  =====  ===  ============  =====  ==============================================

Stream convention
-----------------

The input is the framer's output stream with its field meanings and
widths (fft_framer, section *Interface*): 512 values a window in natural
bin order, each with its bin, last-of-window, kind, index and block
exponent; windows never interleave and never arrive partially. The
framer's ``out_inverse_o`` is not taken: chan_est expects
forward-transformed windows.

Both ports follow the usual valid/ready rule: a value is taken in a
clock where valid and ready are both high; while valid is high and the
value is not taken, the producer holds every field. ``in_ready_o`` and
``out_valid_o`` are flops.

The output stream keeps the convention and widens two fields: the kind
(2 bits, a new kind *estimate*) and the exponent (6 bits, signed, since
an estimate's exponent may be negative). A payload value leaves with
its fields unchanged (exponent zero-extended, ``out_mask_o`` = 0).
Reference windows are consumed: reference window 0 goes into the copy
buffer, reference window 1 is replaced by the estimate window of the
same 512 bins. The value of an estimate bin is

.. code-block:: text

   Ĥ_k  =  (out_i_o + j out_q_o) * 2^out_exp_o
        ~  ((X0,k + X1,k) / 2) / C_R,k          (section Bit-true arithmetic)

in units of the framer's bins divided by units of the loaded reference.
Masked bins (``out_mask_o`` = 1) carry 0. The data fields of
``out_*`` are meaningful only while ``out_valid_o`` is high.

The block relies on the convention and asserts it (hold rule, bins in
order, ``last`` on bin 511 only, exponent 0 .. 18, components within the
framer's bound of +-23172, on which the widths of section *Bit-true
arithmetic* rest); a value with bin 0 inside an open window is taken
with that window's operation.

Timing of the stream
--------------------

With every stage advancing (the consumer takes every value; section
*Schedule* for stalls):

=========================================  ===================================
event                                      clock
=========================================  ===================================
value v taken at the input port            t
v in the input stage head (S0)             t + 1
v's RAM access on the macro's pins (S1)    t + 2
v's output value on ``out_*`` (S7)         t + 8 (PIPE_LAT = 8)
estimate bin k of reference window 1       8 clocks after bin k of reference
                                           window 1 is taken
last estimate bin, ``out_last_o``          8 clocks after reference window 1's
                                           last bin is taken
``q_valid_o`` of that frame                12 clocks after reference window 1's
                                           last bin is taken
a flag or count after its cause            cause clock + 2 (section *Errors*)
=========================================  ===================================

The block takes one value every clock in every window kind, so it
never holds the framer back, except (a) while its own consumer holds
it back, and (b) for one replay of 512 clocks before the first payload
window of a frame that has lost reference window 1 (section *Errors*).

Integration requirements
------------------------

* ``rst_n`` asserted asynchronously, released synchronously to ``clk``.
  After reset the block sweeps its table (512 clocks, ``ld_busy_o``
  high, ``ld_ready_o`` low); the stream works during the sweep.
* Blocks wired to one another are reset together, by the same
  ``rst_n``: a reset clears the interface flops at once, and a block
  reset alone would send that edge, at any moment and with no
  synchronizer, into its neighbour's clocked logic (``in_ready_o``
  into the framer's output stage, the framer's ``out_valid_o`` into
  the input stage).
* ``in_*`` come straight from the framer's output flops on the same
  clock (``out_valid_o`` to ``in_valid_i``, ``in_ready_o`` to
  ``out_ready_i``, and the data fields).
* ``ref_windows_i`` has the value of the framer's ``ref_windows_i``
  and is stable whenever a window's first value can arrive.
* ``sym_start_i``, ``cfo_i``, ``cfo_valid_i`` and ``enable_i`` are the
  nets of the framer's inputs of the same names: the block takes each
  frame's offset as the framer does, for the SNR estimate's correction
  (section *Bit-true arithmetic*, the framer's share of D). With
  ``sym_start_i`` tied low nothing is subtracted, which suits copies
  that have not been through the framer's rotator.
* The load port follows valid/ready; ``ld_clear_i``, ``ld_bin_i``,
  ``ld_i_i``, ``ld_q_i`` are held with ``ld_valid_i`` until the transfer
  is taken.

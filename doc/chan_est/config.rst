Configuration
=============

One configuration struct, ``ce_cfg_t`` in ``ce_pkg``; ``CE_CFG_DEFAULT``
is the shipped configuration. Its fields record the geometry the
datapath widths were derived for (section *Bit-true arithmetic*); each
has one legal value today, and ``ce_seq`` stops elaboration with an
error on any other (``ce_pkg::ce_cfg_legal``).

================  =======  ============  ===============================================
field             default  legal range   meaning
================  =======  ============  ===============================================
fft_len           512      512           bins per window, entries of the table, words
                                         of the RAM (one per bin)
in_exp_max        18       18            largest block exponent of the framer's
                                         windows: the alignment shifter's range and
                                         the output exponent's range -14 .. 19
div_radix         2        2             quotient bits per divider clock: radix 2, one
                                         bit a clock (section *Bit-true arithmetic*)
================  =======  ============  ===============================================

Run-time settings are ports, not fields, so one build covers every
mode: ``ref_windows_i`` (the framer's reference windows per frame) and
the load port (the reference values themselves).

Why no further knobs. The reference's magnitude needs none: the entry
exponent f and the table exponent fmin follow it over the whole 16-bit
range. The output exponent needs none: the shift of Ĥ is fixed by the
no-overflow bound. The active bins are the loaded non-zero bins, so the
subcarrier set is the table's, not a field.

Units and ports
===============

One module per file in ``rtl/fft_framer/``, prefix ``ff_``. Every module
that needs a parameter takes ``CFG`` of type ``ff_cfg_t``; every struct
on a port is a type parameter defaulting to the ``ff_pkg`` type named
below. The file lists are ``rtl/fft_framer/fft_framer.f`` (synthesis,
in dependency order) and ``rtl/fft_framer/fft_framer_sim.f`` (``-f`` of
the synthesis list plus the behavioral models of the two macros in
``rtl/sim/``).

Units
-----

==============  ==============================================  ====================================
unit            role                                            ports (besides clk, rst_n)
==============  ==============================================  ====================================
ff_pkg          configuration struct and default, structs,      --
                enums, constants, twiddle function
ff_front        pacing (accept or discard early), index,        smp_valid_i, smp_i_i, smp_q_i;
                cycle-0 sample register                         smp_o (SMP_T), early_o
ff_ring_ram     ring wrapper: 2,048 x 24-bit logical ring on    req_i (RING_REQ_T); rsp_o
                one RM_IHPSG13_1P_1024x64_c2_bm_bist            (RING_RSP_T, clock after a read)
ff_loader       owns the ring port: writes every accepted       smp_i, win_i (WIN_T), abandon_i;
                sample, reads the commanded window, unpacks     ring_req_o, ring_rsp_i, rot_o
                two samples a word, steps the phase; stops      (ROT_T), busy_o, wr_idx_o, fill_o
                on an abandon
ff_framer       framing state machine: window list, window      smp_i, sym_start_i, cfo_i,
                start phases, readiness and drop decisions,     cfo_valid_i, enable_i,
                the abandon command                             ref_windows_i, sym_count_i,
                                                                inverse_i, wr_idx_i, fill_i,
                                                                loader_busy_i, ld_last_i,
                                                                ld_ready_i; win_o, restart_o,
                                                                drop_o, nocfo_o, abandon_o,
                                                                abandon_load_o, busy_o
ff_derot        rotator: table lookup, four real products,      rot_i (ROT_T), abandon_i; ld_o
                rounding; fixed latency DEROT_LAT = 4;          (LD_T), DEROT_LAT clocks later,
                flushed on an abandon                           last_o
ff_fft          transform engine (below)                        ld_i (LD_T), abandon_i;
                                                                ld_ready_o, fout_o (FOUT_T),
                                                                fout_ready_i, idle_o,
                                                                abandon_bufs_o
ff_out          output skid buffer, sticky flags, counts,       fout_i; fout_ready_o, the out_*
                busy_o                                          ports, early_i, restart_i,
                                                                drop_i, nocfo_i,
                                                                abandon_load_i, abandon_bufs_i,
                                                                clr_i, the flag and count
                                                                ports, framer_busy_i,
                                                                engine_idle_i, busy_o
fft_framer      top level: the ports of *Interface*,            --
                instances only
==============  ==============================================  ====================================

The transform engine
--------------------

The engine is its own set of files, written from this specification
alone: ``ff_fft.sv`` (engine top, instances only), ``ff_fft_ctrl.sv``
(buffer ownership, load, stage and unload sequencing, BFP decision,
exponent), ``ff_fft_bfly.sv`` (butterfly datapath: normalization, sum,
difference, twiddle product on two multipliers, rounding),
``ff_fft_twiddle.sv`` (twiddle ROM from ``ff_pkg::ff_coef``) and
``ff_fft_buf_ram.sv`` (bank wrapper of one
RM_IHPSG13_1P_256x32_c2_bm_bist, ports ``req_i`` (BANK_REQ_T),
``rsp_o`` (BANK_RSP_T), the same discipline as ``ff_ring_ram``), with
the behavioral model ``rtl/sim/RM_IHPSG13_1P_256x32_c2_bm_bist.sv``.
Its contract at the ports of ``ff_fft``:

* **Load.** ``ld_ready_o`` (a flop) is high while a buffer is free and
  no load is in progress; it falls in the clock after a value with
  ``first`` is taken and rises again at the earliest in the clock after
  the ``last`` value. The framer starts a window only while
  ``ld_ready_o`` is high. From ``first`` to ``last`` the engine takes
  every value with ``valid`` (no back pressure), exactly 512 values in
  order n = 0 .. 511, with gaps of any length between them. ``meta`` is
  taken with ``first``.
* **Transform.** A loaded window is transformed as soon as the
  butterfly unit is free (section *Schedule*), in load order.
* **Unload.** ``fout_o`` is a valid/ready stream (held while not taken)
  of 512 values in bin order, with the window's meta, exponent and
  ``last`` on bin 511. Windows leave in load order. Once bin 0 of a
  window is on ``fout_o``, the rest follow as fast as ``fout_ready_i``
  allows.
* **Abandon.** In a clock with ``abandon_i`` high the engine takes no
  value from ``ld_i``, forms no bank access of the transform and starts
  no unload; every buffer in LOAD, FULL, XFORM or DONE is EMPTY from
  the next clock, the transform stops, and a buffer in UNLOAD goes on
  unloading. ``abandon_bufs_o`` (0 .. 2, combinational from the buffer
  phases, zero without ``abandon_i``) is the number of buffers in FULL,
  XFORM or DONE in that clock. ``ld_ready_o`` is high from the next
  clock; the next load, transform and unload after the unloading
  buffer use the other buffer.
* ``idle_o`` (a flop) is high when neither buffer holds a window.
* Reset empties both buffers; the contents of the macros are never
  cleared and never read before written.

Signals between units
---------------------

* ``smp_o`` of ff_front: one-clock strobe in cycle 0 with index and
  data (SMP_T). ``early_o`` is high in the clock of a discarded strobe
  (combinational from the strobe; ff_out registers it).
* ``win_o`` of ff_framer: one-clock command with the window's first
  sample index, the phase of that sample, the offset and the meta
  (WIN_T). It is sent only while ``loader_busy_i`` is low and the
  derotator is empty, and ``ld_ready_i`` is high.
* ``busy_o`` of ff_loader: high from the clock after ``win_i`` until the
  clock after it sent the window's last sample to the derotator;
  ``ld_last_i`` of the framer is ``last_o`` of the derotator,
  ``ld_o.valid && ld_o.last`` in the same clock.
* ``wr_idx_o``: index of the last sample whose ring write has completed
  (valid from the clock after the write); ``fill_o``: samples written
  since reset, saturating at RING_DEPTH.
* ``restart_o``, ``drop_o``, ``nocfo_o`` of ff_framer: one-clock event
  pulses; ff_out turns them into flags and counts.
* ``abandon_o`` of ff_framer: a flop, high in the clock after every
  pulse (the abandon clock); the loader, the derotator and the engine
  act on it in that clock. ``abandon_load_o``, high in the same clock
  if the framer was in LOAD in the pulse clock without ``ld_last_i``
  (a window in the loader or the derotator, or in a buffer in LOAD).
  ff_out adds ``abandon_load_i`` + ``abandon_bufs_i`` to the abandon
  count in the abandon clock (section *Framing*, the abandon rule).
* In the abandon clock the loader forms no read and sends nothing to
  the derotator, and ignores the answer of a read that is on the ring
  port in that clock; from the next clock it is idle (``busy_o`` low,
  FIFO empty). The derotator clears its pipeline's valid bits: nothing
  of the abandoned load reaches ``ld_o`` after the abandon clock, and
  ``ld_o`` in the abandon clock is not taken.

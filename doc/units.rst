Units
=====

One module per file in ``rtl/``, prefix ``vs_``; the file list is
``rtl/volley_sync.f`` (synthesis) and ``rtl/volley_sync_sim.f``
(simulation: the same plus the behavioral model of the SRAM macro).
Every module that needs a parameter takes ``CFG`` of type ``vs_cfg_t``;
every struct on a port is a type parameter defaulting to the
``vs_pkg`` type. ``arm_pulse`` is the one-clock arm pulse of section
*Interface*.

==============  ==============================  ====================================
unit            specified in                    ports (besides clk, rst_n)
==============  ==============================  ====================================
vs_sync         Interface                       async_i; sync_o (level after two
                                                flops), rise_o (registered one-clock
                                                pulse on a rising sync_o)
vs_front        Interface, Detection            arm_i (pulse), smp_valid_i, smp_i_i,
                                                smp_q_i; smp_o (SMP_T, frame cycle 0
                                                strobe with index and data), clip_o,
                                                overrun_o
vs_ring_ram     Sample frame (RAM timing)       req_i (RAM_REQ_T); rsp_o (RAM_RSP_T,
                                                the clock after a read)
vs_mul          Sample frame (multiplier)       flush_i, req_i (MUL_REQ_T);
                                                rsp_o (MUL_RSP_T, one clock later)
vs_slot_sched   Sample frame and slot table     arm_i, run_i, smp_i, restart_i
                                                (RESTART_T), thk_i, r_acc_i (R
                                                accumulator of vs_corr); ram_req_o,
                                                ram_rsp_i, mul_req_o, rd_req_i,
                                                rd_ready_o, rd_rsp_o, frame_end_o
                                                (FEND_T)
vs_corr         Slot table, Bit-true            mul_rsp_i, frame_end_i; r_acc_o,
                arithmetic                      res_o (RES_T, frame cycle 18)
vs_cordic       Bit-true arithmetic (CORDIC)    flush_i, req_i (CREQ_T); req_ready_o,
                                                rsp_o (CRSP_T, 16 clocks later)
vs_detect       Detection                       arm_i, thresh_i, smp_i, clip_i,
                                                overrun_i, res_i, cordic_ready_i,
                                                cordic_rsp_i; run_o, restart_o,
                                                thk_o, cordic_req_o, hdr_o (HDR_T),
                                                det_o, sym_start_o, cfo_o,
                                                cfo_valid_o, frozen_o, state_o
vs_readout      Readout                         arm_i, frozen_i, hdr_i, ro_next_i
                                                (synchronized level), rd_ready_i,
                                                rd_rsp_i; rd_req_o, ro_data_o,
                                                ro_valid_o, ro_last_o
volley_sync     Interface                       the block's ports; instances only
==============  ==============================  ====================================

Signals between units
---------------------

* ``run_o`` of vs_detect is high in SEARCH to POST; the scheduler samples
  it in cycle 0 of each frame.
* ``restart_o`` is a one-clock command, sent in cycle 36 of the deciding
  frame, and on the arm pulse the scheduler itself restarts at index 0
  in the coarse configuration.
* ``thk_o`` is the registered thK of the last arm (section *Bit-true
  arithmetic*), stable from the clock after the arm pulse.
* ``frame_end_o`` is the scheduler's strobe in cycle 18 with the frame's
  index and configuration; ``res_o`` of vs_corr is that strobe with the
  accumulator values.
* ``hdr_o`` is stable from the clock frozen_o rises until the next arm.

The SRAM macro
--------------

vs_ring_ram holds two samples per 64-bit word of
RM_IHPSG13_1P_2048x64_c2_bm_bist: ring address a is word a >> 1, lane
a mod 2, lane 0 in bits 23..0 and lane 1 in bits 55..32. A write sets
the bit mask of its lane only; the BIST ports are tied inactive
(A_BIST_EN = 0) and A_DLY = 1. The address, data, mask and enables come
from the scheduler's request flops through wiring and one gate; the
output reaches the scheduler's or the readout's capture flop through
the lane mux, whose select is a flop of the wrapper, and the capture
register's load enable (the cell library has no enable flop, so that
is a second 2:1 mux). With the macro's 9.05 ns clock-to-out at the slow
corner this leaves about 2.5 ns for two muxes and setup. The same
module name is the PDK macro under synthesis and the project's own
behavioral model (``rtl/sim/``) in simulation, which starts with
random contents.

// volley-sync synthesis file list, in dependency order; paths from the repository root.
rtl/vs_pkg.sv
rtl/vs_sync.sv
rtl/vs_front.sv
rtl/vs_ring_ram.sv
rtl/vs_mul.sv
rtl/vs_slot_sched.sv
rtl/vs_corr.sv
rtl/vs_cordic.sv
rtl/vs_detect.sv
rtl/vs_readout.sv
rtl/volley_sync.sv

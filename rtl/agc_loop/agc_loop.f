// agc_loop synthesis file list, in dependency order; paths from the repository root.
rtl/agc_loop/agc_pkg.sv
rtl/agc_loop/agc_front.sv
rtl/agc_loop/agc_mul.sv
rtl/agc_loop/agc_meter.sv
rtl/agc_loop/agc_log.sv
rtl/agc_loop/agc_hold.sv
rtl/agc_loop/agc_ctrl.sv
rtl/agc_loop/agc_loop.sv

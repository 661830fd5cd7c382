# agc_loop: no change by the loop during blanking, blank_len samples blanked after
# every restart, no change in hold, gain within limits (agc_loop, "Proofs").
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_agc_blanking agc_pkg.sv agc_front.sv agc_mul.sv agc_meter.sv agc_log.sv agc_hold.sv agc_ctrl.sv agc_loop.sv fv_agc_blanking.sv
prep -top fv_agc_blanking

[files]
rtl/agc_loop/agc_pkg.sv
rtl/agc_loop/agc_front.sv
rtl/agc_loop/agc_mul.sv
rtl/agc_loop/agc_meter.sv
rtl/agc_loop/agc_log.sv
rtl/agc_loop/agc_hold.sv
rtl/agc_loop/agc_ctrl.sv
rtl/agc_loop/agc_loop.sv
tests/agc_loop/formal/fv_agc_blanking.sv

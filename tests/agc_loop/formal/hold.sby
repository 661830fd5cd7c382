# agc_hold: the hold exactly until hold_max accepted samples, hold_tmo_o on the
# release (agc_loop, "Proofs"); hold_max 0 (the default), 1, 3, 500 and 65,535.
[tasks]
m0
m1
m3
m500
m65535

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
m0: read_slang -D FORMAL --top fv_agc_hold agc_pkg.sv agc_hold.sv fv_agc_hold.sv
m1: read_slang -D FORMAL --top fv_agc_hold -G HOLD_MAX=1 agc_pkg.sv agc_hold.sv fv_agc_hold.sv
m3: read_slang -D FORMAL --top fv_agc_hold -G HOLD_MAX=3 agc_pkg.sv agc_hold.sv fv_agc_hold.sv
m500: read_slang -D FORMAL --top fv_agc_hold -G HOLD_MAX=500 agc_pkg.sv agc_hold.sv fv_agc_hold.sv
m65535: read_slang -D FORMAL --top fv_agc_hold -G HOLD_MAX=65535 agc_pkg.sv agc_hold.sv fv_agc_hold.sv
prep -top fv_agc_hold

[files]
rtl/agc_loop/agc_pkg.sv
rtl/agc_loop/agc_hold.sv
tests/agc_loop/formal/fv_agc_hold.sv

# agc_ctrl: gain within limits, step bounds and the proportional law, no change in
# hold or while disabled, the load rule, the settled rule (agc_loop, "Proofs").
[tasks]
dflt
alt
wide

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
dflt: read_slang -D FORMAL --top fv_agc_ctrl agc_pkg.sv agc_ctrl.sv fv_agc_ctrl.sv
alt: read_slang -D FORMAL --top fv_agc_ctrl -G CFG_SEL=1 agc_pkg.sv agc_ctrl.sv fv_agc_ctrl.sv
wide: read_slang -D FORMAL --top fv_agc_ctrl -G CFG_SEL=2 agc_pkg.sv agc_ctrl.sv fv_agc_ctrl.sv
prep -top fv_agc_ctrl

[files]
rtl/agc_loop/agc_pkg.sv
rtl/agc_loop/agc_ctrl.sv
tests/agc_loop/formal/fv_agc_ctrl.sv

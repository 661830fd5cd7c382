# vs_front: pacing, early strobes, sticky flags (specification, "Proofs").
[tasks]
cps16
cps255

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
cps16: read_slang -D FORMAL --top fv_front vs_pkg.sv vs_front.sv fv_front.sv
cps255: read_slang -D FORMAL --top fv_front -G CLKS_PER_SAMPLE=255 vs_pkg.sv vs_front.sv fv_front.sv
prep -top fv_front

[files]
rtl/vs_pkg.sv
rtl/vs_front.sv
tests/formal/fv_front.sv

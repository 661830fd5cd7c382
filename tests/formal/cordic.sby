# vs_cordic: answer 16 clocks after acceptance, flush (specification, "Proofs").
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_cordic vs_pkg.sv vs_cordic.sv fv_cordic.sv
prep -top fv_cordic

[files]
rtl/vs_pkg.sv
rtl/vs_cordic.sv
tests/formal/fv_cordic.sv

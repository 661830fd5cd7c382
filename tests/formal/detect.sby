# vs_detect: legal states, state outputs, restart commands (specification, "Proofs").
[options]
mode prove
depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_detect vs_pkg.sv vs_detect.sv fv_detect.sv
prep -top fv_detect

[files]
rtl/vs_pkg.sv
rtl/vs_detect.sv
tests/formal/fv_detect.sv

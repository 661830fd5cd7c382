# vs_mul: response, tag and product one clock after the request (specification, "Proofs").
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_mul vs_pkg.sv vs_mul.sv fv_mul.sv
prep -top fv_mul

[files]
rtl/vs_pkg.sv
rtl/vs_mul.sv
tests/formal/fv_mul.sv

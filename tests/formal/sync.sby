# vs_sync: two-flop level and registered edge pulse (specification, "Proofs").
[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_sync vs_sync.sv fv_sync.sv
prep -top fv_sync

[files]
rtl/vs_sync.sv
tests/formal/fv_sync.sv

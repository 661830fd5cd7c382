# vs_slot_sched: the slot table on the ports (specification, "Proofs").
[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_slot_sched vs_pkg.sv vs_slot_sched.sv fv_slot_sched.sv
prep -top fv_slot_sched

[files]
rtl/vs_pkg.sv
rtl/vs_slot_sched.sv
tests/formal/fv_slot_sched.sv

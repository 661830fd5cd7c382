# The engine invariant: P and R equal the direct sums at every result, on a reduced
# configuration (specification, "Proofs"). The task
# bounded is what make formal runs; induction is the unbounded attempt, which did
# not decide within the target's time (see the specification).
[tasks]
bounded
induction

[options]
bounded: mode bmc
bounded: depth 40
induction: mode prove
induction: depth 20

[engines]
bounded: abc bmc3
induction: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fv_engine vs_pkg.sv vs_slot_sched.sv vs_mul.sv vs_corr.sv fv_engine.sv
prep -top fv_engine

[files]
rtl/vs_pkg.sv
rtl/vs_slot_sched.sv
rtl/vs_mul.sv
rtl/vs_corr.sv
tests/formal/fv_engine.sv

# The engine invariant: P and R equal the direct sums at every result, on a reduced
# configuration (specification, "Proofs", "The engine invariant"). Unbounded by
# induction: the slide lemma of the window sums (slide_w2, slide_w4, one task per
# window length), then the harness's invariants in four groups (control, sum_r,
# sum_pre, sum_pim), each with the others as its hypothesis. bounded: from reset.
[tasks]
slide_w2
slide_w4
control
sum_r
sum_pre
sum_pim
bounded

[options]
slide_w2: mode prove
slide_w2: depth 1
slide_w4: mode prove
slide_w4: depth 1
control: mode prove
control: depth 1
sum_r: mode prove
sum_r: depth 1
sum_pre: mode prove
sum_pre: depth 1
sum_pim: mode prove
sum_pim: depth 1
bounded: mode bmc
bounded: depth 40

[engines]
slide_w2: smtbmc yices
slide_w4: smtbmc yices
control: smtbmc yices
sum_r: smtbmc yices
sum_pre: smtbmc bitwuzla
sum_pim: smtbmc bitwuzla
bounded: abc bmc3

[script]
slide_w2: read_slang -G WIN=2 --top fv_engine_slide vs_pkg.sv fv_engine_sums_pkg.sv fv_engine_slide.sv
slide_w4: read_slang -G WIN=4 --top fv_engine_slide vs_pkg.sv fv_engine_sums_pkg.sv fv_engine_slide.sv
slide_w2: prep -top fv_engine_slide
slide_w4: prep -top fv_engine_slide
control: read_slang -D FORMAL -G GOAL=1 --top fv_engine vs_pkg.sv vs_slot_sched.sv vs_mul.sv vs_corr.sv fv_engine_sums_pkg.sv fv_engine.sv
sum_r: read_slang -D FORMAL -G GOAL=2 --top fv_engine vs_pkg.sv vs_slot_sched.sv vs_mul.sv vs_corr.sv fv_engine_sums_pkg.sv fv_engine.sv
sum_pre: read_slang -D FORMAL -G GOAL=3 --top fv_engine vs_pkg.sv vs_slot_sched.sv vs_mul.sv vs_corr.sv fv_engine_sums_pkg.sv fv_engine.sv
sum_pim: read_slang -D FORMAL -G GOAL=4 --top fv_engine vs_pkg.sv vs_slot_sched.sv vs_mul.sv vs_corr.sv fv_engine_sums_pkg.sv fv_engine.sv
bounded: read_slang -D FORMAL -G GOAL=5 --top fv_engine vs_pkg.sv vs_slot_sched.sv vs_mul.sv vs_corr.sv fv_engine_sums_pkg.sv fv_engine.sv
control: prep -top fv_engine
sum_r: prep -top fv_engine
sum_pre: prep -top fv_engine
sum_pim: prep -top fv_engine
bounded: prep -top fv_engine

[files]
rtl/vs_pkg.sv
rtl/vs_slot_sched.sv
rtl/vs_mul.sv
rtl/vs_corr.sv
tests/formal/fv_engine_sums_pkg.sv
tests/formal/fv_engine_slide.sv
tests/formal/fv_engine.sv

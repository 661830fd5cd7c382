# Elaboration check of chan_est as synthesis sees it (run by `make elab`).
# Fails on an unresolved module, a latch, a combinational loop, an undriven or a
# multiply driven net, or an inferred memory instead of the macro, which is a
# black box read from the PDK.
if {![info exists ::env(PDK_ROOT)]} {
    error "PDK_ROOT is not set"
}
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
set macro $sram/RM_IHPSG13_1P_512x64_c2_bm_bist.v
if {![file exists $macro]} {
    error "SRAM macro model not found under PDK_ROOT: $macro"
}
# The functional view keeps the PDK model free of its timing checks; -lib keeps
# only the ports, so the macro stays a black box.
yosys read_verilog -lib -DFUNCTIONAL $macro
yosys read_slang -D SYNTHESIS --top chan_est -f rtl/chan_est/chan_est.f
yosys hierarchy -check -top chan_est
yosys proc
yosys flatten
yosys opt_clean

# proc turns an incompletely assigned combinational signal into a latch cell.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# check -assert fails on logic loops, multiple drivers and used-but-undriven wires.
yosys check -assert
# The table and the copy buffer are one macro; nothing is inferred.
yosys select -assert-count 1 t:RM_IHPSG13_1P_512x64_c2_bm_bist
yosys select -assert-none t:\$mem t:\$mem_v2
yosys stat

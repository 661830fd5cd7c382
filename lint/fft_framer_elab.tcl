# Elaboration check of fft_framer as synthesis sees it (run by `make elab`).
# Fails on an unresolved module, a latch, a combinational loop, an undriven or a
# multiply driven net, or an inferred memory instead of the macros, which are
# black boxes read from the PDK.
if {![info exists ::env(PDK_ROOT)]} {
    error "PDK_ROOT is not set"
}
set sram $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
foreach name {RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_256x32_c2_bm_bist} {
    set macro $sram/$name.v
    if {![file exists $macro]} {
        error "SRAM macro model not found under PDK_ROOT: $macro"
    }
    # The functional view keeps the PDK model free of its timing checks; -lib
    # keeps only the ports, so the macro stays a black box.
    yosys read_verilog -lib -DFUNCTIONAL $macro
}
yosys read_slang -D SYNTHESIS --top fft_framer -f rtl/fft_framer/fft_framer.f
yosys hierarchy -check -top fft_framer
yosys proc
yosys flatten
yosys opt_clean

# proc turns an incompletely assigned combinational signal into a latch cell.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# check -assert fails on logic loops, multiple drivers and used-but-undriven wires.
yosys check -assert
# The ring is one macro, the two window buffers four banks; nothing is inferred.
yosys select -assert-count 1 t:RM_IHPSG13_1P_1024x64_c2_bm_bist
yosys select -assert-count 4 t:RM_IHPSG13_1P_256x32_c2_bm_bist
yosys select -assert-none t:\$mem t:\$mem_v2
yosys stat

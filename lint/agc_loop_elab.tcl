# Elaboration check of agc_loop as synthesis sees it (run by `make elab`).
# Fails on an unresolved module, a latch, a combinational loop, an undriven or a
# multiply driven net, or an inferred memory (the block has no RAM at all).
yosys read_slang -D SYNTHESIS --top agc_loop -f rtl/agc_loop/agc_loop.f
yosys hierarchy -check -top agc_loop
yosys proc
yosys flatten
yosys opt_clean

# proc turns an incompletely assigned combinational signal into a latch cell.
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
# check -assert fails on logic loops, multiple drivers and used-but-undriven wires.
yosys check -assert
# The level tables are constants, never a memory.
yosys select -assert-none t:\$mem t:\$mem_v2
# One multiplier in the whole block.
yosys select -assert-count 1 t:\$mul
yosys stat

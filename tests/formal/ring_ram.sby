# vs_ring_ram on a proof model of the macro: read returns the last write (specification, "Proofs").
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_ring_ram vs_pkg.sv fv_sram_model.sv vs_ring_ram.sv fv_ring_ram.sv
prep -top fv_ring_ram

[files]
rtl/vs_pkg.sv
tests/formal/fv_sram_model.sv
rtl/vs_ring_ram.sv
tests/formal/fv_ring_ram.sv

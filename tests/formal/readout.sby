# vs_readout: four-phase handshake and stream length (specification, "Proofs").
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_readout vs_pkg.sv vs_readout.sv fv_readout.sv
prep -top fv_readout

[files]
rtl/vs_pkg.sv
rtl/vs_readout.sv
tests/formal/fv_readout.sv

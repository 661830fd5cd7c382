# ff_fft_ctrl: bank ownership, buffer phases, load and unload handshakes, whole
# windows and the abandon rule of the transform engine (fft_framer, "Proofs").
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_ff_engine ff_pkg.sv ff_fft_ctrl.sv fv_ff_engine.sv
prep -top fv_ff_engine

[files]
rtl/fft_framer/ff_pkg.sv
rtl/fft_framer/ff_fft_ctrl.sv
tests/fft_framer/formal/fv_ff_engine.sv

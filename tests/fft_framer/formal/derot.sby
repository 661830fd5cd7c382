# ff_derot: fixed latency, first, last and meta, flush by an abandon (fft_framer, "Proofs").
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_ff_derot ff_pkg.sv ff_derot.sv fv_ff_derot.sv
prep -top fv_ff_derot

[files]
rtl/fft_framer/ff_pkg.sv
rtl/fft_framer/ff_derot.sv
tests/fft_framer/formal/fv_ff_derot.sv

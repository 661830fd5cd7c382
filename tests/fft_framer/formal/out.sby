# ff_out: the output hold rule, the stream at the ports, whole windows, flags and
# counts with the abandon count (fft_framer, "Proofs").
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fv_ff_out ff_pkg.sv ff_out.sv fv_ff_out.sv
prep -top fv_ff_out

[files]
rtl/fft_framer/ff_pkg.sv
rtl/fft_framer/ff_out.sv
tests/fft_framer/formal/fv_ff_out.sv

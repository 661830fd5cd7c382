# ff_framer with ff_front and ff_loader: window geometry, start and drop decisions,
# window and abandon commands, ring port, stream to the derotator (fft_framer, "Proofs").
[tasks]
cp128
cp487
cp495_bo0
cp0

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
cp128: read_slang -D FORMAL -D FV_PHASE --top fv_ff_framer ff_pkg.sv ff_front.sv ff_loader.sv ff_framer.sv fv_ff_framer.sv
cp487: read_slang -D FORMAL --top fv_ff_framer -G CP_LEN=487 ff_pkg.sv ff_front.sv ff_loader.sv ff_framer.sv fv_ff_framer.sv
cp495_bo0: read_slang -D FORMAL --top fv_ff_framer -G CP_LEN=495 -G CP_BACKOFF=0 ff_pkg.sv ff_front.sv ff_loader.sv ff_framer.sv fv_ff_framer.sv
cp0: read_slang -D FORMAL -D FV_PHASE --top fv_ff_framer -G CP_LEN=0 ff_pkg.sv ff_front.sv ff_loader.sv ff_framer.sv fv_ff_framer.sv
prep -top fv_ff_framer

[files]
rtl/fft_framer/ff_pkg.sv
rtl/fft_framer/ff_front.sv
rtl/fft_framer/ff_loader.sv
rtl/fft_framer/ff_framer.sv
tests/fft_framer/formal/fv_ff_framer.sv

`verilator_config
// Lint waivers for the fft_framer RTL. Every waiver names its file and its reason.
// None is needed today: the units pass Verilator -Wall as written (the two local
// lint_off pairs in the sources carry their reasons beside them).

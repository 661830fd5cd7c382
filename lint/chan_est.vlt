`verilator_config
// Lint waivers for the chan_est RTL. Every waiver names its file and its reason.
// None is needed today: the units pass Verilator -Wall as written (the local
// lint_off pairs in the sources carry their reasons beside them).

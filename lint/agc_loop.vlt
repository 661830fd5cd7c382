`verilator_config
// Lint waivers for the agc_loop RTL. Every waiver names its file and its reason.
// None is needed today: the block passes Verilator -Wall as written.

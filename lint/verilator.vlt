`verilator_config
// Verilator lint waivers for the RTL. Every waiver names its file and its reason.

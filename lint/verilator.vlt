`verilator_config
// Lint waivers for the RTL. Every waiver names its file and its reason.
// The top level leaves three unit outputs open on purpose: the arm synchronizer's
// level (only its edge arms), the ro_next synchronizer's edge (the readout runs its
// phases on the level) and the detector's state (an observation point for benches).
lint_off -rule PINCONNECTEMPTY -file "*rtl/volley_sync.sv"

`verilator_config
// Bench code is not measured: line and branch figures are of the RTL only.
coverage_off -file "tests/agc_loop/unit/*"
coverage_off -file "tests/agc_loop/top/*"
coverage_off -file "tests/agc_loop/common/*"
// The cover modules' own lines are not measured, only their cover points.
coverage_off -file "tests/agc_loop/coverage/*"
// agc_ctrl: naf_digits runs only at elaboration (it computes the localparams
// RECIP_POS and RECIP_NEG); no line of it executes in simulation.
coverage_off -file "rtl/agc_loop/agc_ctrl.sv" -lines 63-81
// agc_ctrl: the shift-and-add loops test the reciprocal's digits, which are constants
// of the configuration, so in each configuration one side of every test is never taken;
// the products are checked by the proportional step's value (proof agc_ctrl, a_acq_value;
// agc_unit_ctrl against the model).
coverage_off -file "rtl/agc_loop/agc_ctrl.sv" -lines 149-156
coverage_off -file "rtl/agc_loop/agc_ctrl.sv" -lines 162-169
// agc_ctrl: the meter raises an event only with win_end or clip_over (agc_meter, meas_o),
// so the decision's fall-through of "else if (lvl_i.win_end)" cannot happen.
coverage_off -file "rtl/agc_loop/agc_ctrl.sv" -lines 197

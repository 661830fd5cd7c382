`verilator_config
// Bench code is not measured: line and branch figures are of the RTL only.
coverage_off -file "tests/unit/*"
coverage_off -file "tests/top/*"
coverage_off -file "tests/common/*"
// The cover modules' own lines are not measured, only their cover points.
coverage_off -file "tests/coverage/vs_cov_*"

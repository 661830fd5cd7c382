`verilator_config
// Bench code is not measured: line and branch figures are of the RTL only.
coverage_off -file "tests/fft_framer/unit/*"
coverage_off -file "tests/fft_framer/top/*"
coverage_off -file "tests/fft_framer/common/*"
// The cover modules' own lines are not measured, only their cover points.
coverage_off -file "tests/fft_framer/coverage/*"

# fft_framer timing constraints: one 80 MHz clock, delays on all ports.
current_design fft_framer

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# The sample stream, the pulse and the offset come from logic on the same clock
# (the ADC interface and volley_sync's output flops); the quasi-static settings
# and the consumer's ready likewise, constrained like the others so that no
# timing exception is needed.
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {smp_valid_i smp_i_i[*] smp_q_i[*]}]
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {sym_start_i cfo_i[*] cfo_valid_i}]
set_input_delay [expr 0.3 * $clk_period] -clock clk \
  [get_ports {enable_i ref_windows_i[*] sym_count_i[*] inverse_i clr_i out_ready_i}]
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports rst_n]
set_output_delay [expr 0.3 * $clk_period] -clock clk [all_outputs]

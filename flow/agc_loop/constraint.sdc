# agc_loop timing constraints: one 80 MHz clock, delays on all ports.
current_design agc_loop

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Sample inputs, enable and hold (volley_sync's det_o) come from flops on the same
# clock; target_i is quasi-static (latched at the enable edge) and constrained like
# the others, so that the flow buffers it and no timing exception is needed.
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {smp_valid_i smp_i_i[*] smp_q_i[*]}]
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {enable_i hold_i target_i[*]}]
# The host's gain load comes from a flop of the host interface on the same clock.
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {load_i load_gain_i[*]}]
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports rst_n]
set_output_delay [expr 0.3 * $clk_period] -clock clk [all_outputs]

# volley_sync timing constraints: one 80 MHz clock, delays on all ports.
current_design volley_sync

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Synchronous sample inputs come from the ADC interface logic on the same clock.
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {smp_valid_i smp_i_i[*] smp_q_i[*]}]
# arm_i and ro_next_i are asynchronous pins behind two-flop synchronizers, and
# thresh_i is quasi-static (held around arm): constrained like the others so that
# the flow buffers them, with no timing exception needed.
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {arm_i ro_next_i thresh_i[*]}]
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports rst_n]
set_output_delay [expr 0.3 * $clk_period] -clock clk [all_outputs]

# chan_est timing constraints: one 80 MHz clock, delays on all ports.
current_design chan_est

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# The input stream comes from the framer's output flops on the same clock, the
# consumer's ready and the load port from logic on the same clock; the
# quasi-static ref_windows_i and clr_i are constrained like the others so that no
# timing exception is needed.
set_input_delay [expr 0.3 * $clk_period] -clock clk \
  [get_ports {in_valid_i in_i_i[*] in_q_i[*] in_bin_i[*] in_last_i in_kind_i in_index_i[*] in_exp_i[*]}]
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports {out_ready_i ref_windows_i[*] clr_i}]
set_input_delay [expr 0.3 * $clk_period] -clock clk \
  [get_ports {ld_valid_i ld_clear_i ld_bin_i[*] ld_i_i[*] ld_q_i[*]}]
set_input_delay [expr 0.3 * $clk_period] -clock clk [get_ports rst_n]
set_output_delay [expr 0.3 * $clk_period] -clock clk [all_outputs]

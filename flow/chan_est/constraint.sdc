# chan_est timing constraints: one 80 MHz clock, a minimum and a maximum delay on
# every port.
current_design chan_est

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 0.25 [get_clocks clk]

# Every port has a minimum and a maximum delay.
# - Maximum: every output of the receiver's blocks is driven from a flop (each
#   block's Interface chapter), so an output must be at its pin within 0.3 of the
#   period (-max 0.7 T) and an input may arrive that late (-max 0.3 T); the two
#   sides of a block-to-block connection then add up to the period.
# - Minimum, input from a flop on the same clock: its clock-to-q, 0.1 ns at the fast
#   corner (sg13g2_dfrbp_1, lightly loaded). The skew between the two blocks' clock
#   trees is the clock uncertainty above, which STA takes off the hold check too.
# - Minimum, input of unknown source (asynchronous, quasi-static, reset): 0.
# - Minimum, output: minus the receiving flop's hold time, at most 0.1 ns at either
#   corner (sg13g2_dfrbp_1), so an output may not change before 0.1 ns after the edge.
set in_max [expr 0.3 * $clk_period]
set out_max [expr 0.7 * $clk_period]
set in_min_flop 0.1
set in_min_unknown 0.0
set out_min -0.1

# in_delay min ports: a -min and a -max input delay on the ports.
proc in_delay { min ports } {
  set_input_delay -max $::in_max -clock clk $ports
  set_input_delay -min $min -clock clk $ports
}

# The input stream comes from the framer's output flops on the same clock.
in_delay $in_min_flop \
  [get_ports {in_valid_i in_i_i[*] in_q_i[*] in_bin_i[*] in_last_i in_kind_i in_index_i[*] in_exp_i[*]}]
# The framer's pulse and offset are the nets of its own inputs, from volley_sync's
# output flops, constrained as the framer constrains them.
in_delay $in_min_flop [get_ports {sym_start_i cfo_i[*] cfo_valid_i}]
# The consumer's ready and the load port come from logic on the same clock that is
# not known here; the quasi-static ref_windows_i, enable_i and clr_i are constrained
# like the others so that no timing exception is needed.
in_delay $in_min_unknown [get_ports {out_ready_i ref_windows_i[*] enable_i clr_i}]
in_delay $in_min_unknown [get_ports {ld_valid_i ld_clear_i ld_bin_i[*] ld_i_i[*] ld_q_i[*]}]
# rst_n comes through the integrator's reset controller and its tree.
in_delay $in_min_unknown [get_ports rst_n]

set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

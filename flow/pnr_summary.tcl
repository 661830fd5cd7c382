# Layout summary of one block: reads the flow's final reports, logs and database
# (run by the flow's own make target "run", which sets its paths and corners) and
# prints one summary; exits 1 on a violation or on anything it cannot find or parse.

source $::env(SCRIPTS_DIR)/load.tcl

set failures {}
set lines {}
proc fail { msg } { lappend ::failures $msg }
proc line { name value } { lappend ::lines [format "%-34s %s" "$name:" $value] }

# A file's text; a missing file is a failure.
proc read_text { path } {
  if { ![file isfile $path] } { error "missing $path" }
  set fh [open $path r]
  set text [read $fh]
  close $fh
  return $text
}

# One number: the first capture of a pattern that must match exactly once.
proc one_number { text pattern what } {
  set found [regexp -all -inline -line -- $pattern $text]
  if { [llength $found] != 2 || ![string is double -strict [lindex $found 1]] } {
    error "cannot read $what"
  }
  return [lindex $found 1]
}

# A figure of a metrics file (one "key": value per line); a key written twice
# counts by its last value, as a JSON reader takes it.
proc metric { text key } {
  set found [regexp -all -inline -line "^\\s*\"$key\":\\s*(\[-+0-9.eE\]+),?\\s*$" $text]
  if { [llength $found] == 0 || ![string is double -strict [lindex $found end]] } {
    error "cannot read metric $key"
  }
  return [lindex $found end]
}

if { [catch {
  set design $::env(DESIGN_NAME)
  set results $::env(RESULTS_DIR)
  set reports $::env(REPORTS_DIR)
  set logs $::env(LOG_DIR)
  set finish_rpt [read_text $reports/6_finish.rpt]
  set finish_json [read_text $logs/6_report.json]
  set route_json [read_text $logs/5_2_route.json]
  set route_log [read_text $logs/5_2_route.log]
  set drc_rpt [read_text $reports/5_route_drc.rpt]
  set sdc [read_text $results/6_final.sdc]
  if { ![file isfile $results/6_final.spef] } { error "missing $results/6_final.spef" }

  # Routing: every signal net of the final database has wires; router DRC.
  load_design 6_final.odb 6_final.sdc
  set block [ord::get_db_block]
  set nets 0
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } { continue }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } { continue }
    incr nets
    if { [$net getWire] == "NULL" } { incr unrouted }
  }
  if { $nets == 0 } { error "no signal nets in 6_final.odb" }
  line "signal nets routed" "[expr { $nets - $unrouted }] of $nets (unrouted: $unrouted)"
  if { $unrouted != 0 } { fail "$unrouted unrouted nets" }

  set drc_metric [metric $route_json detailedroute__route__drc_errors]
  set drc_listed [regexp -all -line {^\s*violation type:} $drc_rpt]
  set drc_log [one_number [lindex [regexp -all -inline -line \
    {^.*Number of violations = [0-9]+\.?$} $route_log] end] {= ([0-9]+)} "the router's last violation count"]
  line "router DRC violations" "$drc_metric (report: $drc_listed, last router iteration: $drc_log)"
  if { $drc_metric != 0 || $drc_listed != 0 || $drc_log != 0 } {
    fail "router DRC violations: [expr { max($drc_metric, $drc_listed, $drc_log) }]"
  }
  set antenna [metric $route_json detailedroute__antenna__violating__nets]
  line "antenna violating nets" $antenna
  if { $antenna != 0 } { fail "$antenna nets with antenna violations" }

  # Timing at each corner on the extracted parasitics, as the final report has it.
  set_propagated_clock [all_clocks]
  read_spef $results/6_final.spef
  set clocks [all_clocks]
  if { [llength $clocks] == 0 } { error "no clock in 6_final.sdc" }
  foreach clk $clocks {
    line "clock [get_name $clk] period" [format "%.3f ns" [get_property $clk period]]
    if { [info exists ::env(PNR_CLOCK_PERIOD)]
         && abs([get_property $clk period] - $::env(PNR_CLOCK_PERIOD)) > 1e-6 } {
      fail "clock [get_name $clk] period is not $::env(PNR_CLOCK_PERIOD) ns"
    }
  }
  line "minimum period (6_finish.rpt)" "[one_number $finish_rpt \
    {period_min = ([-0-9.]+) fmax} "the minimum clock period"] ns"
  if { [lsort $::env(CORNERS)] ne {fast slow} } { fail "corners are not slow and fast" }
  set worst(-max) 1e30
  set worst(-min) 1e30
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup -max hold -min} {
      set slack [worst_slack -corner $corner $min_max]
      if { ![string is double -strict $slack] || abs($slack) > 1e29 } {
        error "no $check slack at corner $corner"
      }
      line "worst $check slack, $corner" [format "%+.3f ns" $slack]
      if { $slack < 0 } { fail "negative $check slack at corner $corner" }
      if { $slack < $worst($min_max) } { set worst($min_max) $slack }
    }
  }
  # The corners' worst agrees with the flow's own final figures.
  foreach {key min_max} {finish__timing__setup__ws -max finish__timing__hold__ws -min} {
    if { abs([metric $finish_json $key] - $worst($min_max)) > 0.001 } {
      error "worst slack over the corners differs from $key"
    }
  }
  foreach {what key} {setup finish__timing__drv__setup_violation_count
                      hold finish__timing__drv__hold_violation_count} {
    set count [metric $finish_json $key]
    if { $count != 0 } { fail "$count $what violations (6_report.json)" }
  }
  # Electrical rules: slew and capacitance fail; the platform's fanout limit of 8 is
  # a guideline that the clock tree's leaf buffers exceed, shown for the record.
  set slew_count [one_number $finish_rpt {^max slew violation count ([0-9]+)} "slew violations"]
  set cap_count [one_number $finish_rpt {^max cap violation count ([0-9]+)} "capacitance violations"]
  set fanout_count [one_number $finish_rpt {^max fanout violation count ([0-9]+)} "fanout violations"]
  line "max slew, cap violations" "$slew_count, $cap_count"
  line "max fanout violations" "$fanout_count (a guideline, not failed)"
  if { $slew_count != 0 || $cap_count != 0 } { fail "max slew or capacitance violations" }
  # Delays on all ports: the timing setup check finds no port without its delay, no
  # unconstrained endpoint, no unclocked register and no combinational loop.
  check_setup -verbose > $reports/pnr_check_setup.txt
  set setup_check [string trim [read_text $reports/pnr_check_setup.txt]]
  if { $setup_check eq "" } {
    line "timing setup check" "clean: every port has its delay"
  } else {
    line "timing setup check" "[regexp -all -line {^Warning} $setup_check] warnings"
    fail "timing setup check: [lindex [split $setup_check \n] 0] (pnr_check_setup.txt)"
  }
  # Hold at the ports: every data port has a minimum and a maximum delay of its own
  # in the final SDC, the minimum below the maximum. write_sdc writes a delay whose
  # minimum equals its maximum once, without -min or -max: such a port's hold check
  # is made against its setup budget and cannot fail, so it fails here.
  set clock_ports {}
  foreach clk $clocks {
    foreach source [get_property $clk sources] { lappend clock_ports [get_full_name $source] }
  }
  array set delay {}
  foreach sdc_line [split $sdc \n] {
    if { ![regexp {^set_(input|output)_delay\s} $sdc_line] } { continue }
    if { ![regexp {^set_(input|output)_delay\s+([-+0-9.eE]+)\s.*\[get_ports \{([^\}]+)\}\]\s*$} \
           $sdc_line -> dir value port] } {
      error "cannot read the port delay line: $sdc_line"
    }
    set kind [expr { [regexp {\s-min\s} $sdc_line] ? "min" : ([regexp {\s-max\s} $sdc_line] ? "max" : "both") }]
    lappend delay($dir,$kind,$port) $value
  }
  set ports_checked 0
  set port_faults {}
  foreach bterm [$block getBTerms] {
    if { [$bterm getSigType] in {POWER GROUND} } { continue }
    set port [$bterm getName]
    if { $port in $clock_ports } { continue }
    set dir [expr { [$bterm getIoType] eq "OUTPUT" ? "output" : "input" }]
    incr ports_checked
    if { [info exists delay($dir,both,$port)] } {
      lappend port_faults "$port: one delay for minimum and maximum"
    } elseif { ![info exists delay($dir,min,$port)] || ![info exists delay($dir,max,$port)] } {
      lappend port_faults "$port: no $dir delay [expr { [info exists delay($dir,min,$port)] ? "-max" : "-min" }]"
    } elseif { [llength $delay($dir,min,$port)] != 1 || [llength $delay($dir,max,$port)] != 1 } {
      lappend port_faults "$port: more than one $dir delay of a kind"
    } elseif { $delay($dir,min,$port) >= $delay($dir,max,$port) } {
      lappend port_faults "$port: minimum delay not below the maximum"
    }
  }
  if { $ports_checked == 0 } { error "no data ports in 6_final.odb" }
  if { [llength $port_faults] == 0 } {
    line "port delays" "$ports_checked data ports, each with a minimum and a maximum"
  } else {
    line "port delays" "[llength $port_faults] of $ports_checked data ports without their own minimum"
    fail "port delays: [lindex $port_faults 0] ([llength $port_faults] ports)"
  }
  set exceptions [regexp -all -line \
    {^\s*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing)} $sdc]
  line "timing exceptions in the SDC" $exceptions

  # Size.
  set dbu [$block getDbUnitsPerMicron]
  set die [$block getDieArea]
  line "die" [format "%.2f x %.2f um (%.0f um2)" \
    [expr { ([$die xMax] - [$die xMin]) / double($dbu) }] \
    [expr { ([$die yMax] - [$die yMin]) / double($dbu) }] \
    [metric $finish_json finish__design__die__area]]
  line "core area" [format "%.0f um2" [metric $finish_json finish__design__core__area]]
  line "instances" [format "%d (standard cells %d, macros %d)" \
    [expr { int([metric $finish_json finish__design__instance__count]) }] \
    [expr { int([metric $finish_json finish__design__instance__count__stdcell]) }] \
    [expr { int([metric $finish_json finish__design__instance__count__macros]) }]]
  line "instance area" [format "%.0f um2" [metric $finish_json finish__design__instance__area]]
  line "utilization" [format "%.1f %%" \
    [expr { 100.0 * [metric $finish_json finish__design__instance__utilization] }]]
} msg] } {
  fail "cannot summarize: $msg"
}

set verdict [expr { [llength $failures] == 0 ? "PASS" : "FAIL" }]
set text "pnr summary of $::env(DESIGN_NAME) ($::env(RESULTS_DIR)):\n"
foreach summary_line $lines { append text "$summary_line\n" }
foreach failure $failures { append text "FAILED: $failure\n" }
append text "pnr summary: $verdict\n"
puts -nonewline $text
set fh [open $::env(REPORTS_DIR)/pnr_summary.txt w]
puts -nonewline $fh $text
close $fh
exit [expr { $verdict == "PASS" ? 0 : 1 }]

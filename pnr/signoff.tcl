# =============================================================================
# signoff.tcl : routed block figures at both corners
# =============================================================================
# Run by the flow's run target, which sets the platform and result folders.
# Every figure is printed as "signoff NAME VALUE" for the summary.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

proc figure {name value} {
  puts [format "signoff %-16s %s" $name $value]
}

# -----------------------------------------------------------------------------
# Cells and macros
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
    continue
  }
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {SIGNAL CLOCK}} {
      incr cells
      break
    }
  }
}
figure cells $cells
figure macros $macros

# -----------------------------------------------------------------------------
# Routed nets
# -----------------------------------------------------------------------------
# A net with fewer than two pins needs no wire.
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
figure nets $nets
figure unrouted_nets $unrouted

# -----------------------------------------------------------------------------
# DRC and placement
# -----------------------------------------------------------------------------
# A report with text but no violation read is a format that is not known.
proc drc_count {report} {
  if {![file exists $report]} {
    error "signoff: $report is missing"
  }
  set handle [open $report r]
  set text [read $handle]
  close $handle
  set violations [regexp -all -line {^\s*violation type:} $text]
  if {$violations == 0 && [string trim $text] ne ""} {
    error "signoff: $report holds no violation in the known form"
  }
  return $violations
}

# Last iteration of the router
figure drc_violations [drc_count $::env(REPORTS_DIR)/5_route_drc.rpt]

# Final layout, which the steps after routing may have changed
set final_report $::env(REPORTS_DIR)/6_signoff_drc.rpt
file delete -force $final_report
drt::check_drc -output_file $final_report
figure drc_final [drc_count $final_report]
figure antenna_violations [check_antennas]

# check_placement stops with an error on an overlap or an off-site cell.
figure illegal_placement [catch {check_placement}]

# Router's own checks
if {[info exists ::env(PNR_SIGNOFF_HOOK)]} {
  source $::env(PNR_SIGNOFF_HOOK)
}

# -----------------------------------------------------------------------------
# Clocks and constraints
# -----------------------------------------------------------------------------
set period 0
foreach clock [all_clocks] {
  set period [expr {max($period, [get_property $clock period])}]
}
figure clocks [llength [all_clocks]]
figure clock_period [format %.1f $period]

# Unclocked registers, ports without delays, unconstrained ends, loops
set faults 0
foreach kind {-no_input_delay -no_output_delay -multiple_clock -no_clock
              -unconstrained_endpoints -loops -generated_clocks} {
  if {![check_setup -verbose $kind]} {
    incr faults
  }
}
figure constraint_faults $faults

# Exceptions in the constraints that were timed
set handle [open $::env(RESULTS_DIR)/6_final.sdc r]
set text [read $handle]
close $handle
set exceptions [regexp -all -line {^\s*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing|set_case_analysis|set_clock_groups)\M} $text]
figure timing_exceptions $exceptions

# -----------------------------------------------------------------------------
# Worst slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  figure setup_$corner [format %.1f [worst_slack -max -corner $corner]]
  figure hold_$corner [format %.1f [worst_slack -min -corner $corner]]
}

# -----------------------------------------------------------------------------
# Port constraints
# -----------------------------------------------------------------------------
# Every used port but the clock must start or end a path at both delays.
# A port that reaches no cell, or only a tie cell, has no path to time.
proc port_is_used {port} {
  set net [get_nets -quiet -of_objects $port]
  if {$net eq ""} {
    return 0
  }
  foreach pin [get_pins -quiet -of_objects $net] {
    set cell [get_lib_cells -quiet -of_objects [get_cells -of_objects $pin]]
    if {$cell eq ""} {
      return 1
    }
    if {[llength [get_lib_pins -quiet -of_objects $cell -filter "direction == input"]] > 0} {
      return 1
    }
  }
  return 0
}

set unused 0
set untimed 0
foreach port [concat [all_inputs] [all_outputs]] {
  if {[get_full_name $port] eq "clk"} {
    continue
  }
  if {![port_is_used $port]} {
    incr unused
    continue
  }
  foreach kind {min max} {
    if {[llength [find_timing_paths -through $port -path_delay $kind]] == 0} {
      incr untimed
      puts "untimed port [get_full_name $port] ($kind)"
    }
  }
}
figure unused_ports $unused
figure untimed_ports $untimed
puts "signoff done"

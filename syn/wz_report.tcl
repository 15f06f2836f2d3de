# =============================================================================
# wz_report.tcl : Corner slack, cell count and area by unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(WZ_REPORT_DB) $::env(WZ_REPORT_SDC)

set final [expr { $::env(WZ_REPORT_STAGE) == "final" }]

# The reset net is one unbuffered net until placement, so synthesis times data pins only
if { $final } {
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  set sta_recovery_removal_checks_enabled 0
}
set failures {}

set summary {}
proc emit { line } {
  global summary
  puts $line
  lappend summary $line
}

# =============================================================================
# Slack per corner
# =============================================================================

emit "design $::env(DESIGN_NAME) build $::env(FLOW_VARIANT) stage $::env(WZ_REPORT_STAGE)"
emit [format "%-8s %-6s %12s %10s" corner check "worst (ps)" violators]
foreach corner {WC BC} {
  foreach check {max min} {
    # The worst path of every group, clock groups and the recovery and removal group alike,
    # and every endpoint with negative slack in any group
    set slack 0.0
    set ends [find_timing_paths -path_delay $check -scenes $corner -group_path_count 1]
    foreach path $ends {
      if { $path == [lindex $ends 0] || [$path slack] < $slack } {
        set slack [$path slack]
      }
    }
    set violators 0
    foreach path [find_timing_paths -path_delay $check -scenes $corner -group_path_count 1000000 \
      -endpoint_path_count 1 -slack_max 0] {
      if { [$path slack] < 0 } {
        incr violators
      }
    }
    set kind [expr { $check == "max" ? "setup" : "hold" }]
    emit [format "%-8s %-6s %12s %10d" $corner $kind \
      [expr { [llength $ends] ? [sta::format_time $slack 1] : "none" }] $violators]
    # Before layout only setup at the slow corner decides, because hold is repaired after clock tree synthesis
    if { ($slack < 0 || $violators > 0) && ($final || ($corner == "WC" && $check == "max")) } {
      lappend failures "$violators $kind violators at $corner"
    }
    if { ![llength $ends] } {
      lappend failures "no $kind path at $corner"
    }
  }
}

# =============================================================================
# Cells and area by unit
# =============================================================================

set block [ord::get_db_block]
set dbu [[$block getTech] getDbUnitsPerMicron]
array set cells {}
array set area {}
array set macros {}
foreach inst [$block getInsts] {
  set unit [lindex [split [$inst getName] "/"] 0]
  if { $unit == [$inst getName] } {
    set unit "(top)"
  }
  set master [$inst getMaster]
  # Fill, tap and endcap cells belong to no unit
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL} ||
       [string match ENDCAP* [$master getType]] } {
    continue
  }
  if { ![info exists cells($unit)] } {
    set cells($unit) 0
    set area($unit) 0.0
    set macros($unit) 0
  }
  if { [$master isBlock] } {
    incr macros($unit)
  } else {
    incr cells($unit)
  }
  set area($unit) [expr { $area($unit) + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}

emit ""
emit [format "%-24s %10s %8s %14s" unit cells macros "area (um2)"]
set total_cells 0
set total_macros 0
set total_area 0.0
foreach unit [lsort [array names cells]] {
  emit [format "%-24s %10d %8d %14.1f" $unit $cells($unit) $macros($unit) $area($unit)]
  incr total_cells $cells($unit)
  incr total_macros $macros($unit)
  set total_area [expr { $total_area + $area($unit) }]
}
emit [format "%-24s %10d %8d %14.1f" total $total_cells $total_macros $total_area]

# =============================================================================
# Routing
# =============================================================================

if { $final } {
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net getSigType] in {SIGNAL CLOCK} && [$net getITermCount] + [$net getBTermCount] > 1
         && [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
  set drc -1
  if { [file exists $drc_file] } {
    set channel [open $drc_file]
    set drc [regexp -all -line {violation type:} [read $channel]]
    close $channel
  }
  emit ""
  emit [format "%-24s %10d" "unrouted nets" $unrouted]
  emit [format "%-24s %10d" "router DRC violations" $drc]
  if { $unrouted != 0 } {
    lappend failures "unrouted nets"
  }
  if { $drc != 0 } {
    lappend failures "router DRC (report missing when -1)"
  }
}

emit ""
emit [expr { [llength $failures] ? "FAIL: [join $failures {, }]" : "PASS" }]
set channel [open $::env(WZ_REPORT_FILE) w]
puts $channel [join $summary "\n"]
close $channel

# =============================================================================
# Worst paths
# =============================================================================

report_checks -path_delay max -scenes WC -group_path_count 10 -format full \
  -fields {fanout} -digits 1 > $::env(WZ_REPORT_FILE).setup_wc
report_checks -path_delay min -scenes BC -group_path_count 10 -format full \
  -fields {fanout} -digits 1 > $::env(WZ_REPORT_FILE).hold_bc

if { [llength $failures] } {
  exit 1
}

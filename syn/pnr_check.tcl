# ============================================================================
# pnr_check.tcl : routing, DRC and slack of a finished layout
# ============================================================================

set failed 0
set unit $::env(CFX_UNIT)

proc result {ok criterion figure} {
  global failed unit
  if {$ok} {
    puts "PASS pnr $unit $criterion: $figure"
  } else {
    puts "FAIL pnr $unit $criterion: $figure"
    set failed 1
  }
}

# ---- Design -----------------------------------------------------------------
read_db $::env(CFX_ODB)
define_corners WC BC
foreach library $::env(CFX_WC_LIBS) {
  read_liberty -corner WC $library
}
foreach library $::env(CFX_BC_LIBS) {
  read_liberty -corner BC $library
}
read_sdc $::env(CFX_SDC)
read_spef $::env(CFX_SPEF)
set_propagated_clock [all_clocks]

# ---- Routing ----------------------------------------------------------------
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
result [expr {$unrouted == 0}] "routed" "$unrouted unrouted nets"

# The router writes one "violation type" entry per violation it leaves.
set drc_report $::env(CFX_DRC_REPORT)
if {[file exists $drc_report]} {
  set handle [open $drc_report]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  result [expr {$violations == 0}] "router DRC" "$violations violations"
} else {
  result 0 "router DRC" "no report at $drc_report"
}

# ---- Slack ------------------------------------------------------------------
proc worst_slack {scene min_max} {
  sta::with_output_to_variable report \
    [list report_checks -path_delay $min_max -scenes $scene -format slack_only]
  set slacks [regexp -all -inline -line {\s(-?[0-9]+\.[0-9]+)\s*$} $report]
  set worst ""
  foreach {match value} $slacks {
    if {$worst eq "" || $value < $worst} {
      set worst $value
    }
  }
  return $worst
}

foreach scene {WC BC} {
  foreach {min_max check} {max setup min hold} {
    set worst [worst_slack $scene $min_max]
    if {$worst eq ""} {
      result 0 "$check slack $scene" "no constrained path"
    } else {
      result [expr {$worst >= 0}] "$check slack $scene" "worst $worst ps"
    }
  }
}

# ---- Figures ----------------------------------------------------------------
foreach scene {WC BC} {
  puts "Clock insertion at $scene"
  report_clock_latency -clocks core_clock -scenes $scene
}
report_design_area

exit $failed

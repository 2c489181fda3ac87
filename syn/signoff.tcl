# Routed block: parasitics from extraction, then both corners and the route checks

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source $::env(FM_SYN_DIR)/report.tcl

set_propagated_clock [all_clocks]
if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  error "no extracted parasitics in $::env(RESULTS_DIR)"
}

fm_path_groups
set failed [fm_report $::env(REPORTS_DIR)/fm_signoff.rpt signoff {WC BC} {setup hold}]

# Nets without wiring
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}

# Router DRC count from the last detailed-route report
set violations 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set drc [open $drc_file r]
  while { [gets $drc line] >= 0 } {
    if { [string match "violation type:*" $line] } {
      incr violations
    }
  }
  close $drc
}

set clean [expr {$failed == 0 && $unrouted == 0 && $violations == 0}]
set out [open $::env(REPORTS_DIR)/fm_signoff.rpt a]
puts $out "  unrouted nets: $unrouted"
puts $out "  router DRC violations: $violations"
puts $out [expr {$clean ? "verdict: PASS" : "verdict: FAIL"}]
close $out

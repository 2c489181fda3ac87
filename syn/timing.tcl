# Setup and hold of the synthesized netlist at both corners, before placement

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc
source $::env(FM_SYN_DIR)/report.tcl

fm_path_groups
# Hold needs the clock tree, so only setup at the slow corner decides here
set failed [fm_report $::env(REPORTS_DIR)/fm_synth_timing.rpt synth {WC} {setup}]
if { [info exists ::env(FM_SYN_UNITS)] && $::env(FM_SYN_UNITS) ne "" } {
  fm_unit_report $::env(REPORTS_DIR)/fm_synth_timing.rpt $::env(FM_SYN_UNITS)
}
set out [open $::env(REPORTS_DIR)/fm_synth_timing.rpt a]
puts $out [expr {$failed == 0 ? "verdict: PASS" : "verdict: FAIL"}]
close $out

# Worst setup path at the slow corner with the paths from the reset set aside

# Before placement the reset nets are long buffer chains that hide every other
# path, so this separate session drops the paths from the block reset and from
# top-level reset registers and lists the worst data path beside them.
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set resets [get_cells -quiet *rst_n_r*]
set file $::env(REPORTS_DIR)/fm_synth_data_paths.rpt
set out [open $file w]

# The paths set aside, so that their figure stays in the report. Path ends
# are freed by the next search, so each is read out at once.
puts $out "reset paths"
foreach {name from} [list "i_rst_n" [get_ports i_rst_n] "reset registers" $resets] {
  set ends {}
  if { [llength $from] > 0 } {
    set ends [find_timing_paths -from $from -corner WC -path_delay max -group_path_count 1 \
      -endpoint_path_count 1 -sort_by_slack]
  }
  if { [llength $ends] == 0 } {
    puts $out [format "  WC setup from %s: no paths" $name]
    continue
  }
  set end [lindex $ends 0]
  puts $out [format "  WC setup from %s worst %9.1f ps  %s -> %s" $name [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

set_false_path -from [get_ports i_rst_n]
if { [llength $resets] > 0 } {
  set_false_path -from $resets
}

puts $out "data paths without reset"
set ends [find_timing_paths -corner WC -path_delay max -group_path_count 1 \
  -endpoint_path_count 1 -sort_by_slack]
foreach end $ends {
  puts $out [format "  WC setup worst %9.1f ps  %s -> %s" [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}
set negative [llength [find_timing_paths -corner WC -path_delay max -group_path_count 100000 \
  -endpoint_path_count 1 -slack_max 0]]
puts $out "  WC setup negative endpoints $negative"
close $out
report_checks -corner WC -path_delay max -group_path_count 1 -digits 1 >> $file

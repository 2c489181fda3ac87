# Timing report helpers shared by the synthesis and sign-off scripts

proc fm_path_groups { } {
  set inputs [all_inputs -no_clocks]
  set registers [all_registers]
  group_path -name in2out -from $inputs -to [all_outputs]
  group_path -name in2reg -from $inputs -to $registers
  group_path -name reg2out -from $registers -to [all_outputs]
  group_path -name reg2reg -from $registers -to $registers
}

proc fm_worst { corner delay group } {
  set ends [find_timing_paths -corner $corner -path_delay $delay -path_group $group \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $ends] == 0 } {
    return ""
  }
  return [get_property [lindex $ends 0] slack]
}

proc fm_logic_cells { } {
  set physical [find_physical_only_masters]
  set count 0
  set macros 0
  foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if { [$master getName] in $physical } {
      continue
    }
    incr count
    if { [$master isBlock] } {
      incr macros
    }
  }
  return "cells=$count macros=$macros"
}

proc fm_report { file stage corners checks } {
  set out [open $file w]
  set instances [fm_logic_cells]
  # Clock-gate enables and anything else outside the four groups stay in
  # the clock's own group, which is counted like the others
  set groups {in2out in2reg reg2out reg2reg}
  foreach clock [all_clocks] {
    lappend groups [get_name $clock]
  }

  # Worst paths
  close $out
  foreach corner {WC BC} {
    foreach delay {max min} {
      set out [open $file a]
      puts $out "\n== $stage $corner $delay"
      close $out
      report_checks -corner $corner -path_delay $delay -group_path_count 5 -format end \
        -digits 1 >> $file
      report_checks -corner $corner -path_delay $delay -group_path_count 2 -digits 1 \
        -fields {slew cap fanout} >> $file
    }
  }
  set out [open $file a]

  # One line per corner, check and group
  puts $out "summary $stage $instances"
  set failed 0
  foreach corner {WC BC} {
    foreach delay {max min} {
      set check [expr {$delay eq "max" ? "setup" : "hold"}]
      set counted [expr {$corner in $corners && $check in $checks}]
      foreach group $groups {
        set slack [fm_worst $corner $delay $group]
        # A counted check without a single register path was not timed at all
        if { $slack eq "" } {
          set verdict ""
          if { $counted && $group eq "reg2reg" } {
            set verdict "  FAIL"
            incr failed
          }
          puts $out [format "  %-2s %-5s %-10s no paths%s" $corner $check $group $verdict]
          continue
        }
        set verdict "ok"
        if { $slack < 0 } {
          set verdict [expr {$counted ? "FAIL" : "negative, not counted"}]
          incr failed $counted
        }
        puts $out [format "  %-2s %-5s %-10s %9.1f ps  %s" $corner $check $group $slack $verdict]
      }
    }
  }

  # Failing endpoints, worst first
  foreach corner $corners {
    foreach delay {max min} {
      set check [expr {$delay eq "max" ? "setup" : "hold"}]
      if { !($check in $checks) } {
        continue
      }
      set ends [find_timing_paths -corner $corner -path_delay $delay -group_path_count 10 \
        -endpoint_path_count 1 -slack_max 0 -sort_by_slack]
      foreach end [lrange $ends 0 9] {
        puts $out [format "  failing %s %s %9.1f ps  %s -> %s" $corner $check \
          [get_property $end slack] [get_full_name [get_property $end startpoint]] \
          [get_full_name [get_property $end endpoint]]]
      }
    }
  }
  puts $out "  groups with negative slack: $failed"
  close $out
  return $failed
}

# Cells and worst setup slack per unit, where a unit is every instance whose
# hierarchical name matches its pattern. Names are taken by the first pattern
# that matches, so nested units are listed before the units that hold them.
# Endpoints are the data pins of registers and macros. One path comes back
# per path group, so they are sorted to take the worst.
proc fm_unit_report { file units } {
  set names {}
  set patterns {}
  foreach {name pattern} $units {
    lappend names $name
    lappend patterns $pattern
  }
  lappend names other

  foreach name $names {
    set cells($name) 0
    set pins($name) {}
  }

  # Cells by unit
  set physical [find_physical_only_masters]
  foreach inst [[ord::get_db_block] getInsts] {
    if { [[$inst getMaster] getName] in $physical } {
      continue
    }
    incr cells([fm_unit_of [$inst getName] $names $patterns])
  }

  # Endpoints by unit
  foreach pin [all_registers -data_pins] {
    lappend pins([fm_unit_of [get_full_name $pin] $names $patterns]) $pin
  }

  set out [open $file a]
  puts $out "units"
  foreach name $names {
    set line [format "  %-10s cells=%-8d" $name $cells($name)]
    foreach corner {WC BC} {
      set slack "none"
      if { [llength $pins($name)] > 0 } {
        set ends [find_timing_paths -to $pins($name) -corner $corner -path_delay max \
          -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
        if { [llength $ends] > 0 } {
          set slack [format "%.1f" [get_property [lindex $ends 0] slack]]
        }
      }
      append line [format "  %s setup %9s ps" $corner $slack]
    }
    puts $out $line
  }
  close $out
}

proc fm_unit_of { full names patterns } {
  set index 0
  foreach pattern $patterns {
    if { [regexp -- $pattern $full] } {
      return [lindex $names $index]
    }
    incr index
  }
  return other
}

# Synthesis hook of a top that reads blocks as timing models. Every instance
# of a block must carry the parameters its model was built with. The timing
# tool's netlist reader takes no parameters on an instance, so they are all
# dropped once checked, the block's local parameters included.

if { $::env(FM_SYN_HIERARCHICAL) } {
  source $::env(FM_SYN_DIR)/merge.tcl
}

foreach block $::env(FM_SYN_BLOCKS) {
  set expected $::env(FM_SYN_BLOCK_PARAMS_$block)
  set instances [tee -q -s result.string select -list t:$block]
  if { [llength $instances] == 0 } {
    error "blocks: no instance of $block"
  }
  foreach path $instances {
    set split [string first "/" $path]
    set module [string range $path 0 [expr { $split - 1 }]]
    set instance [string range $path [expr { $split + 1 }] end]
    foreach {name value} $expected {
      set actual [rtlil::get_param -uint $module $instance $name]
      if { $actual != $value } {
        error "blocks: $path has $name = $actual, its model was built with $value"
      }
    }
  }

  # Parameter names as the cells list them
  set names {}
  foreach line [split [tee -q -s result.string dump t:$block] "\n"] {
    if { [regexp {^\s*parameter \\(\S+) } $line -> name] && $name ni $names } {
      lappend names $name
    }
  }
  foreach name $names {
    setparam -unset $name t:$block
  }

  # A hierarchical run weighs each module by its gates before it decides
  # what to keep, and a black box has to state its own. Only the top holds
  # the block, and the top is always kept, so no weight is needed.
  setattr -mod -set gate_cost_equivalent 0 =$block
}

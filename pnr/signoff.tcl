# Sign-off figures of the routed design, one line each

source [file join [file dirname [file normalize [info script]]] port_delays.tcl]

# worst slack of the paths that end at these pins, or none
proc mch_worst_slack_to {pins delay corner} {
  set ends [find_timing_paths -to $pins -path_delay $delay -corner $corner \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return none
  }
  return [format "%.1f" [get_property [lindex $ends 0] slack]]
}

# buffers and inverters between the reset port and its loads
proc mch_reset_tree {port_name} {
  set block [ord::get_db_block]
  set net [$block findNet $port_name]
  if {$net eq "NULL"} {
    return [list 0 0.0 0]
  }
  set buffers 0
  set area 0.0
  set depth 0
  set level 0
  set nets [list $net]
  while {[llength $nets] > 0} {
    set next {}
    foreach net $nets {
      foreach iterm [$net getITerms] {
        if {![$iterm isInputSignal]} {
          continue
        }
        set inst [$iterm getInst]
        set cell [get_lib_cells -quiet */[[$inst getMaster] getName]]
        if {[llength $cell] == 0} {
          continue
        }
        set cell [lindex $cell 0]
        if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} {
          continue
        }
        incr buffers
        set area [expr {$area + [get_property $cell area]}]
        foreach output [$inst getITerms] {
          if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
            lappend next [$output getNet]
          }
        }
      }
    }
    if {[llength $next] > 0} {
      incr level
      set depth $level
    }
    set nets $next
  }
  return [list $buffers $area $depth]
}

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

puts $signoff "routed [expr {[design_is_routed] ? "yes" : "no"}]"

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $signoff [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# Recovery and removal of the asynchronous reset pins, which the setup and hold
# figures above include, are written on their own so that an untimed reset
# shows. Set and clear pins tied to a constant are not reset pins.
set reset_pins {}
set timed 0
if {[llength [get_ports -quiet rst_n]] > 0} {
  foreach pin [get_fanout -from [get_ports rst_n] -endpoints_only] {
    set reached([get_full_name $pin]) 1
  }
  foreach pin [all_registers -async_pins] {
    if {![info exists reached([get_full_name $pin])]} {
      continue
    }
    lappend reset_pins $pin
    set late [get_property $pin slack_max]
    set early [get_property $pin slack_min]
    if {[string is double -strict $late] && abs($late) < 1e29
        && [string is double -strict $early] && abs($early) < 1e29} {
      incr timed
    }
  }
}
if {[llength [get_ports -quiet rst_n]] == 0} {
  puts $signoff "reset_pins none"
} else {
  puts $signoff "reset_pins [llength $reset_pins] timed $timed"
}
foreach corner $::env(CORNERS) {
  if {[llength $reset_pins] == 0} {
    puts $signoff "reset corner $corner recovery none removal none"
    continue
  }
  puts $signoff [format "reset corner %s recovery %s removal %s" $corner \
    [mch_worst_slack_to $reset_pins max $corner] [mch_worst_slack_to $reset_pins min $corner]]
}
lassign [mch_reset_tree rst_n] tree_buffers tree_area tree_depth
puts $signoff [format "reset_tree buffers %d area %.1f depth %d" $tree_buffers $tree_area $tree_depth]

# port delays, and how many of them count from the clock tree
set port_delays [mch_port_delay_lines $::env(OBJECTS_DIR)/6_port_delays.sdc]
set on_tree [mch_port_delays_on_tree $port_delays]
puts $signoff "port_delays [llength $port_delays] on_tree $on_tree"

puts $signoff "instances [llength [[ord::get_db_block] getInsts]]"
close $signoff

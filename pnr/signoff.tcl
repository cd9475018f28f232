# Sign-off figures of the routed design, one line each

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

puts $signoff "routed [expr {[design_is_routed] ? "yes" : "no"}]"

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $signoff [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

# port delays, and how many of them count from the clock tree
set sdc_file $::env(OBJECTS_DIR)/6_port_delays.sdc
write_sdc -no_timestamp $sdc_file
set handle [open $sdc_file]
set port_delays 0
set on_tree 0
foreach line [split [read $handle] "\n"] {
  if {[regexp {^set_(input|output)_delay } $line]} {
    incr port_delays
    if {[regexp -- { -reference_pin } $line]} {
      incr on_tree
    }
  }
}
close $handle
puts $signoff "port_delays $port_delays on_tree $on_tree"

puts $signoff "instances [llength [[ord::get_db_block] getInsts]]"
close $signoff

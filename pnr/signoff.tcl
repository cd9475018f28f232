# Sign-off figures of the routed design, one line each

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

puts $signoff "routed [expr {[design_is_routed] ? "yes" : "no"}]"

foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $signoff [format "corner %s setup %.1f hold %.1f" $corner $setup $hold]
}

puts $signoff "instances [llength [[ord::get_db_block] getInsts]]"
close $signoff

# Synthesis of one build or unit at the ASAP7 slow corner
# gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS EFFORT MEMORY_BITS [STAGES]
lassign $argv top filelist sdc_file out_dir threads effort memory_bits stages_dir
if {$memory_bits eq ""} {
  error "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS EFFORT MEMORY_BITS \[STAGES\]"
}
if {![info exists env(FLOW_HOME)]} {
  error "FLOW_HOME is not set"
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM

# file list: sources, nested lists and include folders
proc read_filelist {path sources_name includes_name} {
  upvar $sources_name sources
  upvar $includes_name includes
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set words [regsub -all -line {//.*$} $text ""]
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    incr index
    if {$word eq "-f"} {
      read_filelist [lindex $words $index] sources includes
      incr index
    } elseif {[string match +incdir+* $word]} {
      foreach dir [split [string range $word 8 end] +] {
        if {$dir ne "" && [lsearch -exact $includes $dir] < 0} {
          lappend includes $dir
        }
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "$path: unsupported word $word"
    } elseif {[lsearch -exact $sources $word] < 0} {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
read_filelist $filelist sources includes

# slow corner, standard cells then macros
set libraries {}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                 OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                 SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  lappend libraries $lib_dir/asap7sc7p5t_$group
}
lappend libraries $lib_dir/fakeram7_2048x39.lib $lib_dir/fakeram7_256x32.lib \
  $lib_dir/fakeram7_256x256.lib
foreach library $libraries {
  if {![file exists $library]} {
    error "missing library $library"
  }
  read_liberty $library
}

# barred as in the platform's flow settings
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set_thread_count $threads

# The RAM wrapper maps every array over 4,096 bits to macros, so a larger
# register array is refused at that limit.
set_memory_limit $memory_bits
set_design_rules -same_polarity
set_reset_inputs rst_n
set read_options [list -top $top -define MCH_ASAP7_MACROS]
foreach dir $includes {
  lappend read_options -include $dir
}
read_rtl {*}$read_options $sources

read_sdc $sdc_file

# The stages guide the equivalence check and leave the netlist as it is.
if {$stages_dir ne ""} {
  synthesize -effort $effort -stages $stages_dir
} else {
  synthesize -effort $effort
}

# reports
file mkdir $out_dir
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 200 -slack_max 0 -format end > $out_dir/failing.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_check_types > $out_dir/design_rules.txt
write_netlist $out_dir/$top.v

set worst [worst_slack -max]
set negative [total_negative_slack -max]
set cell_count [llength [get_cells *]]
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}
set summary [open $out_dir/summary.txt w]
puts $summary [format "%s\tcells %d\tarea %.1f\tworst %.1f\ttotal %.1f" \
                 $top $cell_count $area $worst $negative]
close $summary

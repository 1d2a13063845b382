lassign $argv file_list top out_dir threads
set stages ""
set parameters {}
set boxes {}
foreach {option value} [lrange $argv 4 end] {
  switch -- $option {
    -stages { set stages $value }
    -parameter { lappend parameters $value }
    -blackbox { lappend boxes $value }
    default { error "unknown option $option" }
  }
}
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# slow corner cells, macros last
read_liberty \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
read_liberty $lib_dir/fakeram7_256x32.lib $lib_dir/fakeram7_64x256.lib $lib_dir/fakeregfile_64x64.lib
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# file lists take +incdir+, +define+ and -f
proc read_file_list {path} {
  set channel [open $path]
  set words [regexp -all -inline {\S+} [read $channel]]
  close $channel
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      read_file_list [lindex $words [incr index]]
    } elseif {[string match +incdir+* $word]} {
      read_rtl -include [string range $word 8 end]
    } elseif {[string match +define+* $word]} {
      read_rtl -define [string range $word 8 end]
    } else {
      read_rtl $word
    }
  }
}

# units or parts taken in as black boxes, timed by their own library
if {[info exists ::env(SYNTH_BOX_LIB)]} {
  read_liberty $::env(SYNTH_BOX_LIB)
  foreach box $::env(SYNTH_BOXES) {
    read_rtl -blackbox $box
  }
}

read_rtl -top $top -define SYNTHESIS -define MKB_ASAP7_MACROS
foreach parameter $parameters {
  read_rtl -parameter $parameter
}
foreach box $boxes {
  read_rtl -blackbox $box
}
read_file_list $file_list
set_design_rules -same_polarity -no_loops
set_thread_count [expr {$threads eq "" ? 4 : $threads}]
read_sdc syn/mkb.sdc

# the stages guide the equivalence check of the layout
if {$stages eq ""} {
  synthesize
} else {
  synthesize -stages $stages
}
report_results > $out_dir/results.txt
report_checks -path_count 20 > $out_dir/timing.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -to [all_outputs] -path_count 1000000 -format end > $out_dir/outputs.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/$top.v

# gatesyn script: gatesyn tools/synth.tcl TOP OUT_DIR [NAME=VALUE ..]
# reads rtl/sbr_top.f and syn/sbr_top.sdc from the current folder

if {[llength $argv] < 2} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP OUT_DIR \[NAME=VALUE ..\]"
  exit 2
}
set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set params [lrange $argv 2 end]
file mkdir $out_dir

# slow corner, RVT, as the stock asap7 platform lists its WC NLDM files
set lib_dir [file join $env(FLOW_HOME) platforms asap7 lib NLDM]
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty [file join $lib_dir $name]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
} else {
  set_thread_count 4
}

# registers keep their polarity so that equivalence checks pair them
set_design_rules -same_polarity
set_reset_inputs i_rst_n

# file list
set sources {}
set list_file [open rtl/sbr_top.f]
foreach line [split [read $list_file] "\n"] {
  regsub {(#|//).*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_file

set read_args [list -top $top]
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources
read_sdc syn/sbr_top.sdc

synthesize -removed [file join $out_dir removed.txt]

# netlist and full reports
write_netlist [file join $out_dir $top.v]
report_cell_usage > [file join $out_dir stat.txt]
report_estimate -path_count 4 > [file join $out_dir estimate.txt]
report_checks -path_count 1 > [file join $out_dir worst_path.txt]
report_checks -path_count 100000 -slack_max 0 > [file join $out_dir failing_paths.txt]
report_checks -path_count 100000 -slack_max 0 -format end > [file join $out_dir failing_ends.txt]
report_checks -path_count 1 -format end > [file join $out_dir worst_end.txt]

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# worst endpoint
set worst_start none
set worst_end none
regexp {Endpoint (\S+), slack \S+, from (\S+)} [read_text [file join $out_dir worst_end.txt]] -> worst_end worst_start

# slack by the layout estimate, first path of the estimate report
set estimate_slack none
regexp {slack (-?[0-9.]+)} [read_text [file join $out_dir estimate.txt]] -> estimate_slack

set failing [regexp -all -line {^Endpoint } [read_text [file join $out_dir failing_ends.txt]]]

set registers [get_cells -filter "ref_name =~ DFF*"]
set cell_count [llength [get_cells *]]
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}

# flops by top-level instance
array set group_flops {}
foreach cell $registers {
  set name [get_full_name $cell]
  set dot [string first . $name]
  set group [expr {$dot > 0 ? [string range $name 0 [expr {$dot - 1}]] : "(top)"}]
  if {[info exists group_flops($group)]} {
    incr group_flops($group)
  } else {
    set group_flops($group) 1
  }
}

# register bits without a flop, by class
array set removed_bits {}
foreach line [split [read_text [file join $out_dir removed.txt]] "\n"] {
  set class [lindex [split $line "\t"] 1]
  if {[string match "#*" $line] || $class eq "" || $class eq "kept"} {
    continue
  }
  if {[info exists removed_bits($class)]} {
    incr removed_bits($class)
  } else {
    set removed_bits($class) 1
  }
}

set report [open [file join $out_dir report.txt] w]
puts $report "top                 $top"
puts $report "parameters          [expr {[llength $params] ? [join $params { }] : {default}}]"
puts $report "libraries           asap7 RVT SS NLDM"
foreach clock [all_clocks] {
  puts $report "clock               [get_full_name $clock] [get_property $clock period] ps"
}
puts $report "cells               $cell_count"
puts $report "flip-flops          [llength $registers]"
puts $report [format "area                %.2f um2" $area]
puts $report [format "worst setup slack   %.1f ps (ideal clock, wires by fan-out)" [worst_slack -max]]
puts $report "estimated slack     $estimate_slack ps (layout estimate, clock tree and port buffers)"
puts $report "worst path start    $worst_start"
puts $report "worst path end      $worst_end"
puts $report [format "negative endpoints  %d (TNS %.1f ps)" $failing [total_negative_slack -max]]
puts $report ""
puts $report "flip-flops by instance"
foreach group [lsort [array names group_flops]] {
  puts $report [format "  %-20s %5d" $group $group_flops($group)]
}
puts $report ""
puts $report "register bits without a flop"
if {[array size removed_bits] == 0} {
  puts $report "  none"
}
foreach class [lsort [array names removed_bits]] {
  puts $report [format "  %-20s %5d" $class $removed_bits($class)]
}
close $report

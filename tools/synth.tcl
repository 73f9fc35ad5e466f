# gatesyn script: gatesyn tools/synth.tcl TOP OUT_DIR [NAME=VALUE ..]
# reads rtl/sbr_top.f (or SYNTH_FILELIST), and syn/sbr_top.sdc with syn/sbr_top_synth.sdc (or the files of
# SYNTH_SDC in their order) from the current folder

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

# staging RAM macro, a black box with timing; read last because the first
# library sets the time unit and this one is in nanoseconds
set macro_libs [list [file join $lib_dir fakeram7_256x32.lib]]
foreach path $macro_libs {
  read_liberty $path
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
set list_path rtl/sbr_top.f
if {[info exists env(SYNTH_FILELIST)] && $env(SYNTH_FILELIST) ne ""} {
  set list_path $env(SYNTH_FILELIST)
}
set list_file [open $list_path]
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
set sdc_files {syn/sbr_top.sdc syn/sbr_top_synth.sdc}
if {[info exists env(SYNTH_SDC)] && [string trim $env(SYNTH_SDC)] ne ""} {
  set sdc_files [string trim $env(SYNTH_SDC)]
}
foreach path $sdc_files {
  read_sdc $path
}

# inner stages for the equivalence check of the routed netlist
set synth_args [list -removed [file join $out_dir removed.txt]]
if {[info exists env(SYNTH_STAGES)] && $env(SYNTH_STAGES) ne ""} {
  lappend synth_args -stages $env(SYNTH_STAGES)
}
synthesize {*}$synth_args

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
set macros [get_cells -filter "ref_name =~ fakeram*"]
set cell_count [llength [get_cells *]]
set area 0.0
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
}
set macro_area 0.0
foreach cell $macros {
  set macro_area [expr {$macro_area + [get_property $cell area]}]
}

# flops by instance, counted into every level of the hierarchy above them
array set instance_flops {}
foreach cell $registers {
  set levels [lrange [split [get_full_name $cell] .] 0 end-1]
  if {[llength $levels] == 0} {
    set levels [list (top)]
  }
  for {set depth 1} {$depth <= [llength $levels]} {incr depth} {
    set instance [join [lrange $levels 0 [expr {$depth - 1}]] .]
    if {[info exists instance_flops($instance)]} {
      incr instance_flops($instance)
    } else {
      set instance_flops($instance) 1
    }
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

# worst setup slack from each input and to each output, by port name
array set port_groups {}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  regsub {\[[0-9]+\]$} $name {} group
  lappend port_groups($group) $name
}
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set port_lines {}
foreach group [lsort [array names port_groups]] {
  if {$group in $clock_ports} {
    continue
  }
  set ports [get_ports $port_groups($group)]
  set port_file [file join $out_dir port_end.txt]
  if {[string match i_* $group]} {
    report_checks -from $ports -path_count 1 -format end > $port_file
  } else {
    report_checks -to $ports -path_count 1 -format end > $port_file
  }
  set text [read_text $port_file]
  set slack untimed
  regexp {slack (-?[0-9.]+)} $text -> slack
  if {$slack ne "untimed"} {
    set slack [format "%.1f ps" $slack]
  }
  lappend port_lines [format "  %-30s %s" $group $slack]
}
file delete [file join $out_dir port_end.txt]

set report [open [file join $out_dir report.txt] w]
puts $report "top                 $top"
puts $report "parameters          [expr {[llength $params] ? [join $params { }] : {default}}]"
puts $report "libraries           asap7 RVT SS NLDM"
foreach clock [all_clocks] {
  puts $report "clock               [get_full_name $clock] [get_property $clock period] ps"
}
puts $report "cells               $cell_count"
puts $report "flip-flops          [llength $registers]"
puts $report "macros              [llength $macros]"
puts $report [format "area                %.2f um2 (%.2f um2 in macros)" $area $macro_area]
puts $report [format "worst setup slack   %.1f ps (data paths, ideal clock, wires by fan-out)" [worst_slack -max]]
puts $report "estimated slack     $estimate_slack ps (layout estimate, clock tree and port buffers)"
puts $report "worst path start    $worst_start"
puts $report "worst path end      $worst_end"
puts $report [format "negative endpoints  %d (TNS %.1f ps)" $failing [total_negative_slack -max]]
puts $report "constraints         [join $sdc_files { }]"
if {[llength $sdc_files] > 1} {
  puts $report "reset paths         untimed until placement ([lindex $sdc_files end])"
}
puts $report ""
puts $report "flip-flops by instance"
foreach instance [lsort [array names instance_flops]] {
  set depth [llength [split $instance .]]
  set label "[string repeat {  } $depth][lindex [split $instance .] end]"
  puts $report [format "%-32s %5d" $label $instance_flops($instance)]
}
puts $report ""
puts $report "worst setup slack by port"
foreach line $port_lines {
  puts $report $line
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

# Synthesis of one top at the slow corner, with per-unit timing figures

proc usage {} {
  puts stderr "usage: gatesyn tools/synth.tcl -top T -list F.f -sdc C.sdc -out DIR -lib L.. \[-lef L..\] \[-dont_use P..\] \[-param N=V..\] \[-threads N\] \[-effort E\] \[-memory_limit BITS\] \[-stages DIR\]"
  exit 2
}

# Arguments
array set opt {top {} sdc {} out {} threads 8 effort medium memory_limit 4096 stages {}}
set opt(list) {}
set opt(lib) {}
set opt(lef) {}
set opt(dont_use) {}
set opt(param) {}
set multi {list lib lef dont_use param}

set args $argv
while {[llength $args] > 0} {
  set word [lindex $args 0]
  set value [lindex $args 1]
  if {[llength $args] < 2 || ![string match -* $word]} {
    usage
  }
  set key [string range $word 1 end]
  if {$key in $multi} {
    lappend opt($key) $value
  } elseif {[info exists opt($key)]} {
    set opt($key) $value
  } else {
    usage
  }
  set args [lrange $args 2 end]
}
foreach key {top sdc out list lib} {
  if {$opt($key) eq {}} {
    usage
  }
}
file mkdir $opt(out)

# Plain file lists only, so that no option is dropped without a word
proc read_file_list {path} {
  set files {}
  set fh [open $path r]
  foreach line [split [read $fh] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line eq {}} {
      continue
    }
    if {[string match {[-+]*} $line]} {
      error "$path: option in file list not supported here: $line"
    }
    if {![file exists $line]} {
      error "$path: missing source $line"
    }
    lappend files $line
  }
  close $fh
  return $files
}

set sources {}
foreach list $opt(list) {
  lappend sources {*}[read_file_list $list]
}

# Libraries, cells and sources
foreach lib $opt(lib) {
  read_liberty $lib
}
if {[llength $opt(lef)] > 0} {
  read_lef {*}$opt(lef)
}
if {[llength $opt(dont_use)] > 0} {
  set_dont_use $opt(dont_use)
}

set rtl_words [list -top $opt(top)]
foreach param $opt(param) {
  lappend rtl_words -parameter $param
}
read_rtl {*}$rtl_words {*}$sources

# Settings
set_memory_limit $opt(memory_limit)
set_keep_hierarchy -all -across
set_design_rules -same_polarity -no_loops
set_thread_count $opt(threads)

# Build for the ideal-clock timing that the reports below use. Port paths get
# no clock-tree credit, buffer trees are built and kept (also towards macro
# pins), and 5% of the period is held back because the reports estimate wires
# more coarsely than synthesis does.
set_layout_estimate -figures {latency 0 hand_over 0 pin_trees 4 aim 0.95}
read_sdc $opt(sdc)

set start [clock seconds]
# Inner stages guide the equivalence check of this netlist and of its layout
set stage_words {}
if {$opt(stages) ne {}} {
  set stage_words [list -stages $opt(stages)]
}
synthesize -effort $opt(effort) {*}$stage_words
set run_seconds [expr {[clock seconds] - $start}]

# Whole-design reports
set out $opt(out)
write_netlist $out/$opt(top).v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 50 > $out/paths.txt
report_checks -path_count 1000 -format end > $out/endpoints.txt
report_check_types > $out/design_rules.txt

# Figures of a set of cells
proc cell_figures {cells} {
  set area 0.0
  set registers 0
  set latches 0
  set macros 0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
    set ref [get_property $cell ref_name]
    if {[get_property $cell is_macro]} {
      incr macros
    } elseif {[string match DFF* $ref]} {
      incr registers
    } elseif {[string match {D[HL]L*} $ref]} {
      incr latches
    }
  }
  return [list [llength $cells] $registers $latches $macros $area]
}

# Worst path into a set of end cells: slack, start, end and cells on the path
proc worst_path {ends file} {
  if {[llength $ends] == 0} {
    return {}
  }
  report_checks -to $ends -path_count 10 > $file
  set fh [open $file r]
  set text [read $fh]
  close $fh
  if {![regexp -line {^Endpoint (\S+), slack (\S+)} $text -> end slack]} {
    if {[string first Endpoint $text] >= 0} {
      error "$file: worst path not understood"
    }
    return {}
  }
  if {![regexp -line {^Startpoint ([^,\s]+)} $text -> start]} {
    error "$file: no startpoint"
  }
  set first [string first "\nEndpoint " $text 1]
  if {$first > 0} {
    set text [string range $text 0 $first]
  }
  set steps [regexp -all -line { -> } $text]
  if {[string match */* $start]} {
    incr steps -1
  }
  return [list $slack $start $end $steps]
}

# Units are the module instances directly below the top
set all_cells [get_cells *]
array set unit_cells {}
foreach cell $all_cells {
  set name [get_full_name $cell]
  set unit top
  regexp {^([^/]+)/} $name -> unit
  lappend unit_cells($unit) $cell
}

# A design with no timed path has no slack to report
set design_slack [worst_slack -as_given]
if {$design_slack > 1e29} {
  error "no setup path was timed, so the constraints did not reach the design"
}

set fh [open $out/summary.txt w]
lassign [cell_figures $all_cells] cells registers latches macros area
puts $fh "top $opt(top)"
puts $fh "seconds $run_seconds"
puts $fh "cells $cells"
puts $fh "registers $registers"
puts $fh "latches $latches"
puts $fh "macros $macros"
puts $fh [format "area %.1f" $area]
puts $fh [format "worst_slack %.1f" $design_slack]
puts $fh [format "total_negative_slack %.1f" [total_negative_slack -as_given]]
puts $fh "self_check [report_self_check]"

foreach unit [lsort [array names unit_cells]] {
  lassign [cell_figures $unit_cells($unit)] cells registers latches macros area
  set ends {}
  foreach cell $unit_cells($unit) {
    if {[get_property $cell is_macro] || [string match DFF* [get_property $cell ref_name]]} {
      lappend ends $cell
    }
  }
  if {$unit eq "top"} {
    lappend ends {*}[all_outputs]
  }
  regsub -all {[^A-Za-z0-9_]+} $unit _ tag
  set path [worst_path $ends $out/worst_$tag.txt]
  set failing 0
  if {[llength $ends] > 0} {
    report_checks -to $ends -path_count 1000000 -slack_max 0 -format end > $out/failing_$tag.txt
    set failing_fh [open $out/failing_$tag.txt r]
    set failing [regexp -all -line {^Endpoint } [read $failing_fh]]
    close $failing_fh
  }
  puts $fh [format "unit %s cells %d registers %d latches %d macros %d area %.1f failing %d" \
    $unit $cells $registers $latches $macros $area $failing]
  if {$path eq {}} {
    puts $fh "path $unit untimed"
  } else {
    lassign $path slack start end steps
    puts $fh "path $unit slack $slack cells $steps from $start to $end"
  }
}
close $fh

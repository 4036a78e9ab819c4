# Worst setup slack of every port of one unit's synthesis netlist, with every
# port at the default budget and an ideal clock. Read by syn/layout/borders.py.

foreach lib $::env(CHECK_LIBS) {
  read_liberty $lib
}
read_verilog $::env(CHECK_NETLIST)
link_design $::env(CHECK_TOP)
read_sdc $::env(CHECK_SDC)

# Ports grouped by signal
foreach direction {input output} ports [list [delete_from_list [all_inputs] [get_ports clk]] [all_outputs]] {
  array unset group
  foreach port $ports {
    regsub {\[\d+\]$} [get_name $port] {} base
    lappend group($base) $port
  }
  foreach base [lsort [array names group]] {
    if {$direction eq "input"} {
      set ends [find_timing_paths -from $group($base) -path_delay max -group_path_count 1 -endpoint_path_count 1]
    } else {
      set ends [find_timing_paths -to $group($base) -path_delay max -group_path_count 1 -endpoint_path_count 1]
    }
    if {[llength $ends] == 0} {
      puts "$direction $base untimed"
      continue
    }
    set end [lindex $ends 0]
    puts "$direction $base [format %.1f [get_property $end slack]] [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]"
  }
}

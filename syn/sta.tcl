set netlist $::env(SYN_NETLIST)
set sdc $::env(SYN_SDC)
set summary_file $::env(SYN_SUMMARY)
set paths_file $::env(SYN_PATHS)
set top $::env(SYN_TOP)
set path_count 10

# slow corner only
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc

# The reset net is one unbuffered net that drives every flop until placement inserts its buffer
# tree, so paths from the reset port are left out here and are timed in the placed design.
set_false_path -from [get_ports i_rst_n]

# cells, macros and area
# Only leaf cells are counted, because the netlist keeps the larger units as modules.
set cell_count 0
set macro_count 0
set area 0.0
foreach cell [get_cells -hierarchical *] {
  # a module instance comes back as the null handle, not as an empty list
  set lib_cell [get_lib_cells -quiet -of_objects $cell]
  if { $lib_cell == "" || $lib_cell == "NULL" } {
    continue
  }
  incr cell_count
  if { [string match fake* [get_property $lib_cell name]] } {
    incr macro_count
  }
  set area [expr { $area + [get_property $lib_cell area] }]
}

# Each search frees the paths of the one before, so the worst paths are read out first.
set path_lines {}
foreach path [find_timing_paths -path_delay max -group_path_count $path_count \
  -endpoint_path_count 1 -sort_by_slack] {
  set start [get_property $path startpoint]
  set end [get_property $path endpoint]

  # a level is one cell output on the path, not counting the launching flop
  set levels 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { [get_property $pin direction] == "output" && ![get_property $pin is_port] } {
      incr levels
    }
  }
  if { ![get_property $start is_port] } {
    incr levels -1
  }
  lappend path_lines [format "%.1f %d %s %s" [get_property $path slack] $levels \
    [get_full_name $start] [get_full_name $end]]
}

set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max -0.05]]

set out [open $summary_file w]
puts $out "== summary"
puts $out "cells $cell_count"
puts $out "macros $macro_count"
puts $out [format "area_um2 %.1f" $area]
puts $out [format "worst_slack_ps %.1f" [worst_slack -max]]
puts $out [format "tns_ps %.1f" [total_negative_slack -max]]
puts $out "failing_endpoints $failing"
puts $out "== worst paths"
foreach line $path_lines {
  puts $out $line
}
puts $out "== end"
close $out

report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $paths_file

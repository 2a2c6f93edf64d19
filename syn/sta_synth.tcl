proc env_list {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "sta_synth: $name is not set"
    exit 1
  }
  return $::env($name)
}

set netlist [env_list SYN_NETLIST]
set design [env_list SYN_DESIGN]
set sdc [env_list SYN_SDC]
set metrics_file [env_list SYN_METRICS]
set paths_file [env_list SYN_PATHS]

# LIBRARIES
define_corners WC BC
foreach corner {WC BC} {
  foreach lib [env_list ${corner}_LIB_FILES] {
    read_liberty -corner $corner $lib
  }
}

read_verilog $netlist
link_design $design
read_sdc $sdc

set metrics [open $metrics_file w]

# SIZE
# A netlist kept in hierarchy is counted by its leaf cells, in total and for each instance
# of the top module.
set cell_count 0
set macro_count 0
set area 0.0
array set unit_cells {}
array set unit_area {}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set lib_cell [get_lib_cells -of_objects $inst]
  set cell_area [get_property $lib_cell area]
  incr cell_count
  if {[string match fake* [get_name $lib_cell]]} {
    incr macro_count
  }
  set area [expr {$area + $cell_area}]
  set path [split [get_full_name $inst] /]
  if {[llength $path] > 1} {
    set unit [lindex $path 0]
    if {![info exists unit_cells($unit)]} {
      set unit_cells($unit) 0
      set unit_area($unit) 0.0
    }
    incr unit_cells($unit)
    set unit_area($unit) [expr {$unit_area($unit) + $cell_area}]
  }
}
puts $metrics "cells $cell_count"
puts $metrics "macros $macro_count"
puts $metrics [format "area_um2 %.1f" $area]

# WORST SETUP PATHS
# The reset fans out unbuffered until placement, so its paths are reported apart from the
# data paths and left out of the worst data slack.
proc path_line {path} {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return "$start $end"
}

set reset_ports [get_ports -quiet rst_n]
foreach corner {WC BC} {
  if {[llength $reset_ports] > 0} {
    set reset_paths [find_timing_paths -path_delay max -corner $corner -from $reset_ports \
      -group_path_count 1]
    foreach path $reset_paths {
      puts $metrics [format "reset_setup_slack_ps %s %.1f" $corner [get_property $path slack]]
    }
  }
}

if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

# The worst paths of each corner, then the worst register-to-register paths alone, since
# a unit synthesized by itself sees its neighbours only through the port delays.
set registers_from [all_registers -clock_pins]
set registers_to [all_registers -data_pins]
foreach corner {WC BC} {
  set data_paths [find_timing_paths -path_delay max -corner $corner -group_path_count 5 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $data_paths] == 0} {
    puts $metrics "setup_slack_ps $corner none"
    continue
  }
  puts $metrics [format "setup_slack_ps %s %.1f" $corner \
    [get_property [lindex $data_paths 0] slack]]
  foreach path $data_paths {
    puts $metrics [format "setup_path %s %.1f %s" $corner [get_property $path slack] \
      [path_line $path]]
  }
  set register_paths [find_timing_paths -path_delay max -corner $corner -from $registers_from \
    -to $registers_to -group_path_count 3 -endpoint_path_count 1 -sort_by_slack]
  foreach path $register_paths {
    puts $metrics [format "register_path %s %.1f %s" $corner [get_property $path slack] \
      [path_line $path]]
  }
}

# UNITS
# Worst setup slack at WC and hold slack at BC over the register inputs of each unit.
set register_pins [all_registers -data_pins]
foreach unit [lsort [array names unit_cells]] {
  set unit_pins {}
  foreach pin $register_pins {
    if {[string match "$unit/*" [get_full_name $pin]]} {
      lappend unit_pins $pin
    }
  }
  set slacks {}
  foreach {corner delay} {WC max BC min} {
    set paths {}
    if {[llength $unit_pins] > 0} {
      set paths [find_timing_paths -path_delay $delay -corner $corner -to $unit_pins \
        -group_path_count 1]
    }
    lappend slacks [expr {[llength $paths] ? [format %.1f [get_property $paths slack]] : "none"}]
  }
  puts $metrics [format "unit %s %d %.1f %s %s" $unit $unit_cells($unit) $unit_area($unit) \
    {*}$slacks]
}

# WORST HOLD PATHS
foreach corner {WC BC} {
  set hold_paths [find_timing_paths -path_delay min -corner $corner -group_path_count 3 \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $hold_paths] == 0} {
    puts stderr "sta_synth: no hold path at $corner"
    exit 1
  }
  puts $metrics [format "hold_slack_ps %s %.1f" $corner \
    [get_property [lindex $hold_paths 0] slack]]
  foreach path $hold_paths {
    puts $metrics [format "hold_path %s %.1f %s" $corner [get_property $path slack] \
      [path_line $path]]
  }
}

close $metrics

# PATH REPORTS
sta::redirect_file_begin $paths_file
foreach corner {WC BC} {
  puts "CORNER $corner"
  report_checks -path_delay max -corner $corner -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout slew cap} -digits 1
  report_checks -path_delay max -corner $corner -from $registers_from -to $registers_to \
    -group_path_count 3 -endpoint_path_count 1 -fields {fanout slew cap} -digits 1
  report_checks -path_delay min -corner $corner -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout slew cap} -digits 1
}
sta::redirect_file_end
exit 0

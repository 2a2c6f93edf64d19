proc env_value {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "pnr_check: $name is not set"
    exit 1
  }
  return $::env($name)
}

proc need_file {path} {
  if {![file exists $path]} {
    puts stderr "pnr_check: missing $path"
    exit 1
  }
  return $path
}

set results [env_value SYN_RESULTS]
set reports [env_value SYN_REPORTS]
set logs [env_value SYN_LOGS]
set metrics [open [env_value SYN_METRICS] w]

# DESIGN AND PARASITICS
define_corners WC BC
foreach corner {WC BC} {
  foreach lib [env_value ${corner}_LIB_FILES] {
    read_liberty -corner $corner $lib
  }
}
read_db [need_file $results/6_final.odb]
read_sdc [need_file $results/6_final.sdc]
set_propagated_clock [all_clocks]
read_spef [need_file $results/6_final.spef]

set block [ord::get_db_block]

# SIZE
set cell_count 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cell_count
  set area [expr {$area + [$master getWidth] * [$master getHeight]}]
}
set dbu [$block getDbUnitsPerMicron]
puts $metrics "cells $cell_count"
puts $metrics [format "area_um2 %.1f" [expr {$area / ($dbu * $dbu)}]]

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts stderr "pnr_check: unrouted net [$net getName]"
  }
}
puts $metrics "unrouted_nets $unrouted"

# ROUTER DRC
# The last violation count in the detailed route log is the final one.
set route_log [open [need_file $logs/5_2_route.log] r]
set violations ""
while {[gets $route_log line] >= 0} {
  if {[regexp {Number of violations = (\d+)} $line -> count]} {
    set violations $count
  }
}
close $route_log
if {$violations eq ""} {
  puts stderr "pnr_check: no violation count in $logs/5_2_route.log"
  exit 1
}
puts $metrics "drc_violations $violations"

# SLACK
foreach corner {WC BC} {
  foreach {kind delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts stderr "pnr_check: no $kind path at $corner"
      exit 1
    }
    puts $metrics [format "%s_slack_ps %s %.1f" $kind $corner \
      [get_property [lindex $paths 0] slack]]
  }
}

# PORT HOLD
# Every data port with a setup path must also have a hold path, which shows that its minimum
# delay is set and reaches the registers behind it. A port with neither drives or reads no
# register and is counted apart.
set ports_timed 0
set ports_unused 0
set ports_without_hold 0
foreach {ports direction} [list [all_inputs -no_clocks] -from [all_outputs] -to] {
  foreach port $ports {
    set setup [find_timing_paths -path_delay max -corner WC $direction $port]
    set hold [find_timing_paths -path_delay min -corner BC $direction $port]
    if {[llength $hold] > 0} {
      incr ports_timed
    } elseif {[llength $setup] > 0} {
      incr ports_without_hold
      puts stderr "pnr_check: no hold path at port [get_full_name $port]"
    } else {
      incr ports_unused
    }
  }
}
puts $metrics "port_hold $ports_timed $ports_unused $ports_without_hold"

close $metrics
exit 0

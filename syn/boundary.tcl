proc env_value {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "boundary: $name is not set"
    exit 1
  }
  return $::env($name)
}

proc fail {message} {
  puts stderr "boundary: $message"
  exit 1
}

proc stage {name} {
  puts [format "boundary: %s after %d s" $name [expr {[clock seconds] - $::start_time}]]
}

set start_time [clock seconds]
set netlist [env_value SYN_NETLIST]
set design [env_value SYN_DESIGN]
set sdc [env_value SYN_SDC]
set metrics_file [env_value SYN_METRICS]

# Every signal between units must arrive by this time, unless constraint.sdc gives it a
# larger share as an exception.
set arrival_limit 700

set units {u_ingress u_dedupe u_tracker u_cache u_alu u_coh gen_sync.u_sync u_resp u_err u_regs}

# LIBRARIES
# Arrivals are wanted at the slow corner only, so the fast libraries are not read.
foreach lib [env_value WC_LIB_FILES] {
  read_liberty $lib
}

read_verilog $netlist
link_design $design
read_sdc $sdc
if {![info exists unit_share] || ![info exists unit_default_share]} {
  fail "$sdc does not set unit_share and unit_default_share"
}
stage "netlist loaded"

# UNIT INSTANCES
# The hierarchy keeps most units as one instance. A unit with little logic of its own
# (rfa_coh) is flattened into rfa_top, which leaves its submodules as instances named
# u_coh.<name> and its own cells at the top level. Top-level cells are given to that unit,
# which only works while exactly one unit is flattened.
set flat_units {}
foreach unit $units {
  if {[llength [get_cells -quiet $unit]] == 1} {
    if {![get_property [get_cells $unit] is_hierarchical]} {
      fail "unit instance $unit is a leaf cell"
    }
    continue
  }
  if {[llength [get_cells -quiet "$unit.*"]] == 0} {
    fail "no instance of unit $unit in $design"
  }
  lappend flat_units $unit
}
if {[llength $flat_units] > 1} {
  set top_owner ""
} else {
  set top_owner [lindex $flat_units 0]
}

proc instance_unit {instance_name} {
  foreach unit $::units {
    if {$instance_name eq $unit || [string match "$unit.*" $instance_name]} {
      return $unit
    }
  }
  return ""
}

# SIGNALS BETWEEN UNITS
# Each net of rfa_top is a signal or a bus bit. Its receiver pins are the input pins of
# other units on it. A hierarchical pin is timed at the leaf pins it feeds inside its
# instance, so an arrival is the one seen by the receiver's own cells.
proc arrival {pin} {
  set worst ""
  foreach property {arrival_max_rise arrival_max_fall} {
    set value [get_property $pin $property]
    if {[string is double -strict $value] && abs($value) < 1e20} {
      if {$worst eq "" || $value > $worst} {
        set worst $value
      }
    }
  }
  return $worst
}

proc start_point {pin} {
  foreach vertex [$pin vertices] {
    set path [sta::vertex_worst_arrival_path $vertex max]
    if {$path ne "NULL"} {
      return [[$path start_path] pin]
    }
  }
  return ""
}

# START POINTS
# A start point is a register, a RAM macro, a port of rfa_top or something else (a latch
# or a cell without a timing arc from the clock).
array set register_cells {}
foreach cell [all_registers -cells] {
  set register_cells([get_full_name $cell]) 1
}

proc start_kind {pin} {
  if {[get_property $pin is_port]} {
    return port
  }
  set cell [get_cells -of_objects $pin]
  if {[string match fake* [get_property $cell ref_name]]} {
    return macro
  }
  if {[info exists ::register_cells([get_full_name $cell])]} {
    return register
  }
  return other
}

array set bus_bits {}
array set bus_unread {}
array set bus_constant {}
array set bus_untimed {}
array set bus_arrival {}
array set bus_pin {}
set net_count 0

foreach net [get_nets *] {
  set pins [get_pins -quiet -of_objects $net]
  if {[llength $pins] == 0} {
    continue
  }
  set net_name [get_full_name $net]

  # sender
  set drivers {}
  set loads {}
  foreach pin $pins {
    set instance_name [get_full_name [get_cells -of_objects $pin]]
    set hierarchical [get_property $pin is_hierarchical]
    set unit [instance_unit $instance_name]
    if {$unit eq "" && !$hierarchical} {
      set unit $top_owner
    }
    if {$unit eq ""} {
      fail "pin [get_full_name $pin] on $net_name belongs to no unit"
    }
    set entry [list $pin $unit $instance_name $hierarchical]
    if {[get_property $pin direction] eq "output"} {
      lappend drivers $entry
    } else {
      lappend loads $entry
    }
  }
  set link_input 0
  foreach port [get_ports -quiet -of_objects $net] {
    if {[get_property $port direction] ne "output"} {
      set link_input 1
    }
  }

  # receivers
  set receivers {}
  foreach load $loads {
    lassign $load pin unit
    if {[llength $drivers] != 1 || $unit ne [lindex $drivers 0 1]} {
      lappend receivers $load
    }
  }
  if {[llength $receivers] == 0 || $link_input} {
    continue
  }
  if {[llength $drivers] != 1} {
    fail "$net_name has [llength $drivers] drivers and reaches [lindex $receivers 0 1]"
  }
  set sender [lindex $drivers 0 1]
  incr net_count

  # arrival at each receiver
  set leaf_loads {}
  foreach pin [sta::net_load_pins $net] {
    lappend leaf_loads [list [get_full_name $pin] $pin]
  }
  regsub {\[[0-9]+\]$} $net_name {} signal
  array unset receiver_leaves
  foreach load $receivers {
    lassign $load pin unit instance_name hierarchical
    if {![info exists receiver_leaves($unit)]} {
      set receiver_leaves($unit) {}
    }
    if {!$hierarchical} {
      lappend receiver_leaves($unit) $pin
      continue
    }
    foreach leaf $leaf_loads {
      if {[string first "$instance_name/" [lindex $leaf 0]] == 0} {
        lappend receiver_leaves($unit) [lindex $leaf 1]
      }
    }
  }

  foreach unit [array names receiver_leaves] {
    set key [list $signal $sender $unit]
    if {![info exists bus_bits($key)]} {
      set bus_bits($key) 0
      set bus_unread($key) 0
      set bus_constant($key) 0
      set bus_untimed($key) 0
      set bus_arrival($key) ""
      set bus_pin($key) ""
    }
    incr bus_bits($key)
    if {[llength $receiver_leaves($unit)] == 0} {
      incr bus_unread($key)
      continue
    }
    set timed 0
    set constant 1
    foreach leaf $receiver_leaves($unit) {
      if {[sta::pin_sim_logic_value $leaf] ni {0 1}} {
        set constant 0
      }
      set value [arrival $leaf]
      if {$value eq ""} {
        continue
      }
      set timed 1
      if {$bus_arrival($key) eq "" || $value > $bus_arrival($key)} {
        set bus_arrival($key) $value
        set bus_pin($key) $leaf
      }
    }

    # A bit tied off in the sender has no arrival. Any other bit without one is untimed.
    if {!$timed && $constant} {
      incr bus_constant($key)
    } elseif {!$timed} {
      incr bus_untimed($key)
    }
  }
}
stage "arrivals of $net_count nets"

if {$net_count == 0} {
  fail "no signal between units found in $design"
}

# REPORT
set metrics [open $metrics_file w]
puts $metrics "arrival_limit_ps $arrival_limit"
puts $metrics "default_share_ps $unit_default_share"
foreach unit $units {
  puts $metrics "unit_instance $unit [expr {$unit in $flat_units ? "flattened" : "kept"}]"
}
foreach signal [lsort [array names unit_share]] {
  puts $metrics "share_ps $signal $unit_share($signal)"
}
foreach key [lsort [array names bus_bits]] {
  lassign $key signal sender receiver
  set value [expr {$bus_arrival($key) eq "" ? "none" : [format %.1f $bus_arrival($key)]}]
  set pin none
  set start none
  set kind none
  if {$bus_pin($key) ne ""} {
    set pin [get_full_name $bus_pin($key)]
    set start_pin [start_point $bus_pin($key)]
    if {$start_pin eq ""} {
      fail "no path to $pin, which has an arrival"
    }
    set start [get_full_name $start_pin]
    set kind [start_kind $start_pin]
  }
  puts $metrics [format "bus %s %s %s %d %d %d %d %s %s %s %s" $signal $sender $receiver \
    $bus_bits($key) $bus_unread($key) $bus_constant($key) $bus_untimed($key) $value $pin \
    $start $kind]
}
close $metrics
stage "done"
exit 0

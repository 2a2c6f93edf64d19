# CLOCK
# 425 MHz, in the picoseconds of the ASAP7 libraries. The variable is named clk_period
# because the flow takes ABC's delay target from a line of exactly this form. Under any
# other name ABC maps with no delay target.
set clk_period 2350
create_clock -name clk -period $clk_period [get_ports clk]

# REFERENCE REGISTER
# Port delays are measured from the clock pin of one register of the block, not from the clk
# port. Before the clock tree exists that pin sees the ideal edge, so nothing changes. After
# it, every port delay moves with the tree's insertion delay, because the register at the
# other end of a port sits at the end of a clock tree as well. Measured from the clk port,
# the 40 ps minimum input delay raced an insertion delay of about 300 ps in rfa_coh, and hold
# repair ran out of buffers. The first register by name is taken, skipping the RAM macros.
set reference_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set cell_name [get_property [get_cells -of_objects $pin] ref_name]
  if {![string match fake* $cell_name]} {
    lappend reference_pins [list [get_full_name $pin] $pin]
  }
}
set reference_args {}
if {[llength $reference_pins] > 0} {
  set reference_pin [lindex [lsort -index 0 $reference_pins] 0 1]
  set reference_args [list -reference_pin $reference_pin]
}

# LINK PORTS
# The s_ and m_ channels, the APB pins, irq and rst_n face a register of a link partner.
# The input maximum allows 700 ps for its clock to output and the wire, and the output
# maximum leaves 700 ps for the wire and the partner's setup. The minimums are a fast clock
# to output with no wire (40 ps) and the partner's hold time (20 ps), so hold is checked on
# every port. rst_n is a synchronous reset and is timed as data.
set link_delay 700
set link_input_min 40
set link_output_min -20

# UNIT PORTS
# A unit synthesized or laid out alone has ports to its neighbours as well. Each such signal
# gets a split of the period between sender and receiver. The number below is the sender's
# share, the time after the clock edge at which the signal is valid at the sender's port, and
# the receiver keeps the rest. Every signal between units leaves a register of its sender or a
# small decode of registers, so a share is at most 700 ps (30% of the period). A signal that
# leaves a register gets 470 ps (20%) for the clock to output and the wire, and unlisted
# signals take that default. The minimum delays are those of the link ports.
# dq_rid, dq_seq and dq_ack leave a register next to the port and get 250 ps, to leave the
# window check in rfa_dedupe more of the cycle.
# ca_cmp_ok_int and ca_cmp_ok_fp are decoded from slot registers of rfa_cache and from
# is_valid, which the tracker's issue register drives in the same cycle. A unit laid out
# alone sees that decode as a path from an input to an output, so the two get 650 ps, which
# leaves the feed-through 180 ps behind the 470 ps of is_valid.
# rs_cap_* of rfa_resp keep a larger share, as a timing exception. They are read from the
# 68-entry completion queue by the capture pointer (750 ps). rfa_dedupe only writes its pool
# RAM with them, and the whole-block run measures their arrival. rs_rpl_ready waits for an
# empty completion queue, a decode of the captured count and rs_cap_valid, and no longer
# follows dd_cap_ready, so it takes the 700 ps of a decode.
set unit_default_share 470
array set unit_share {
  dq_rid              250
  dq_seq              250
  dq_ack              250
  lk_valid            600
  lk_admit            700

  dd_rpl_valid        550
  dd_rpl_rid          550
  dd_rpl_seq          550
  dd_rpl_status       550
  dd_rpl_value        550
  dd_cap_ready        600
  rs_rpl_ready        700
  rs_cap_valid        750
  rs_cap_rid          750
  rs_cap_seq          750
  rs_cap_pool         750
  rs_cap_status       750
  rs_cap_value        750
  rs_imm_ready        550
  rs_tret_ready       550
  rs_sy_cp_ready      550
  sy_cp_valid         550
  sy_cp_rid           550
  sy_cp_seq           550
  sy_cp_pool          550
  sy_cp_status        550
  sy_cp_value         550

  ca_cmp_ok_int       650
  ca_cmp_ok_fp        650
  cp_valid            600
  cp_entry            600
  cp_rid              600
  cp_seq              600
  cp_pool             600
  cp_status           600
  cp_value            600
  ca_yld_valid        500
  ca_fill_ready       700
  ca_rdo_ready        700

  rg_irq_clear        600
  rg_count_clear      600
  rg_err_log_clear    600
  rg_home_log_clear   600
  cfg_bar_stage_valid 600
  sy_stage_busy       600
  er_corr_count       550
  er_uncorr_count     550
  er_req_par_drops    550
  er_prot_err_count   550
  er_retry_count      550
  er_completion_count 550
}

# PORT GROUPS
# Bus bits are grouped by the name of their bus.
proc port_signal {port} {
  regsub {\[[0-9]+\]$} [get_name $port] {} signal
  return $signal
}

proc is_link_port {signal} {
  return [regexp {^(s_|m_)|^irq$|^rst_n$} $signal]
}

array set input_groups {}
foreach port [all_inputs -no_clocks] {
  set signal [port_signal $port]
  if {[is_link_port $signal]} {
    lappend input_groups(link) $port
  } elseif {[info exists unit_share($signal)]} {
    lappend input_groups($unit_share($signal)) $port
  } else {
    lappend input_groups($unit_default_share) $port
  }
}

array set output_groups {}
foreach port [all_outputs] {
  set signal [port_signal $port]
  if {[is_link_port $signal]} {
    lappend output_groups(link) $port
  } elseif {[info exists unit_share($signal)]} {
    lappend output_groups($unit_share($signal)) $port
  } else {
    lappend output_groups($unit_default_share) $port
  }
}

# INPUT DELAYS
foreach group [array names input_groups] {
  set delay [expr {$group eq "link" ? $link_delay : $group}]
  set_input_delay -max $delay -clock clk {*}$reference_args $input_groups($group)
  set_input_delay -min $link_input_min -clock clk {*}$reference_args $input_groups($group)
}

# OUTPUT DELAYS
foreach group [array names output_groups] {
  set delay [expr {$group eq "link" ? $link_delay : $clk_period - $group}]
  set_output_delay -max $delay -clock clk {*}$reference_args $output_groups($group)
  set_output_delay -min $link_output_min -clock clk {*}$reference_args $output_groups($group)
}

# There are no false paths or multicycle paths.

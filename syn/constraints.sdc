# ============================================================================
# constraints.sdc  Clocks and port timing for both builds and units
# ============================================================================

# ---- Periods and port budgets (ps) ----
set core_period      1667
set host_period      2000
set input_max_share  0.30
set output_max_share 0.30
set input_min        50
set output_min       -20
set port_load        2.0
set port_driver      BUFx2_ASAP7_75t_R

set host_side_ports {
  i_host_rst_n i_req_valid i_req_msg o_req_credit_valid o_req_credit
  o_rsp_valid o_rsp_msg i_rsp_credit_valid i_rsp_credit_host o_port_ready
}
set reset_ports {i_rst_n i_host_rst_n}

# ---- Port lookup ----
# get_ports returns the bits of a bus, and nothing for a port this top lacks
proc bit_index {port} {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] -> index]} {
    return $index
  }
  return 0
}

# ---- Clocks ----
create_clock -name core_clk -period $core_period [get_ports i_clk]

set host_clock_ports [get_ports -quiet i_host_clk]
set host_clocks      {}
foreach port $host_clock_ports {
  if {[llength $host_clock_ports] == 1} {
    set name host_clk
  } else {
    set name host_clk[bit_index $port]
  }
  create_clock -name $name -period $host_period $port
  lappend host_clocks $name
}

# ---- Clock crossings ----
# Each crossing between the core and a host clock ends in a synchronizer (a
# gray-coded FIFO pointer, a flush handshake bit or the port-open bit) or
# starts at a FIFO slot, whose pointer follows it through a synchronizer. These
# paths get a data-path limit of one core period without clock latency, so the
# bits of a gray pointer reach the first stage within one sample of the faster
# clock, and slot data settles before the pointer that announces it can be
# seen. Their hold check is dropped because the two clocks have no fixed phase.
# Any other path between the clocks stays timed as synchronous, so an
# unsynchronized crossing shows up as a violation.
set crossing_max $core_period

# A flat netlist joins instance names with dots, a hierarchical one with slashes
set sync_cells [get_cells -hierarchical -quiet {*u_sync_*.stage_r* *u_sync_*/stage_r* *u_open_sync.stage_r*
                                                  *u_open_sync/stage_r*}]
set slot_cells [get_cells -hierarchical -quiet {*_xing.g_flops.slot_r* *_xing/g_flops.slot_r*}]
set crossing_pins {}
if {[llength $sync_cells] > 0} {
  lappend crossing_pins [get_pins -of_objects $sync_cells -filter "direction == input && is_clock == 0"]
}
if {[llength $slot_cells] > 0} {
  lappend crossing_pins [get_pins -of_objects $slot_cells -filter "direction == output"]
}

# The pins only mark the crossing, and each exception names both clocks, so
# the second synchronizer stage and the slot hold loops stay timed normally
foreach name $host_clocks {
  foreach {from to} [list core_clk $name $name core_clk] {
    foreach pins $crossing_pins {
      set_max_delay -ignore_clock_latency -from [get_clocks $from] -through $pins \
        -to [get_clocks $to] $crossing_max
      set_false_path -hold -from [get_clocks $from] -through $pins -to [get_clocks $to]
    }
  }
}

# ---- Port delays ----
# The negative minimum output delay stands for a 20 ps hold time at the
# receiving flop. Host-side ports of the direct build hold one element per
# port, so bit b of a bus of n bits belongs to host clock b / (n / ports).
proc constrain_port {port clock period} {
  global input_max_share output_max_share input_min output_min port_load port_driver
  if {[get_property $port direction] == "input"} {
    set_input_delay -clock $clock -max [expr {$input_max_share * $period}] $port
    set_input_delay -clock $clock -min $input_min $port
    set_driving_cell -lib_cell $port_driver $port
  } else {
    set_output_delay -clock $clock -max [expr {$output_max_share * $period}] $port
    set_output_delay -clock $clock -min $output_min $port
    set_load $port_load $port
  }
}

array set constrained {}
foreach port $host_clock_ports {
  set constrained([get_full_name $port]) clock
}
set constrained(i_clk) clock

if {[llength $host_clocks] > 0} {
  foreach name $host_side_ports {
    set bits [get_ports -quiet $name]
    set count [llength $bits]
    if {$count == 0} {
      continue
    }
    set per_clock [expr {max(1, $count / [llength $host_clocks])}]
    foreach port $bits {
      if {[llength $host_clocks] == 1} {
        set clock host_clk
      } else {
        set clock host_clk[expr {[bit_index $port] / $per_clock}]
      }
      constrain_port $port $clock $host_period
      set constrained([get_full_name $port]) $clock
    }
  }
}

# Core-clock inputs get their budget as a maximum and minimum delay from the
# port, which with ideal clocks equals an input delay of the same share. The
# register that drives such an input in the block sits on the same core clock
# tree, so the unit's own clock insertion delay is left out of both checks.
# Counting it made every input-to-register path of the PHY interface fail hold
# by about the tree's insertion delay after clock tree synthesis. The
# table inputs of the decoder, tracker and extent manager are tens of
# thousands of ports, and one input delay per port slows OpenSTA's arrival
# search from seconds to hours.
set core_inputs {}
foreach port [all_inputs] {
  if {![info exists constrained([get_full_name $port])]} {
    lappend core_inputs $port
  }
}
if {[llength $core_inputs] > 0} {
  set_driving_cell -lib_cell $port_driver $core_inputs
  set core_clock [get_clocks core_clk]
  set_max_delay -ignore_clock_latency -from $core_inputs -to $core_clock \
    [expr {(1.0 - $input_max_share) * $core_period}]
  set_min_delay -ignore_clock_latency -from $core_inputs -to $core_clock [expr {-$input_min}]
}

foreach port [all_outputs] {
  if {![info exists constrained([get_full_name $port])]} {
    constrain_port $port core_clk $core_period
  }
}

# ---- Resets before placement ----
# The synchronous resets reach every flop as data and get their buffer trees
# only at placement, so the pre-layout timing run sets EPM_PRELAYOUT and leaves
# paths from the reset ports untimed. Every flow stage times them as data.
if {[info exists ::env(EPM_PRELAYOUT)]} {
  foreach name $reset_ports {
    set bits [get_ports -quiet $name]
    if {[llength $bits] > 0} {
      set_false_path -from $bits
    }
  }
}

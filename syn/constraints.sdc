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
set arrival_default  0.50

# ---- Core-clock port arrivals ----
# Each core-clock port is given the time at which its signal crosses the
# unit boundary, as a share of the core period. The driving unit must have an
# output there by its arrival, and the receiving unit has the rest of the
# period from it, so the two sides of a port between units add up to one
# cycle. A path through a unit gets the arrival of its output less that of its
# input. An input never arrives earlier than the output that drives it, and a
# port not listed here arrives at the default.

# A later row overrides an earlier one
array set arrival {}
proc arrive {modules share names} {
  global arrival
  if {[string match $modules [current_design]]} {
    foreach name $names {
      set arrival($name) $share
    }
  }
}

# Block ports keep 30% of the period for the logic outside the controller
arrive epm_*           0.30 {i_rst_n}
arrive epm_*_top       0.30 {i_psel i_penable i_pwrite i_paddr i_pwdata i_temp_hot i_phy_rddata
                             i_phy_rddata_valid}
arrive epm_*_top       0.70 {o_prdata o_pready o_pslverr o_irq o_phy_cmd o_phy_wrdata
                             o_phy_wrdata_en o_phy_rden}
arrive epm_regs        0.30 {i_psel i_penable i_pwrite i_paddr i_pwdata i_temp_hot}
arrive epm_regs        0.70 {o_prdata o_pready o_pslverr o_irq}
arrive epm_phy_if      0.30 {i_phy_rddata i_phy_rddata_valid}
arrive epm_phy_if      0.70 {o_phy_cmd o_phy_wrdata o_phy_wrdata_en o_phy_rden}

# Outputs taken straight from a register, and the inputs they drive
arrive epm_regs        0.20 {o_enable o_host_count o_timing o_refresh o_sched o_ranges o_qos_host
                             o_qos_global o_scrub o_temp_hot o_ext_cmd_valid o_ext_cmd o_fw_push
                             o_fw_cmd o_count_clear}
arrive epm_extent_mgr  0.20 {o_cmd_status o_cmd_done o_extents o_epoch o_release_pending
                             o_clear_active o_clear_extent o_clear_map o_clear_done o_clr_valid
                             o_clr_req o_clr_demand o_clr_demand_busy o_query_state o_query_cleared}
arrive epm_addr_decode 0.20 {o_req_valid o_req o_req_data o_err o_err_report}
arrive epm_host_port   0.20 {o_dec_valid o_dec_msg o_chk_status o_retire o_lat o_malformed
                             o_protocol_err o_port_flush o_port_gen}
arrive epm_qos         0.20 {o_demand o_hint}
arrive epm_tracker     0.20 {o_clr_admitted o_epoch_idle o_lane_old_busy o_free_read o_free_write
                             o_wr_blocked o_local_rd}
arrive epm_sched       0.20 {o_lat_wait}
arrive epm_bank_timing 0.20 {o_bank o_rank}
arrive epm_refresh     0.20 {o_ref_req o_fw_count}
arrive epm_phy_if      0.20 {o_wb_read o_wr_data_done o_rd_burst}
arrive epm_datapath    0.20 {o_fwd_done o_line_valid o_line o_err_report}
arrive epm_scrub       0.20 {o_query_extent o_query_region o_scrub_valid o_scrub_req o_scrub_data
                             o_counts o_first o_irq_events}

arrive epm_regs        0.20 {i_ext_status i_ext_done i_extents i_clear_active i_fw_count i_counts
                             i_first i_irq_events i_lat i_lane_ready}
arrive epm_extent_mgr  0.20 {i_cmd_valid i_cmd i_clear_min_rate i_epoch_idle i_clr_admitted i_demand
                             i_query_extent i_query_region}
arrive epm_addr_decode 0.20 {i_ranges i_extents i_clear_active i_clear_extent i_clear_map i_valid
                             i_msg i_chk_status}
arrive epm_host_port   0.20 {i_enable i_host_count i_qos_host i_dec_err i_hint i_old_busy}
arrive epm_qos         0.20 {i_qos_host i_qos_global i_req_valid i_req i_req_data i_lane_flush
                             i_release_pending i_release_extent i_clr_valid i_clr_req i_clr_demand
                             i_clr_demand_busy i_scrub_valid i_scrub_req i_scrub_data
                             i_clear_active i_clear_extent i_clear_done i_free_read i_free_write
                             i_port_retire}
arrive epm_tracker     0.20 {i_extents i_clear_active i_clear_extent i_clear_map i_epoch i_lane_gen
                             i_fwd_done i_wr_data_done i_dp_line_valid i_dp_line}
arrive epm_sched       0.20 {i_timing i_cfg i_drain_writes i_wr_blocked i_bank i_rank i_ref_req}
arrive epm_bank_timing 0.20 {i_timing i_cfg}
arrive epm_refresh     0.20 {i_enable i_cfg i_timing i_temp_hot i_lat_wait i_fw_push i_fw_cmd}
arrive epm_phy_if      0.20 {i_timing}
arrive epm_datapath    0.20 {i_wb_read i_local_rd i_rd_burst}
arrive epm_scrub       0.20 {i_cfg i_query_state i_query_cleared i_ecc_report i_protocol_err
                             i_count_clear}

# Firmware queue state leaves the refresh engine through a few gates
arrive epm_refresh     0.30 {o_fw_issue o_fw_pause o_fw_idle}
arrive epm_sched       0.30 {i_fw_issue i_fw_pause}
arrive epm_regs        0.30 {i_fw_idle}

# The response ready runs on through the tracker into the read buffer queue
# within the cycle, so the host port must give it early.
arrive epm_host_port   0.20 {o_line_ready}
arrive epm_tracker     0.20 {i_line_ready}
arrive epm_tracker     0.30 {o_dp_line_ready}
arrive epm_datapath    0.30 {i_line_ready}

# Lines leave the tracker through its lane pick
arrive epm_tracker     0.55 {o_line_valid o_line}
arrive epm_host_port   0.55 {i_line_valid i_line}

# Update forwarding ends in the extent manager's command and clear logic
arrive epm_extent_mgr  0.70 {o_update}
arrive epm_addr_decode 0.70 {i_update}
arrive epm_tracker     0.70 {i_update}

# Issue results leave the scheduler late. The refresh engine counts its done
# flags into the owed count, and every other receiver registers them first.
arrive epm_sched       0.70 {o_col_issue o_ref_done o_fw_done}
arrive epm_tracker     0.70 {i_col_issue}
arrive epm_refresh     0.70 {i_ref_done i_fw_done}
arrive epm_sched       0.85 {o_col_cmd o_row_cmd}
arrive epm_bank_timing 0.85 {i_col_cmd i_row_cmd}
arrive epm_phy_if      0.85 {i_col_cmd i_row_cmd}

# The keep flag passes the refresh engine, and the scheduler registers it first
arrive epm_refresh     0.75 {o_ref_keep}
arrive epm_sched       0.75 {i_ref_keep}

# Write data goes from admission straight to the write buffer address
arrive epm_tracker     0.70 {o_wb_write}
arrive epm_datapath    0.70 {i_wb_write}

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

proc bus_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

proc port_arrival {port} {
  global arrival arrival_default
  set name [bus_name $port]
  if {[info exists arrival($name)]} {
    return $arrival($name)
  }
  return $arrival_default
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
# port, which with ideal clocks equals an input delay of their arrival. The
# register that drives such an input in the block sits on the same core clock
# tree, so the unit's own clock insertion delay is left out of both checks.
# Counting it made every input-to-register path of the PHY interface fail hold
# by about the tree's insertion delay after clock tree synthesis. The
# table inputs of the decoder, tracker and extent manager are tens of
# thousands of ports, and one input delay per port slows OpenSTA's arrival
# search from seconds to hours, so the inputs are grouped by arrival.
set core_inputs  {}
set input_groups [dict create]
foreach port [all_inputs] {
  if {![info exists constrained([get_full_name $port])]} {
    lappend core_inputs $port
    dict lappend input_groups [port_arrival $port] $port
  }
}
if {[llength $core_inputs] > 0} {
  set_driving_cell -lib_cell $port_driver $core_inputs
  set core_clock [get_clocks core_clk]
  dict for {share ports} $input_groups {
    set_max_delay -ignore_clock_latency -from $ports -to $core_clock \
      [expr {(1.0 - $share) * $core_period}]
  }
  set_min_delay -ignore_clock_latency -from $core_inputs -to $core_clock [expr {-$input_min}]
}

# Core-clock outputs leave out the unit's own clock insertion delay for the
# same reason, because the register that takes an output sits on the same
# tree. Counting it added about 230 ps to every register-to-output path of
# the PHY interface after clock tree synthesis.
set core_outputs  {}
set output_groups [dict create]
foreach port [all_outputs] {
  if {![info exists constrained([get_full_name $port])]} {
    lappend core_outputs $port
    dict lappend output_groups [port_arrival $port] $port
  }
}
dict for {share ports} $output_groups {
  set_output_delay -clock core_clk -max [expr {(1.0 - $share) * $core_period}] $ports
  set_output_delay -clock core_clk -min $output_min $ports
  set_load $port_load $ports
}
if {[llength $core_outputs] > 0} {
  set_max_delay -ignore_clock_latency -from [get_clocks core_clk] -to $core_outputs $core_period
  set_min_delay -ignore_clock_latency -from [get_clocks core_clk] -to $core_outputs 0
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

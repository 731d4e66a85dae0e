# ============================================================================
# timing.tcl  Pre-layout OpenSTA run on a synthesized netlist
# ============================================================================

set design    $::env(EPM_DESIGN)
set top       $::env(EPM_TOP)
set netlist   $::env(EPM_NETLIST)
set report    $::env(EPM_REPORT)
set listed    25

# ---- Libraries and netlist ----
# Standard cells are read first because their units (ps, fF) set the SDC units.
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
read_verilog $netlist
link_design $top
read_sdc $::env(EPM_SDC)

# ---- Helpers ----
# Unit of a flat instance name: the first u_ level below u_core, or below the
# top. A unit run labels every path with its own unit.
proc unit_of {name} {
  if {$::env(EPM_UNIT) ne ""} {
    return $::env(EPM_UNIT)
  }
  set unit top
  foreach level [split $name .] {
    if {$level eq "u_core"} {
      set unit core
    } elseif {[string match u_* $level]} {
      return [string range $level 2 end]
    }
  }
  return $unit
}

proc pin_owner {pin} {
  if {[sta::Pin_is_top_level_port $pin]} {
    return [get_full_name $pin]
  }
  return [get_full_name [sta::Pin_instance $pin]]
}

proc path_ends {path_end} {
  return [list [pin_owner [get_property $path_end startpoint]] \
    [pin_owner [get_property $path_end endpoint]]]
}

# Cells strictly between the start and end points
proc path_depth {path_end} {
  lassign [path_ends $path_end] start end
  set owners [dict create]
  foreach point [get_property $path_end points] {
    set owner [pin_owner [get_property $point pin]]
    if {$owner ne $start && $owner ne $end} {
      dict set owners $owner 1
    }
  }
  return [dict size $owners]
}

proc clock_name {path_end} {
  set clock [sta::PathEnd_target_clk $path_end]
  if {$clock eq "NULL" || $clock eq ""} {
    return unclocked
  }
  return [get_name $clock]
}

proc ps {value} {
  return [format %.0f [expr {$value * 1e12}]]
}

# ---- Cell counts ----
# A hierarchical netlist also lists its module instances, which are skipped
set cells {}
set macros 0
set flops 0
set area 0.0
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  lappend cells $cell
  set lib_cell [get_lib_cells -of_objects $cell]
  set ref [get_property $lib_cell name]
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match fakeregfile* $ref]} {
    incr macros
  } elseif {[string match DFF* $ref]} {
    incr flops
  }
}

set out [open $report w]
puts $out [format "%-24s %s" design $design]
puts $out [format "%-24s %d" cells [llength $cells]]
puts $out [format "%-24s %d" flops $flops]
puts $out [format "%-24s %d" macros $macros]
puts $out [format "%-24s %.0f" area_um2 $area]

# ---- Path types ----
# Each path end is typed by its start and end, not by group_path. OpenSTA
# slows sharply with tens of thousands of constrained ports (the table inputs
# of the decoder and extent manager), and every filtered search repeats the
# whole arrival search, so each corner is searched once, unfiltered.
proc group_of {path_end} {
  set from [expr {[sta::Pin_is_top_level_port [get_property $path_end startpoint]] ? "in" : "reg"}]
  set to [expr {[sta::Pin_is_top_level_port [get_property $path_end endpoint]] ? "out" : "reg"}]
  return "${from}2${to}"
}

proc type_filter {group} {
  set from [expr {[string match in* $group] ? [list -from [all_inputs -no_clocks]] \
                    : [list -from [all_registers -clock_pins]]}]
  set to [expr {[string match *out $group] ? [list -to [all_outputs]] \
                  : [list -to [all_registers -data_pins]]}]
  return [concat $from $to]
}

# ---- Worst slack per clock and path type ----
# Setup at WC and hold at BC. Each endpoint lists only its worst path, so a
# type that is never the worst at an endpoint is searched again alone. A type
# that search does not find either is reported as such, never as met.
set searched 2000
set setup_rows {}
set typed_worst [dict create]
foreach {check corner delay} {setup WC max hold BC min} {
  set ends [find_timing_paths -path_delay $delay -corner $corner -group_path_count $searched \
              -endpoint_path_count 1 -sort_by_slack]
  set worst [dict create]
  foreach path_end $ends {
    set clock [clock_name $path_end]
    set group [group_of $path_end]
    set slack [ps [sta::PathEnd_slack $path_end]]
    if {![dict exists $worst "$clock $group"]} {
      dict set worst "$clock $group" $slack
    }
    # Path ends are freed by the next search, so the setup rows are kept as text
    if {$check eq "setup"} {
      lassign [path_ends $path_end] start end
      lappend setup_rows [list $slack $group $clock [unit_of $end] $start $end \
        [expr {[llength $setup_rows] < $listed ? [path_depth $path_end] : 0}]]
    }
  }
  foreach clock [get_clocks *] {
    set clock_name [get_name $clock]
    foreach group {reg2reg in2reg reg2out in2out} {
      set key "$clock_name $group"
      if {[dict exists $worst $key]} {
        set slack [dict get $worst $key]
        set verdict [expr {$slack < 0 ? "VIOLATED" : "met"}]
        puts $out [format "%-24s %-12s %-8s %8s ps  %s" "$check $corner" $clock_name $group \
          $slack $verdict]
      } else {
        set typed [find_timing_paths -path_delay $delay -corner $corner {*}[type_filter $group] \
                     -group_path_count $searched -endpoint_path_count 1 -sort_by_slack]
        set slack ""
        foreach path_end $typed {
          if {[clock_name $path_end] eq $clock_name} {
            set slack [ps [sta::PathEnd_slack $path_end]]
            break
          }
        }
        # A full search may have left this clock's paths out of a shared group
        if {$slack eq "" && [llength $typed] < $searched} {
          puts $out [format "%-24s %-12s %-8s %s" "$check $corner" $clock_name $group \
            "no constrained path"]
        } elseif {$slack eq ""} {
          puts $out [format "%-24s %-12s %-8s %s" "$check $corner" $clock_name $group \
            "not among the worst $searched paths of its type"]
        } else {
          set verdict [expr {$slack < 0 ? "VIOLATED" : "met"}]
          puts $out [format "%-24s %-12s %-8s %8s ps  %s" "$check $corner" $clock_name $group \
            $slack $verdict]
          if {$check eq "setup"} {
            lassign [path_ends $path_end] start end
            dict set typed_worst "[unit_of $end] $group" [list $slack $start $end]
          }
        }
      }
    }
  }
}

# ---- Worst setup paths by unit ----
# One path per endpoint, worst first. A type found only by its own search
# keeps the worst path of that search.
set unit_worst $typed_worst
puts $out ""
puts $out [format "%-8s %-5s %-8s %-12s %-12s %s" slack depth group clock unit "start -> end"]
foreach row $setup_rows {
  lassign $row slack group clock unit start end depth
  if {![dict exists $unit_worst "$unit $group"] ||
      $slack < [lindex [dict get $unit_worst "$unit $group"] 0]} {
    dict set unit_worst "$unit $group" [list $slack $start $end]
  }
}
foreach row [lrange $setup_rows 0 [expr {$listed - 1}]] {
  lassign $row slack group clock unit start end depth
  puts $out [format "%-8s %-5d %-8s %-12s %-12s %s -> %s" $slack $depth $group $clock $unit \
    $start $end]
}

puts $out ""
foreach key [lsort [dict keys $unit_worst]] {
  lassign $key unit group
  lassign [dict get $unit_worst $key] slack start end
  puts $out [format "%-24s %-8s %8s ps  %s -> %s" "worst setup $unit" $group $slack $start $end]
}
close $out

# ---- Detail of the worst paths ----
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > "[file rootname $report]_paths.txt"
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 \
  -digits 1 >> "[file rootname $report]_paths.txt"

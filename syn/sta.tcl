# ==============================================================================
# sta.tcl : post-synthesis timing and size reports
# ==============================================================================

set top        $::env(DESIGN_NAME)
set report_dir $::env(REPORT_DIR)
set units {
  u_frontend u_nco u_interp u_equalizer u_compactor u_det
  u_acq u_framer u_skid u_regfile u_apb_bridge
}

# ------------------------------------------------------------------------------
# Design
# ------------------------------------------------------------------------------
# Table and timing-arc warnings of the ASAP7 libraries
suppress_msg 1111 1140 1212

define_corners WC BC
foreach lib $::env(WC_LIB_FILES) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIB_FILES) { read_liberty -corner BC $lib }

read_verilog $::env(NETLIST)
link_design $top
read_sdc $::env(SDC_FILE)

# ------------------------------------------------------------------------------
# Path groups by unit
# ------------------------------------------------------------------------------
# Flattening keeps the instance path in register names (u_det.g_engine[0]...),
# and each register is filed under the first name of that path.
set registers_of [dict create]
foreach register [all_registers -cells] {
  if {[regexp {^([^./]+)[./]} [get_full_name $register] -> unit]} {
    dict lappend registers_of $unit $register
  }
}

set groups {}
foreach unit $units {
  if {[dict exists $registers_of $unit]} {
    group_path -name $unit -to [dict get $registers_of $unit]
    lappend groups $unit
  }
}
group_path -name outputs -to [all_outputs]
lappend groups outputs

# Everything else stays in the group of its capturing clock
foreach clock [all_clocks] {
  lappend groups [get_name $clock]
}

# ------------------------------------------------------------------------------
# Path helpers
# ------------------------------------------------------------------------------
proc point_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

# Data part of a path, from the capturing pin back to the launching pin
proc data_pins {path_end} {
  set pins {}
  foreach pin [[$path_end path] pins] {
    if {![$pin is_top_level_port] && [get_property $pin is_register_clock]} {
      break
    }
    lappend pins $pin
  }
  return $pins
}

# Cells after the launching register or port
proc logic_depth {pins} {
  set depth 0
  foreach pin [lrange $pins 0 end-1] {
    if {![$pin is_top_level_port] && [get_property $pin direction] eq "output"} {
      incr depth
    }
  }
  return $depth
}

proc failing_endpoints {args} {
  return [llength [find_timing_paths {*}$args -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]]
}

# The path end is read out before the next search, which frees it.
proc worst_path_row {name args} {
  set path_end [lindex [find_timing_paths {*}$args -group_path_count 1 -sort_by_slack] 0]
  if {$path_end eq ""} {
    return [format "%-14s %9s" $name none]
  }
  set pins  [data_pins $path_end]
  set slack [sta::format_time [$path_end slack] 1]
  set depth [logic_depth $pins]
  set route "[point_name [lindex $pins end]] -> [point_name [lindex $pins 0]]"
  set failing [failing_endpoints {*}$args]
  return [format "%-14s %9s %9d %6d  %s" $name $slack $failing $depth $route]
}

# ------------------------------------------------------------------------------
# Summary
# ------------------------------------------------------------------------------
set summary [open $report_dir/${top}_summary.txt w]
set heading [format "%-14s %9s %9s %6s  %s" Group Slack/ps Failing Depth "Start -> end"]

set area unknown
regexp {Chip area for (?:module|top module) '\\?[^']+': ([0-9.]+)} \
  [exec cat $::env(SYNTH_STAT)] -> area

puts $summary "Design         $top"
puts $summary "Cells          [llength [get_cells *]]"
puts $summary "Registers      [llength [all_registers -cells]]"
puts $summary "Area/um2       $area"
puts $summary ""

puts $summary "Setup at the WC corner, worst path of each group"
puts $summary $heading
foreach group $groups {
  puts $summary [worst_path_row $group -path_delay max -corner WC -path_group $group]
}
puts $summary ""

# Crossing paths are bounded by set_max_delay in the SDC and shown apart
if {[llength [get_clocks -quiet pclk_i]] > 0} {
  puts $summary "Clock crossings at the WC corner, worst path of each direction"
  puts $summary $heading
  foreach {name from to} {pclk->clk pclk_i clk_i clk->pclk clk_i pclk_i} {
    puts $summary [worst_path_row $name -path_delay max -corner WC \
      -from [get_clocks $from] -to [get_clocks $to]]
  }
  puts $summary ""
}

puts $summary "Hold, worst path of each corner"
puts $summary $heading
foreach corner {WC BC} {
  puts $summary [worst_path_row $corner -path_delay min -corner $corner]
}
puts $summary ""

puts $summary "Registers per unit"
foreach unit [lsort [dict keys $registers_of]] {
  puts $summary [format "%-14s %9d" $unit [llength [dict get $registers_of $unit]]]
}
puts $summary ""

puts $summary "Failing endpoints"
puts $summary [format "%-14s %9d" Setup [failing_endpoints -path_delay max -corner WC]]
puts $summary [format "%-14s %9d" Hold [failing_endpoints -path_delay min]]

close $summary

# ------------------------------------------------------------------------------
# Path reports
# ------------------------------------------------------------------------------
set fields {fanout cap slew}
file delete $report_dir/${top}_setup.rpt $report_dir/${top}_hold.rpt

foreach group $groups {
  report_checks -path_delay max -corner WC -path_group $group -group_path_count 5 \
    -endpoint_path_count 1 -fields $fields -digits 1 >> $report_dir/${top}_setup.rpt
}
foreach corner {WC BC} {
  report_checks -path_delay min -corner $corner -group_path_count 5 \
    -endpoint_path_count 1 -fields $fields -digits 1 >> $report_dir/${top}_hold.rpt
}
puts [exec cat $report_dir/${top}_summary.txt]

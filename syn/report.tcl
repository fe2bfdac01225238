# =============================================================================
# report.tcl : slack, worst paths and cell count
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set stage        $::env(SYN_STAGE)
set report_dir   $::env(SYN_REPORT_DIR)
set path_count   20
set detail       5
set fanout_limit 16
set tree_load    4

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
# find_timing_paths frees the previous result on its next call, so every
# result is copied out at once.
proc worst_ends {corner delay count} {
  set rows {}
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner \
                      -group_path_count $count -endpoint_path_count 1 -sort_by_slack] {
    lappend rows [list [get_property $path_end slack] \
                    [get_full_name [get_property $path_end startpoint]] \
                    [get_full_name [get_property $path_end endpoint]]]
  }
  return $rows
}

proc worst_slack {corner delay} {
  set rows [worst_ends $corner $delay 1]
  if {[llength $rows] == 0} {
    return "none"
  }
  return [format "%.1f" [lindex $rows 0 0]]
}

proc failing_count {corner delay} {
  return [llength [find_timing_paths -path_delay $delay -corner $corner \
                     -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]]
}

proc path_table {channel rows} {
  puts $channel [format "%9s  %-56s  %s" "slack" "startpoint" "endpoint"]
  foreach row $rows {
    puts $channel [format "%9.1f  %-56s  %s" {*}$row]
  }
}

# -----------------------------------------------------------------------------
# Design and parasitics
# -----------------------------------------------------------------------------
if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc

  # The synchronous reset is one unbuffered net to every flop until placement
  # builds its tree, so paths from i_rst_n are left out here. The layout run
  # times them.
  set_false_path -from [get_ports i_rst_n]
  set scope "synthesized netlist, no wire load, ideal clock, paths from i_rst_n not timed"
} else {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set scope "routed, extracted parasitics, propagated clock"
}

# -----------------------------------------------------------------------------
# Cell count
# -----------------------------------------------------------------------------
set std_cells 0
set macros    0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    incr macros
  } else {
    incr std_cells
  }
}

# -----------------------------------------------------------------------------
# Slack as mapped
# -----------------------------------------------------------------------------
set setup_wc      [worst_slack WC max]
set setup_fails   [failing_count WC max]
set mapped_rows   [worst_ends WC max $detail]

report_checks -path_delay max -corner WC -group_path_count $detail \
  -endpoint_path_count 1 -fields {fanout slew cap} -digits 1 \
  > $report_dir/setup_paths_mapped.rpt

# -----------------------------------------------------------------------------
# Slack with high-fanout nets buffered, and the other checks
# -----------------------------------------------------------------------------
# Before placement no net has a buffer tree, and a net to many macro pins or
# flops is far slower than it will be. Each net with fanout_limit or more loads
# is given the load of one buffer (tree_load fF) instead. The delay of the tree
# itself is not counted.
set buffered_nets 0
if {$stage eq "synth"} {
  foreach net [get_nets -hierarchical *] {
    set loads [llength [get_pins -quiet -of_objects $net -filter "direction==input"]]
    if {$loads >= $fanout_limit} {
      set_load -subtract_pin_load $tree_load $net
      incr buffered_nets
    }
  }
  set buffered_wc    [worst_slack WC max]
  set buffered_fails [failing_count WC max]
  set buffered_rows  [worst_ends WC max $path_count]

  report_checks -path_delay max -corner WC -group_path_count $detail \
    -endpoint_path_count 1 -fields {fanout slew cap} -digits 1 \
    > $report_dir/setup_paths_buffered.rpt
}

set setup_bc      [worst_slack BC max]
set hold_wc       [worst_slack WC min]
set hold_bc       [worst_slack BC min]

report_checks -path_delay min -corner BC -group_path_count $detail \
  -endpoint_path_count 1 -fields {fanout slew cap} -digits 1 \
  > $report_dir/hold_paths_bc.rpt
report_design_area > $report_dir/area.rpt

# Electrical limits, at every corner, on the routed design only, because
# before placement no net is buffered. Neither the ASAP7 libraries nor the
# constraints set a fanout limit, and the summary says so where none is set.
if {$stage ne "synth"} {
  set slew_fails [sta::max_slew_violation_count]
  set cap_fails  [sta::max_capacitance_violation_count]
  if {[sta::max_fanout_check_limit] < 1e30} {
    set fanout_fails [sta::max_fanout_violation_count]
  } else {
    set fanout_fails "no limit set"
  }
  report_check_types -max_slew -max_capacitance -max_fanout -violators \
    > $report_dir/limits.rpt
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set params [expr {$::env(SYN_PARAMS) eq {} ? {defaults} : $::env(SYN_PARAMS)}]

set summary [open $report_dir/summary.txt w]
puts $summary "design                $::env(DESIGN_NAME)"
puts $summary "parameters            $params"
puts $summary "stage                 $stage ($scope)"
puts $summary "clock                 i_clk [get_property [get_clocks i_clk] period] ps"
puts $summary "std cells             $std_cells"
puts $summary "macros                $macros"
puts $summary "setup WNS WC          $setup_wc ps ($setup_fails failing endpoints)"
if {$stage eq "synth"} {
  puts $summary "setup WNS WC buffered $buffered_wc ps ($buffered_fails failing endpoints,\
    $buffered_nets nets of $fanout_limit or more loads at $tree_load fF)"
}
puts $summary "setup WNS BC          $setup_bc ps"
puts $summary "hold WNS WC           $hold_wc ps"
puts $summary "hold WNS BC           $hold_bc ps"
if {$stage ne "synth"} {
  puts $summary "slew violations       $slew_fails"
  puts $summary "cap violations        $cap_fails"
  puts $summary "fanout violations     $fanout_fails"
}
if {$stage ne "synth"} {
  puts $summary "routed                [expr {[design_is_routed] ? {yes} : {no}}]"
}
puts $summary ""
puts $summary "Worst setup endpoints at WC, as mapped"
path_table $summary $mapped_rows
if {$stage eq "synth"} {
  puts $summary ""
  puts $summary "Worst setup endpoints at WC, high-fanout nets buffered"
  path_table $summary $buffered_rows
}
close $summary

puts [exec cat $report_dir/summary.txt]

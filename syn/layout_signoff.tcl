# Sign-off figures of the routed layout

# Run right after detailed routing, before the flow stops on unrouted nets, so
# that a layout that fails still leaves its figures. Write one report with a
# section per figure, read by syn/pnr_report.py, and the routed netlist for the
# equivalence check. Fillers added later change no timing and no logic.
set signoff_file $::env(REPORTS_DIR)/5_signoff.rpt
set signoff_dir $::env(REPORTS_DIR)/signoff
file mkdir $signoff_dir
puts "layout: writing sign-off figures to $signoff_file"

set block [ord::get_db_block]

# Extract the routed wires and time on them. Extraction refuses a layout with
# opens or shorts, which then is timed on the global route's estimate, and the
# report marks it.
define_process_corner -ext_model_index 0 X
if {[catch {extract_parasitics -ext_model_file $::env(RCX_RULES)} message]} {
  puts "layout: extraction refused ($message), timing on the global route"
  estimate_parasitics -global_routing
  set extracted 0
} else {
  write_spef $::env(RESULTS_DIR)/5_2_route.spef
  read_spef $::env(RESULTS_DIR)/5_2_route.spef
  set extracted 1
}

# Write the routed netlist without taps and fillers
write_verilog $::env(RESULTS_DIR)/5_2_route.v -remove_cells [find_physical_only_masters]

set channel [open $signoff_file w]

# Count instances by kind
set cell_count 0
set macro_count 0
set physical_count 0
set macro_area 0.0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
  } elseif {[is_physical_only_master $master]} {
    incr physical_count
  } else {
    incr cell_count
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die [$block getDieArea]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]

puts $channel "section area"
puts $channel [format "die_area %.1f" $die_area]
puts $channel [format "core_area %.1f" $core_area]
puts $channel [format "cell_area %.1f" $cell_area]
puts $channel [format "macro_area %.1f" $macro_area]
puts $channel "section cells"
puts $channel "cells $cell_count"
puts $channel "macros $macro_count"
puts $channel "physical $physical_count"

# Count signal nets with pins but no wire
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "section routing"
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets $unrouted"
puts $channel "design_is_routed [design_is_routed]"
puts $channel "section parasitics"
puts $channel "extracted $extracted"
close $channel

# List the worst path and every failing endpoint of each corner and check
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set base $signoff_dir/${corner}_${check}
    report_checks -path_delay $delay -scenes $corner -format end \
      -group_path_count 1 > ${base}_worst.rpt
    report_checks -path_delay $delay -scenes $corner -format end \
      -group_path_count 1000000 -slack_max 0 > ${base}_failing.rpt
    report_checks -path_delay $delay -scenes $corner -group_path_count 5 \
      -fields {slew capacitance fanout} > ${base}_paths.rpt
  }
}

# Show that the reset is timed again after the floorplan's cut
report_checks -path_delay max -from [get_ports i_rst_n] -format end \
  -group_path_count 1 > $signoff_dir/reset_setup.rpt

# Synthesized timing of the whole design

source $::env(SCRIPTS_DIR)/load.tcl
set reports_dir $::env(REPORTS_DIR)
set report_file $reports_dir/synth_sta.rpt
set summary_file $reports_dir/sta_summary.txt
file delete -force $report_file $summary_file

# Load the netlist at both corners
# The flow defines one timing corner per library set of CORNERS.
load_design 1_synth.odb 1_synth.sdc
puts "synth_sta: synthesized design of $::env(DESIGN_NAME) loaded"

# Count cells and area
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master getType] ni {CORE BLOCK}} {
    continue
  }
  incr cells
  if {[$master getType] eq "BLOCK"} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
puts [format "synth_sta: %d cells (%d macros), %.1f um2" $cells $macros $area]

# Buffer the wide nets
# The netlist is not placed, and its resets, enables and wide selects drive
# thousands of pins from one gate. They are buffered as the placement of each
# unit buffers them, with every wire taken as zero length.
repair_design -pre_placement

# Repair hold
# The inputs are taken to hold only 20 ps past the clock, and a flop that
# registers one directly needs more at the slow corner. The layout of each
# unit repairs these with buffers, so the same repair runs here.
repair_timing -hold
set buffered [expr {[llength [$block getInsts]] - $cells}]
puts "synth_sta: $buffered buffers added"

# Measure setup and hold slack per corner
set status 0
set figures {}
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  set setup_total [sta::total_negative_slack -max -corner $corner]
  foreach {name value} [list setup $setup hold $hold "total negative setup" $setup_total] {
    if {![string is double -strict $value] || [string match -nocase *inf* $value]} {
      puts "synth_sta: FAIL, $name slack at corner $corner is not a number ($value)"
      exit 1
    }
  }
  if {$setup < 0.0 || $hold < 0.0} {
    set status 1
  }
  append figures [format " %s setup %.1f ps tns %.1f ps hold %.1f ps" $corner $setup $setup_total $hold]
  report_checks -path_delay max -scenes $corner -group_path_count 5 -format full_clock_expanded \
    -fields {fanout capacitance slew} -digits 1 >> $report_file
  report_checks -path_delay min -scenes $corner -group_path_count 5 -format full_clock_expanded \
    -fields {fanout capacitance slew} -digits 1 >> $report_file
}
if {$cells == 0 || ![file exists $report_file]} {
  puts "synth_sta: FAIL, no cells or no report"
  exit 1
}

# Write the summary line
set summary [format "synth: %s config %s cells %d (%d macros) area %.1f um2 buffers %d%s report %s" \
  $::env(UNIT) $::env(CONFIG) $cells $macros $area $buffered $figures $report_file]
set channel [open $summary_file w]
puts $channel $summary
close $channel
puts $summary
if {$status} {
  puts "synth_sta: FAIL, negative slack"
  exit 1
}

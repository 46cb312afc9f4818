# Slow-corner timing after placement

set results_dir $::env(RESULTS_DIR)
set reports_dir $::env(REPORTS_DIR)
set report_file $reports_dir/sta_slow.rpt
set summary_file $reports_dir/sta_summary.txt
file delete -force $report_file $summary_file

# Read the slow corner only
# The flow reads both corners into one analysis, and the worst-slack figures
# would then mix them. Load the slow libraries alone to keep one corner.
foreach library $::env(WC_LIB_FILES) {
  read_liberty $library
}
read_db $results_dir/3_place.odb
read_sdc $results_dir/3_place.sdc
source $::env(PLATFORM_DIR)/setRC.tcl
estimate_parasitics -placement
puts "sta: placed design of $::env(DESIGN_NAME) loaded"

# Count placed cells and area
# Well taps and fillers are physical only and are left out.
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

# Measure setup slack
set worst_slack [sta::time_sta_ui [sta::worst_slack_cmd max]]
set negative_total [sta::time_sta_ui [sta::total_negative_slack_cmd max]]

# Write the report
report_worst_slack -max -digits 1 > $report_file
report_tns -max -digits 1 >> $report_file
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report_file
report_checks -path_delay max -group_path_count 3 -sort_by_slack -format full_clock_expanded \
  -fields {fanout capacitance slew} -digits 1 >> $report_file
puts "sta: report written to $report_file"

# Refuse a figure that is not a number
foreach {name value} [list cells $cells area $area "worst slack" $worst_slack "total negative slack" \
                        $negative_total] {
  if {![string is double -strict $value] || [string match -nocase *inf* $value]} {
    puts "sta: FAIL, $name is not a number ($value)"
    exit 1
  }
}
if {$cells == 0 || ![file exists $report_file]} {
  puts "sta: FAIL, no cells or no report"
  exit 1
}

# Print the summary line
set params [string trim $::env(PARAMS)]
if {$params eq ""} {
  set params "-"
}
set summary [format "synth: %s config %s params {%s} cells %d (%d macros) area %.1f um2 worst slack %.1f ps tns %.1f ps report %s" \
  $::env(UNIT) $::env(CONFIG) $params $cells $macros $area $worst_slack $negative_total $report_file]
set summary_channel [open $summary_file w]
puts $summary_channel $summary
close $summary_channel
puts $summary

# Routed timing at both corners

source $::env(SCRIPTS_DIR)/load.tcl
set results_dir $::env(RESULTS_DIR)
set reports_dir $::env(REPORTS_DIR)
set figures_file $reports_dir/route_figures.txt
set paths_file $reports_dir/route_paths.rpt
file delete -force $figures_file $paths_file

# Load the routed design with extracted parasitics
# The flow defines one timing corner per library set of CORNERS, and the SPEF from
# the final report applies to each of them.
load_design 6_final.odb 6_final.sdc
set spef_file $results_dir/6_final.spef
if {![file exists $spef_file]} {
  puts "route_sta: FAIL, no extracted parasitics in $spef_file"
  exit 1
}
read_spef $spef_file
set_propagated_clock [all_clocks]
puts "route_sta: routed design of $::env(DESIGN_NAME) loaded"

# Time the ports from the routed clock tree
# The reference flop is picked again on the extracted parasitics.
source [file join [file dirname [info script]] clock_reference.tcl]
set reference_pin [clock_reference_apply]

# Count cells and area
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

# Count signal nets without a routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Measure setup and hold slack per corner
set figures [list cells $cells macros $macros area [format %.1f $area] unrouted_nets $unrouted]
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -max -corner $corner]
  set hold [sta::worst_slack -min -corner $corner]
  foreach {name value} [list setup $setup hold $hold] {
    if {![string is double -strict $value] || [string match -nocase *inf* $value]} {
      puts "route_sta: FAIL, $name slack at corner $corner is not a number ($value)"
      exit 1
    }
  }
  lappend figures setup_slack_$corner [format %.1f $setup] hold_slack_$corner [format %.1f $hold]
  lassign [clock_reference_arrival $reference_pin $corner] early late
  set insertion($corner) [list $early $late]
  lappend figures clock_insertion_early_$corner [format %.1f $early] clock_insertion_late_$corner \
    [format %.1f $late]
  report_checks -path_delay max -scenes $corner -group_path_count 3 -format full_clock_expanded \
    -fields {fanout capacitance slew} -digits 1 >> $paths_file
  report_checks -path_delay min -scenes $corner -group_path_count 3 -format full_clock_expanded \
    -fields {fanout capacitance slew} -digits 1 >> $paths_file
}

# Write the unit's timing abstract at each corner
# The assembled boundary check (make top-sta) times the parent's netlist with
# these abstracts in place of the units. It places each unit's clock pin by the
# reference arrival, which goes into the library comment.
foreach corner $::env(CORNERS) {
  set abstract $reports_dir/abstract_$corner.lib
  write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
    -cell_name $::env(DESIGN_NAME) $abstract
  set channel [open $abstract]
  set text [read $channel]
  close $channel
  set comment [format {comment : "clock insertion early %.2f late %.2f ps";} {*}$insertion($corner)]
  if {![regsub {comment\s*:\s*"[^"]*";} $text $comment text]} {
    puts "route_sta: FAIL, no library comment in $abstract"
    exit 1
  }
  set channel [open $abstract w]
  puts -nonewline $channel $text
  close $channel
}

# Write the unit's abstract LEF
# The assembled check links the parents' glue with it to buffer that glue.
write_abstract_lef -bloat_occupied_layers $reports_dir/$::env(DESIGN_NAME).lef

# Write one figure a line
set channel [open $figures_file w]
foreach {name value} $figures {
  puts $channel "$name $value"
}
close $channel
puts "route_sta: figures written to $figures_file"

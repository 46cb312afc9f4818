# Boundary timing of a parent with its leaf units as routed abstracts

set parent $::env(MFRB_PARENT)
set units $::env(MFRB_UNITS)
set work_dir $::env(MFRB_STA_DIR)
set corner $::env(MFRB_CORNER)
set abstract_pattern $::env(MFRB_ABSTRACT)
set lef_pattern $::env(MFRB_ABSTRACT_LEF)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner_tag [dict get {WC SS BC FF} $corner]
source [file join [file dirname [file normalize [info script]]] abstracts.tcl]

# Read the cells of the corner, the same releases the flow reads, and the RAM macros
foreach group {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
  OA_RVT_%s_nldm_211120.lib.gz SIMPLE_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_[format $group $corner_tag]
}
foreach library [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $library
}

# Read the routed abstract of every leaf unit
# The abstract's comment gives the clock arrival at the unit's reference flop,
# early and late. Setup takes the late figure and hold the early one.
lassign [abstract_lookup $units $corner $abstract_pattern $lef_pattern] missing unmeasured found
if {![abstract_report $missing $unmeasured $corner]} {
  exit 1
}
dict for {unit entry} $found {
  lassign $entry path early late
  set insertion($unit) [expr {$corner eq "WC" ? $late : $early}]
  puts "top-sta: $unit from $path, clock insertion $insertion($unit) ps"
  read_liberty $path
}

# Time the buffered glue with the clock propagated
# The glue has no clock tree. Each abstract's arcs already hold the leaf's own
# routed tree, which an ideal clock would count a second time.
read_verilog $work_dir/${parent}_buffered.v
link_design $parent
read_sdc $::env(MFRB_SDC)

# Place every leaf's clock pin ahead of the glue's flops
# Each leaf's clock pin gets a clock of its own with the leaf's insertion as a
# negative source latency, so that its reference flop is clocked together with
# the glue's flops at the clock port. This is the top-level tree balanced to
# every leaf's reference flop.
set clock_source [lindex [get_property [get_clocks clk] sources] 0]
set unplaced {}
foreach cell [get_cells *] {
  set unit [get_property $cell ref_name]
  if {![info exists insertion($unit)]} {
    continue
  }
  set instance [get_full_name $cell]
  set pin {}
  foreach candidate [get_pins -of_objects $cell] {
    if {[get_property $candidate lib_pin_name] eq "clk"} {
      set pin $candidate
    }
  }
  if {$pin eq ""} {
    lappend unplaced $instance
    continue
  }
  set name clk_[regsub -all {[^A-Za-z0-9_]} $instance _]
  create_generated_clock -name $name -source $clock_source -divide_by 1 $pin
  set_clock_latency -source [expr {-$insertion($unit)}] [get_clocks $name]
}
if {[llength $unplaced]} {
  puts "top-sta: FAIL, no clk pin on: $unplaced"
  exit 1
}
set_propagated_clock [all_clocks]
if {$corner eq "WC"} {
  set kind max
} else {
  set kind min
}
set slack [sta::time_sta_ui [sta::worst_slack_cmd $kind]]
report_checks -path_delay $kind -group_path_count 10 -format full_clock_expanded -digits 1 > $work_dir/paths_$corner.rpt
if {![string is double -strict $slack] || [string match -nocase *inf* $slack]} {
  puts "top-sta: FAIL, $kind slack at corner $corner is not a number ($slack)"
  exit 1
}
puts [format "top-sta: %s corner %s %s slack %.1f ps, report %s" $parent $corner \
  [dict get {max setup min hold} $kind] $slack $work_dir/paths_$corner.rpt]
if {$slack < 0} {
  puts "top-sta: FAIL, negative slack"
  exit 1
}

# Boundary timing of a parent with its units as routed abstracts

set parent $::env(MFRB_PARENT)
set units $::env(MFRB_UNITS)
set work_dir $::env(MFRB_STA_DIR)
set corner $::env(MFRB_CORNER)
set abstract_paths $::env(MFRB_ABSTRACTS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner_tag [dict get {WC SS BC FF} $corner]

# Read the cells of the corner, the same releases the flow reads, and the RAM macros
foreach group {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz
  OA_RVT_%s_nldm_211120.lib.gz SIMPLE_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_[format $group $corner_tag]
}
foreach library [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $library
}

# Read one abstract a unit, a routed one ahead of one written by the unit's own run
set missing {}
foreach unit $units {
  set found {}
  foreach pattern $abstract_paths {
    set abstract [string map [list UNIT $unit CORNER $corner] $pattern]
    if {[file exists $abstract]} {
      set found $abstract
      break
    }
  }
  if {$found eq ""} {
    lappend missing $unit
    continue
  }
  puts "top-sta: $unit from $found"
  read_liberty $found
}
if {[llength $missing]} {
  puts "top-sta: FAIL, no routed abstract and no passing top-sta of its own at corner $corner for: $missing"
  exit 1
}

# Time the parent with the clock propagated
# The glue has no clock tree, so the clock reaches every unit's clock pin and
# every flop of the parent at the same time. Each abstract's arcs are measured
# from its clock pin and already hold its own routed clock tree. With an ideal
# clock the timer would take that tree off the capture time a second time, which
# hides it from hold.
read_verilog $work_dir/${parent}_glue.v
link_design $parent
read_sdc $::env(MFRB_SDC)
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

# Write the parent's abstract for the parent above it
write_timing_model -library_name ${parent}_$corner -cell_name $parent $work_dir/abstract_$corner.lib
puts "top-sta: abstract written to $work_dir/abstract_$corner.lib"

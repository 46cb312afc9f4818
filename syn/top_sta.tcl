# Boundary timing of a parent with its units as routed abstracts

set parent $::env(MFRB_PARENT)
set units $::env(MFRB_UNITS)
set work_dir $::env(MFRB_STA_DIR)
set corner $::env(MFRB_CORNER)
set abstract_dir $::env(MFRB_ABSTRACTS)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set corner_tag [dict get {WC SS BC FF} $corner]

# Read the cells of the corner and one abstract a unit
foreach library [glob $lib_dir/asap7sc7p5t_*_RVT_${corner_tag}_nldm_*.lib*] {
  read_liberty $library
}
set missing {}
foreach unit $units {
  set abstract [string map [list UNIT $unit CORNER $corner] $abstract_dir]
  if {![file exists $abstract]} {
    lappend missing $unit
    continue
  }
  read_liberty $abstract
}
if {[llength $missing]} {
  puts "top-sta: FAIL, no routed abstract at corner $corner for: $missing"
  exit 1
}

# Time the parent with an ideal clock to every unit's clock port
read_verilog $work_dir/${parent}_glue.v
link_design $parent
read_sdc $::env(MFRB_SDC)
if {$corner eq "WC"} {
  set kind max
} else {
  set kind min
}
set slack [sta::time_sta_ui [sta::worst_slack_cmd $kind]]
report_checks -path_delay $kind -group_path_count 10 -format full -digits 1 > $work_dir/paths_$corner.rpt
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

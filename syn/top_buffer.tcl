# Fanout buffering of a parent's glue

set parent $::env(MFRB_PARENT)
set units $::env(MFRB_UNITS)
set work_dir $::env(MFRB_STA_DIR)
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
source [file join [file dirname [file normalize [info script]]] abstracts.tcl]

# Read the technology, the cells, the RAM macros and every leaf's routed view
read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro [glob $platform_dir/lef/fakeram*.lef $platform_dir/lef/fakeregfile*.lef] {
  read_lef $macro
}
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach library [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  read_liberty $library
}
lassign [abstract_lookup $units WC $::env(MFRB_ABSTRACT) $::env(MFRB_ABSTRACT_LEF)] missing unmeasured found
if {![abstract_report $missing $unmeasured WC]} {
  exit 1
}
dict for {unit entry} $found {
  read_lef [string map [list UNIT $unit] $::env(MFRB_ABSTRACT_LEF)]
  read_liberty [lindex $entry 0]
}

# Buffer the glue's wide nets at the slow corner
# The parents' own logic is never placed, and its synchronized reset and wide
# selects drive thousands of pins from one gate. Without a buffer tree those
# nets alone miss setup by tens of nanoseconds, so they are buffered here
# without placement as the top-level layout would buffer them.
read_verilog $work_dir/${parent}_glue.v
link_design $parent
read_sdc $::env(MFRB_SDC)
set before [llength [get_cells *]]
repair_design -pre_placement
puts [format "top-sta: %s glue buffered, %d cells before and %d after" $parent $before \
  [llength [get_cells *]]]
write_verilog $work_dir/${parent}_buffered.v

# Netlist for the port path search

set unit $::env(MFRB_UNIT)
set mode $::env(MFRB_MODE)
set file_list $::env(MFRB_FILE_LIST)
set out_file $::env(MFRB_OUT)

# Leave the units or parts of a parent as black boxes
set options {}
if {$mode eq "parent"} {
  set handle [open rtl/$unit.sv]
  set text [read $handle]
  close $handle
  set children {}
  foreach {line name} [regexp -all -line -inline {^\s*(mfrb_\w+)\M} $text] {
    if {![string match *_pkg $name] && $name ni $children} {
      lappend children $name
    }
  }
  foreach name $children {
    lappend options --blackboxed-module $name
  }
  puts "port_paths: $unit with [llength $children] black boxes"
}

# Elaborate without the memory passes
# Array reads then stay combinational cells and every register stays a flop,
# so a path through an array read is followed and one through a flop is not.
yosys read_slang --no-proc --unroll-limit=1000000 -f $file_list --top $unit {*}$options
yosys hierarchy -top $unit
yosys proc
if {$mode eq "unit"} {
  yosys flatten
}
yosys opt_clean
yosys write_json $out_file

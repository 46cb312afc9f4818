# Parent netlist with its leaf units as black boxes

set file_list $::env(MFRB_FILE_LIST)
set parent $::env(MFRB_PARENT)
set units $::env(MFRB_UNITS)
set work_dir $::env(MFRB_STA_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
source [file join [file dirname [file normalize [info script]]] abstracts.tcl]
file mkdir $work_dir/lib

# Stop before mapping when any corner lacks an abstract
set complete 1
foreach corner $::env(MFRB_CORNERS) {
  lassign [abstract_lookup $units $corner $::env(MFRB_ABSTRACT) $::env(MFRB_ABSTRACT_LEF)] missing unmeasured
  if {![abstract_report $missing $unmeasured $corner]} {
    set complete 0
  }
}
if {!$complete} {
  exit 1
}

# Unpack the typical-corner RVT libraries
set libs {}
foreach name {
  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
} {
  set target $work_dir/lib/[file rootname $name]
  exec gzip -dc $lib_dir/$name > $target
  lappend libs $target
}
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
set lib_args {}
foreach lib [concat $libs [list $seq_lib]] {
  lappend lib_args -liberty $lib
}

# Read the RAM macros as black boxes
# The parent's own FIFOs tile their RAMs onto the same macros as the unit layouts.
foreach macro_lib [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib] {
  yosys read_liberty -lib $macro_lib
}

# Read the parent with every leaf unit left as a black box
# Parents below are flattened into the glue, so a path through a lower
# parent's own logic is timed between the leaf abstracts on either side.
set blackboxes {}
foreach unit $units {
  lappend blackboxes --blackboxed-module $unit
}
yosys read_slang --unroll-limit=1000000 -D MFRB_ASAP7_MACROS -f $file_list --top $parent {*}$blackboxes
yosys hierarchy -check -top $parent

# Map the glue logic to cells
yosys synth -top $parent -flatten -run :fine
yosys memory_map
yosys opt -full
yosys techmap
yosys opt -fast
yosys dfflibmap -liberty $seq_lib
yosys abc {*}$lib_args
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys setundef -zero
yosys stat

# Drop the parameters of the units, which the timer's netlist reader refuses
# A unit's abstract is laid out with its default parameters, so every instance
# of it is timed with that one abstract.
foreach unit $units {
  yosys tee -q -o $work_dir/params.txt dump t:$unit
  set channel [open $work_dir/params.txt]
  set names {}
  foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+)} [read $channel]] {
    lappend names $name
  }
  close $channel
  foreach name [lsort -unique $names] {
    yosys setparam -unset $name t:$unit
  }
}
yosys write_verilog -noattr -noexpr -nohex -nodec $work_dir/${parent}_glue.v

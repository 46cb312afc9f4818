# Gate-level netlist of the top

set file_list $::env(MFRB_FILE_LIST)
set work_dir $::env(MFRB_GATE_DIR)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set top mfrb_top
file mkdir $work_dir/lib
set started [clock milliseconds]

proc stage {name} {
  global started
  puts [format "gate: %s at %.1f s" $name [expr {([clock milliseconds] - $started) / 1000.0}]]
}

# Unpack the typical-corner RVT libraries
set libs {}
foreach name {
  asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
  asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
} {
  set target $work_dir/lib/[file rootname [file tail $name]]
  if {[file extension $name] eq ".gz"} {
    exec gzip -dc $lib_dir/$name > $target
  } else {
    set target $work_dir/lib/$name
    file copy -force $lib_dir/$name $target
  }
  lappend libs $target
}
set seq_lib [lindex $libs end]
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

# The platform keeps these cells out of synthesis
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}

# Read the design with the RAM macros as black boxes
puts "gate: reading $file_list, top $top"
set macros [lsort [glob rtl/macro/*.sv]]
set blackboxes {}
foreach macro $macros {
  lappend blackboxes --blackboxed-module [file rootname [file tail $macro]]
}
yosys read_slang -DMFRB_ASAP7_MACROS --keep-hierarchy --unroll-limit=1000000 \
  --threads $::env(MFRB_GATE_THREADS) -f $file_list {*}$macros {*}$blackboxes --top $top
yosys hierarchy -top $top
stage "read"

# Keep one module of each set of identical instance copies. The copies differ
# only in the numbers of their private names, so each is replaced by the first
# one before synthesis.
yosys write_rtlil $work_dir/read.il
set copy_list [exec python3 syn/gate_dedup.py $work_dir/read.il 2>@ stdout]
file delete $work_dir/read.il
set copies 0
foreach line [split $copy_list "\n"] {
  if {[llength $line] == 2} {
    yosys chtype -map [lindex $line 0] [lindex $line 1]
    incr copies
  }
}
yosys hierarchy -top $top
yosys tee -q -o $work_dir/modules.txt ls
stage "replaced $copies module copies"

# Drop the initial values that slang gives variables, because the flops of the
# netlist have none. Map the wide table selects to multiplexers before the
# first optimization, as the unit flow does.
yosys setattr -unset init
yosys bmuxmap

# Synthesize with the hierarchy kept, one module per instance as slang writes
# it. A flat top spends most of an hour in the fine passes, because the FDMT
# and boxcar tables get merged into the logic around every instance. The check
# and share passes of synth are left out as well, because make elab runs the
# checks on the RTL and sharing only saves area.
yosys proc
yosys opt_expr
yosys opt_clean
yosys opt -nodffe -nosdff
yosys fsm
yosys opt
yosys wreduce
yosys peepopt
yosys opt_clean
yosys alumacc
yosys opt
yosys memory -nomap
yosys opt_clean
stage "synthesized coarse"

yosys opt -fast -full
yosys memory_map
yosys opt -full
stage "synthesized fine"

# Map one module at a time. Mapping the whole design at once holds every
# module in single-bit gates together and needs more than 3 GB.
set module_file [open $work_dir/modules.txt]
set modules {}
foreach line [split [read $module_file] "\n"] {
  set name [string trim $line]
  if {$name ne "" && ![string match "*modules:" $name]} {
    lappend modules $name
  }
}
close $module_file
set mapped 0
foreach module $modules {
  yosys cd $module
  yosys techmap
  yosys opt -fast
  yosys dfflibmap -liberty $seq_lib {*}$dont_use
  yosys opt -purge
  yosys abc {*}$lib_args {*}$dont_use
  yosys opt_clean -purge
  yosys cd
  incr mapped
  if {$mapped % 50 == 0} {
    stage "mapped $mapped of [llength $modules] modules"
  }
}
stage "mapped logic"

# Tie off constants
yosys setundef -zero
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
stage "mapped"

# Write the cell netlist with its area. It keeps the name of an unchecked
# netlist until the check below passes, so that a failed check can be read.
yosys tee -q -o $work_dir/cells.txt stat -top $top {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $work_dir/mfrb_top_cells_unchecked.v
stage "wrote the cell netlist"

# Check the netlist against the cell pin directions
foreach lib $libs {
  yosys read_liberty -lib -ignore_miss_func $lib
}
yosys tee -q -o $work_dir/check.txt check
set check_file [open $work_dir/check.txt]
set problems [lsearch -all -inline -glob [split [read $check_file] "\n"] "Warning:*"]
close $check_file
foreach problem $problems {
  puts "gate: $problem"
}
if {[llength $problems] > 0} {
  puts "gate: FAIL, [llength $problems] problems in the cell netlist"
  exit 1
}
file rename -force $work_dir/mfrb_top_cells_unchecked.v $work_dir/mfrb_top_cells.v
stage "checked"

# Write the liberty function of every cell as a module, so that Verilator can
# read the cell netlist with it. The netlist keeps its hierarchy, and the
# harness probes bound to inner modules find no target in it.
yosys design -reset
foreach lib $libs {
  yosys read_liberty -ignore_miss_func $lib
}
yosys write_verilog -noattr $work_dir/asap7_cell_functions.v
stage "wrote the cell functions"

# Gate-level netlist of the top
#
# Run as: yosys -c syn/gate_netlist.tcl, with MFRB_FILE_LIST, MFRB_GATE_DIR and
# FLOW_HOME set in the environment.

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
yosys read_slang -DMFRB_ASAP7_MACROS --unroll-limit=1000000 -f $file_list {*}$macros {*}$blackboxes \
  --top $top
yosys hierarchy -top $top
stage "read"

# Synthesize flat and map to cells. These are the steps of synth without its
# check and share passes, which take over ten minutes each on the flat top. The
# checks repeat what make elab does, and sharing only saves area.
yosys proc
yosys flatten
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
yosys techmap
yosys opt -fast
stage "synthesized fine"
yosys dfflibmap -liberty $seq_lib {*}$dont_use
yosys opt -purge
yosys abc {*}$lib_args {*}$dont_use
yosys setundef -zero
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
stage "mapped"
yosys tee -o $work_dir/cells.txt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $work_dir/mfrb_top_cells.v
stage "wrote the cell netlist"

# Expand every cell into its liberty function, so that Verilator can read it
foreach lib $libs {
  yosys read_liberty -ignore_miss_func $lib
}
yosys flatten
yosys opt_clean -purge
yosys write_verilog -noattr $work_dir/mfrb_top_expanded.v
stage "wrote the expanded netlist"

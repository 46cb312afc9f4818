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
yosys memory -nomap -nordff
yosys opt_clean
stage "synthesized coarse"

# Keep the storage array of every RAM wrapper as a black box, as a macro is
# kept. The read registers stay outside the array, so the wrapper's flops,
# selects and enables are synthesized with the rest and only the array and
# its read multiplexer are left to the model of dv/gate/mfrb_ram_store.sv.
set store_map [open $work_dir/ram_store_map.v w]
puts $store_map {module \$mem_v2 (RD_CLK, RD_EN, RD_ARST, RD_SRST, RD_ADDR, RD_DATA, WR_CLK, WR_EN, WR_ADDR, WR_DATA);
  parameter MEMID = "";
  parameter SIZE = 0;
  parameter OFFSET = 0;
  parameter ABITS = 0;
  parameter WIDTH = 0;
  parameter RD_PORTS = 0;
  parameter RD_CLK_ENABLE = 0;
  parameter RD_CLK_POLARITY = 0;
  parameter RD_TRANSPARENCY_MASK = 0;
  parameter RD_COLLISION_X_MASK = 0;
  parameter RD_WIDE_CONTINUATION = 0;
  parameter RD_CE_OVER_SRST = 0;
  parameter RD_ARST_VALUE = 0;
  parameter RD_SRST_VALUE = 0;
  parameter RD_INIT_VALUE = 0;
  parameter WR_PORTS = 0;
  parameter WR_CLK_ENABLE = 0;
  parameter WR_CLK_POLARITY = 0;
  parameter WR_PRIORITY_MASK = 0;
  parameter WR_WIDE_CONTINUATION = 0;
  parameter INIT = 0;
  input [RD_PORTS-1:0] RD_CLK, RD_EN, RD_ARST, RD_SRST;
  input [RD_PORTS*ABITS-1:0] RD_ADDR;
  output [RD_PORTS*WIDTH-1:0] RD_DATA;
  input [WR_PORTS-1:0] WR_CLK;
  input [WR_PORTS*WIDTH-1:0] WR_EN;
  input [WR_PORTS*ABITS-1:0] WR_ADDR;
  input [WR_PORTS*WIDTH-1:0] WR_DATA;
  wire _TECHMAP_FAIL_ = RD_PORTS != 1 || WR_PORTS != 1 || RD_CLK_ENABLE != 0 ||
      WR_CLK_ENABLE != 1 || WR_CLK_POLARITY != 1 || OFFSET != 0;
  mfrb_ram_store #(.DEPTH(SIZE), .WIDTH(WIDTH), .ADDR_WIDTH(ABITS)) _TECHMAP_REPLACE_ (
    .clk(WR_CLK), .we(WR_EN), .waddr(WR_ADDR), .wdata(WR_DATA), .raddr(RD_ADDR), .rdata(RD_DATA));
endmodule}
close $store_map
proc count_selected {pattern file} {
  yosys tee -q -o $file select -list $pattern
  set handle [open $file]
  set lines [llength [lsearch -all -inline -not [split [read $handle] "\n"] ""]]
  close $handle
  return $lines
}
set wrapper_memories [count_selected mfrb_ram_*/t:\$mem_v2 $work_dir/ram_arrays.txt]
yosys techmap -map $work_dir/ram_store_map.v mfrb_ram_*/t:\$mem_v2
yosys select -assert-none mfrb_ram_*/t:\$mem_v2
set other_memories [count_selected t:\$mem_v2 $work_dir/other_memories.txt]
stage "kept $wrapper_memories wrapper arrays as black boxes, $other_memories other memories go to flops"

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
yosys write_verilog -noattr -noexpr -nohex -nodec $work_dir/mfrb_top_cells_raw.v
stage "wrote the cell netlist"

# Break the long concatenations over several lines. Verilator refuses a line
# of more than 40,000 tokens, and the wide flop arrays of the FDMT engine give
# lines of several thousand signals. Every comma in the netlist is followed
# by whitespace, so a newline in place of that whitespace keeps every token.
proc wrap_netlist {source target} {
  set input [open $source r]
  set output [open $target w]
  set wrapped 0
  while {[gets $input line] >= 0} {
    if {[string length $line] > 2000} {
      set line [string map [list ", " ",\n    "] $line]
      incr wrapped
    }
    puts $output $line
  }
  close $input
  close $output
  file delete $source
  return $wrapped
}
set wrapped [wrap_netlist $work_dir/mfrb_top_cells_raw.v $work_dir/mfrb_top_cells_unchecked.v]
stage "wrapped $wrapped long lines"

# Check the netlist against the cell pin directions
foreach lib $libs {
  yosys read_liberty -lib -ignore_miss_func $lib
}
yosys read_verilog -lib -sv dv/gate/mfrb_ram_store.sv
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

# Elaboration check
#
# Run as: yosys -c syn/yosys_elab.tcl, with MFRB_FILE_LIST, MFRB_TOP and
# MFRB_ELAB_DIR set in the environment.

set file_list $::env(MFRB_FILE_LIST)
set top $::env(MFRB_TOP)
set work_dir $::env(MFRB_ELAB_DIR)
file mkdir $work_dir

# Intended exceptions, one {check pattern reason} each. The check is latch,
# check, x-driven or undriven, and the pattern is a glob on the reported line.
set exceptions {}

proc excepted {check line} {
  global exceptions
  foreach exception $exceptions {
    lassign $exception kind pattern reason
    if {$kind eq $check && [string match $pattern $line]} {
      puts "elab: excepted $check: $line ($reason)"
      return 1
    }
  }
  return 0
}

proc report {check lines} {
  set count 0
  foreach line $lines {
    if {![excepted $check $line]} {
      puts "elab: $check: $line"
      incr count
    }
  }
  return $count
}

set failures 0
set started [clock milliseconds]

proc stage {name} {
  global started
  puts [format "elab: %s at %.1f s" $name [expr {([clock milliseconds] - $started) / 1000.0}]]
}

# Read and elaborate
proc elaborate {} {
  global file_list top
  yosys read_slang --no-proc --unroll-limit=1000000 -f $file_list --top $top
  yosys hierarchy -check -top $top
  yosys proc
}

puts "elab: reading $file_list, top $top"
elaborate
stage "read and processed"

# Find latches
yosys tee -q -o $work_dir/latch.txt select -list {t:$dlatch} {t:$adlatch} {t:$dlatchsr} {t:$sr}
set latch_file [open $work_dir/latch.txt]
set latches [lsearch -all -inline -not [split [read $latch_file] "\n"] ""]
close $latch_file
incr failures [report latch $latches]

# Find loops and conflicting or missing drivers
yosys flatten
stage "flattened"
yosys bmuxmap
stage "mapped selects"
# The check pass spends time in the address width times the square of the
# data width on each asynchronous read port, so each one is first replaced by
# one node that every address bit reaches and that reaches every data bit. That keeps every path
# of the design, but leaves a memory without read ports, whose write ports
# opt_clean would then remove, so the undriven check reads the design again.
yosys techmap -map [file join [file dirname [info script]] yosys_elab_memrd.v] {t:$memrd_v2}
stage "replaced asynchronous read ports"
yosys tee -q -o $work_dir/check.txt check -noinit
set check_file [open $work_dir/check.txt]
set problems [lsearch -all -inline -glob [split [read $check_file] "\n"] "Warning:*"]
close $check_file
incr failures [report check $problems]
stage "checked drivers and loops"

# Find undriven nets that are kept
yosys design -reset
elaborate
yosys flatten
yosys bmuxmap
stage "read again"

# List the variables that only an x constant drives. read_slang ties every
# bit that nothing assigns to x through a $buf cell, which the undriven check
# below counts as a driver, so each such constant gets an $anyconst cell here
# before opt_clean folds the buffers.
yosys setundef -anyconst {t:$buf}
yosys opt_clean
yosys tee -q -o $work_dir/x_driven.txt dump {t:$anyconst}
set x_file [open $work_dir/x_driven.txt]
set x_driven {}
foreach line [split [read $x_file] "\n"] {
  if {![regexp {^\s*connect \\Y (.*)$} $line -> signal]} {
    continue
  }

  # Name each wire or slice of the output, joining a bit range to its wire
  foreach token [regexp -all -inline {[^\s{}]+} $signal] {
    if {[regexp {^\[[0-9:]+\]$} $token]} {
      lset x_driven end "[lindex $x_driven end]$token"
    } else {
      lappend x_driven "$top/[regsub {^\\} $token {}]"
    }
  }
}
close $x_file
incr failures [report x-driven $x_driven]
stage "checked x-driven nets"

# Tie the don't-care constants inside cells, so that only nets without any
# driver get an $anyseq cell
yosys setundef -zero t:*
yosys setundef -undriven -anyseq
yosys opt_clean
yosys tee -q -o $work_dir/undriven.txt select -list {t:$anyseq} %co1 w:* %i
set undriven_file [open $work_dir/undriven.txt]
set undriven [lsearch -all -inline -not [split [read $undriven_file] "\n"] ""]
close $undriven_file
incr failures [report undriven $undriven]
stage "checked undriven nets"

if {$failures > 0} {
  puts "elab: FAIL, $failures problems in $top"
  exit 1
}
puts "elab: PASS, $top"

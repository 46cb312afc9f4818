# Leaf unit abstracts

# Find each unit's routed abstract at one corner
# Returns the units without a timing abstract or an abstract LEF, the units
# whose timing abstract has no clock insertion figure, and a dictionary of the
# others with their path and early and late insertion. A figure that is not a
# plain number counts as missing.
proc abstract_lookup {units corner pattern lef_pattern} {
  set missing {}
  set unmeasured {}
  set found [dict create]
  foreach unit $units {
    set path [string map [list UNIT $unit CORNER $corner] $pattern]
    set lef [string map [list UNIT $unit] $lef_pattern]
    if {![file exists $path] || ![file exists $lef]} {
      lappend missing $unit
      continue
    }
    set channel [open $path]
    set text [read $channel]
    close $channel
    set number {-?[0-9]+(?:\.[0-9]+)?}
    if {![regexp "comment\\s*:\\s*\"clock insertion early ($number) late ($number) ps\"" $text -> early late]} {
      lappend unmeasured $unit
      continue
    }
    dict set found $unit [list $path $early $late]
  }
  return [list $missing $unmeasured $found]
}

# Report every unit that cannot be timed at a corner
# Returns 1 when every unit has an abstract with its figure.
proc abstract_report {missing unmeasured corner} {
  if {[llength $missing]} {
    puts "top-sta: FAIL, no routed abstract or abstract LEF at corner $corner for [llength $missing] units: $missing"
  }
  if {[llength $unmeasured]} {
    puts "top-sta: FAIL, no clock insertion figure in the abstract at corner $corner for: $unmeasured"
  }
  return [expr {[llength $missing] == 0 && [llength $unmeasured] == 0}]
}

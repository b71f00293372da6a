# Unit split against the unit before it
# Used where a unit has too many name-matched points for a partition each in eqy, so the designs
# are compared with Yosys's equivalence passes in one run. The caller names the top module and
# the instance that the split created (SPLIT_TOP, SPLIT_INSTANCE), the wires that the split gave
# another meaning (SPLIT_UNPAIRED) and the top's parameters (SPLIT_PARAMS, NAME=VALUE each).
# Each gold wire that the gate no longer has at the top but has under that instance is renamed
# to its place there, so that every register and wire of the two designs pairs up by name. Loop
# indices (one-letter integers, which keep their last value) and the named wires are left
# unpaired. The asynchronous resets are made synchronous, so that every register matches its
# twin from the first reset cycle on.
yosys -import
set top $::env(SPLIT_TOP)
set prefix "$::env(SPLIT_INSTANCE)."
set unpaired [expr {[info exists ::env(SPLIT_UNPAIRED)] ? $::env(SPLIT_UNPAIRED) : ""}]
set params ""
if {[info exists ::env(SPLIT_PARAMS)]} {
  foreach param $::env(SPLIT_PARAMS) {
    append params " -G $param"
  }
}

# Read both designs
yosys read_slang -f gold.f --top $top {*}$params
yosys prep -top $top
yosys rename $top gold
yosys design -stash gold
yosys read_slang -f gate.f --top $top {*}$params
yosys prep -top $top
yosys rename $top gate
yosys design -stash gate
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate

# Read the wire names of one side
proc wire_names {side} {
  yosys tee -q -o $side.names select -list $side/w:*
  set handle [open $side.names]
  set names [dict create]
  foreach line [split [read $handle] "\n"] {
    if {$line ne ""} {
      dict set names [string range $line [string length "$side/"] end] 1
    }
  }
  close $handle
  return $names
}

# Give the moved gold wires their place under the new instance
set gold_names [wire_names gold]
set gate_names [wire_names gate]
set count 0
yosys cd gold
foreach name [dict keys $gold_names] {
  if {![dict exists $gate_names $name] && [dict exists $gate_names "$prefix$name"]} {
    yosys rename "\\$name" "\\$prefix$name"
    incr count
  }
}
yosys cd
puts "split_equiv: $count gold wires moved under $prefix"
if {$count == 0} {
  error "no gold wire lies under $prefix in the gate"
}

# Leave the loop indices and the named wires unpaired by giving the gold ones names that the
# gate lacks
yosys cd gold
foreach name [dict keys $gold_names] {
  if {([regexp {^[a-z]$} $name] || [lsearch -exact $unpaired $name] >= 0) &&
      [dict exists $gate_names $name]} {
    yosys rename "\\$name" "\\gold_unpaired_$name"
  }
}
yosys cd

# Pair every other name and prove the pairs
yosys async2sync
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 5
yosys equiv_induct -seq 5
yosys equiv_status -assert

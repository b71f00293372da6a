# Timing engine split against the engine before it
# The split moved the per-bank and per-bank-group counters into their own module. Both designs
# run at the shipped 16 banks, one bank address apart. The engine's thousands of name-matched
# points are too many for a partition each, so the designs are compared with Yosys's
# equivalence passes in one run. Each gold name under the moved generate blocks is renamed to
# its place under the new module, so that every register and wire of the two designs pairs up
# by name. The asynchronous resets are made synchronous, so that every register matches its
# twin from the first reset cycle on.
yosys -import

# Read both designs
yosys read_slang -f gold.f --top chn_timing
yosys prep -top chn_timing
yosys rename chn_timing gold
yosys design -stash gold
yosys read_slang -f gate.f --top chn_timing
yosys prep -top chn_timing
yosys rename chn_timing gate
yosys design -stash gate
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate

# Give the moved gold names their place under the new module
yosys tee -q -o moved.txt select -list gold/w:g_bank* gold/w:g_bg*
set moved [open moved.txt]
set count 0
yosys cd gold
foreach line [split [read $moved] "\n"] {
  if {$line eq ""} continue
  set name [string range $line [string length "gold/"] end]
  yosys rename "\\$name" "\\u_banks.$name"
  incr count
}
close $moved
yosys cd
puts "split_timing: $count gold names moved under u_banks"
if {$count == 0} {
  error "no gold name lies under the moved generate blocks"
}

# Pair every name and prove the pairs
yosys async2sync
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 5
yosys equiv_induct -seq 5
yosys equiv_status -assert

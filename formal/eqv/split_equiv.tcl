# Unit split against the unit before it
# Used where a unit has too many name-matched points for a partition each in eqy, so the designs
# are compared with Yosys's equivalence passes in one run. The caller names the top module and
# the instances that the split created (SPLIT_TOP, SPLIT_INSTANCE), the wires that the split gave
# another meaning (SPLIT_UNPAIRED) and the top's parameters (SPLIT_PARAMS, NAME=VALUE each).
# Each gold wire that the gate no longer has at the top but has under one of those instances is
# renamed to its place there, so that every register and wire of the two designs pairs up by
# name. An instance given as OLD=NEW was an instance OLD before the split and now sits at NEW, so
# the gold wires under OLD move under NEW. Loop indices (one-letter integers, which keep their
# last value) and the named wires are left unpaired. Memories are mapped to registers, so that
# each word pairs with its twin. The asynchronous resets are made synchronous, so that every
# register matches its twin from the first reset cycle on.
#
# With SPLIT_CUT set, only the logic that the split moved is compared. The gate's new instances
# are flattened into the top, and every other instance on either side is cut out: its outputs
# become inputs of the top and its inputs outputs, which pair up by name like the wires. This
# holds only where each cut instance has a twin of the same module and parameters (the module
# name that the hierarchy gives it carries its parameters) and the split left that module's
# source alone, so the script checks both, against the modules of the changed files that the
# caller lists in SPLIT_CHANGED.
yosys -import
set top $::env(SPLIT_TOP)
set moves {}
foreach entry $::env(SPLIT_INSTANCE) {
  set parts [split $entry =]
  if {[llength $parts] == 2} {
    lappend moves [list "[lindex $parts 0]." "[lindex $parts 1]."]
  } else {
    lappend moves [list "" "$entry."]
  }
}
set unpaired [expr {[info exists ::env(SPLIT_UNPAIRED)] ? $::env(SPLIT_UNPAIRED) : ""}]
set params ""
if {[info exists ::env(SPLIT_PARAMS)]} {
  foreach param $::env(SPLIT_PARAMS) {
    append params " -G $param"
  }
}

# Read one design, flattened, or with the instances of unchanged modules cut out
proc read_side {side flat_instances} {
  global top params cut
  set cells [dict create]
  if {!$cut} {
    yosys read_slang -f $side.f --top $top {*}$params
    yosys prep -top $top
  } else {
    # Read with Yosys's own reader, which keeps the hierarchy and names each module after its
    # parameters, where read_slang flattens the design
    set includes {}
    set files {}
    set handle [open $side.f]
    foreach line [split [read $handle] "\n"] {
      if {[string match "+incdir+*" $line]} {
        lappend includes "-I[string range $line 8 end]"
      } elseif {$line ne ""} {
        lappend files $line
      }
    }
    close $handle
    set chparams {}
    foreach param $::env(SPLIT_PARAMS) {
      lassign [split $param =] name value
      lappend chparams -chparam $name $value
    }
    yosys read_verilog {*}$includes {*}$files
    yosys hierarchy -top $top {*}$chparams
    yosys proc
    yosys setattr -mod -set keep_hierarchy 1 *
    set types [cell_types $side $top]
    foreach instance $flat_instances {
      if {![dict exists $types $instance]} {
        error "$side has no instance $instance under $top"
      }
      yosys setattr -mod -unset keep_hierarchy [dict get $types $instance]
    }
    yosys flatten
    yosys hierarchy -top $top
    set cells [cell_types $side $top]
    yosys expose -evert $top/c:*
    yosys prep -top $top
  }
  yosys memory_map
  yosys opt_clean
  return $cells
}

# Read the module instances of a module as a dictionary from instance to module
proc cell_types {side module} {
  yosys select -module $module
  yosys write_rtlil -selected $side.cells.il
  yosys select -clear
  set handle [open $side.cells.il]
  set types [dict create]
  foreach line [split [read $handle] "\n"] {
    if {[regexp {^  cell (\S+) (\S+)$} $line -> type name] &&
        ([string index $type 0] eq "\\" || [string match {$paramod*} $type])} {
      dict set types [string range $name 1 end] $type
    }
  }
  close $handle
  return $types
}

# Take the definition's name from a module name with parameters
proc base_module {type} {
  if {[regexp {^\$paramod\$[0-9a-f]+\\([^\\]+)} $type -> base] ||
      [regexp {^\$paramod\\([^\\]+)} $type -> base] || [regexp {^\\(.+)$} $type -> base]} {
    return $base
  }
  return $type
}

# Read both designs
set cut [expr {[info exists ::env(SPLIT_CUT)] && $::env(SPLIT_CUT) ne ""}]
set flat_instances {}
foreach move $moves {
  lassign $move from to
  if {$from eq ""} {
    lappend flat_instances [string range $to 0 end-1]
  }
}
set gold_cells [read_side gold {}]
yosys rename $top gold
yosys design -stash gold
set gate_cells [read_side gate $flat_instances]
yosys rename $top gate
yosys design -stash gate

# Pair each cut instance with its twin, of the same module and parameters, whose source the
# split did not change
if {$cut} {
  set changed [expr {[info exists ::env(SPLIT_CHANGED)] ? $::env(SPLIT_CHANGED) : ""}]
  set twins [dict create]
  foreach name [dict keys $gold_cells] {
    set target $name
    if {![dict exists $gate_cells $name]} {
      foreach move $moves {
        lassign $move from to
        if {$from eq ""} {
          set candidate "$to$name"
        } elseif {[string equal -length [string length $from] $from "$name."]} {
          set candidate [string trimright "$to[string range "$name." [string length $from] end]" .]
        } else {
          continue
        }
        if {[dict exists $gate_cells $candidate]} {
          set target $candidate
          break
        }
      }
    }
    if {![dict exists $gate_cells $target]} {
      error "gold instance $name has no twin in the gate"
    }
    set type [dict get $gold_cells $name]
    if {[dict get $gate_cells $target] ne $type} {
      error "gold instance $name is a [dict get $gold_cells $name] and its twin $target a\
        [dict get $gate_cells $target]"
    }
    if {[lsearch -exact $changed [base_module $type]] >= 0} {
      error "instance $name is a [base_module $type], which the split changed"
    }
    dict set twins $target $name
  }
  foreach name [dict keys $gate_cells] {
    if {![dict exists $twins $name]} {
      error "gate instance $name has no twin in the gold"
    }
  }
  puts "split_equiv: [dict size $twins] instances cut out on each side"
}
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate

# Read the wire or port names of one side
proc wire_names {side {kind w}} {
  yosys tee -q -o $side.names select -list $side/$kind:*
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

# Give the moved gold wires their place under the new instances. A port of the gold that the
# gate lacks moves to a port of the gate, even where the gate has a wire of its name.
set gold_names [wire_names gold]
set gate_names [wire_names gate]
set gold_ports [wire_names gold x]
set gate_ports [wire_names gate x]
set taken [dict create]
yosys cd gold
foreach move $moves {
  lassign $move from to
  set count 0
  foreach name [dict keys $gold_names] {
    set port [dict exists $gold_ports $name]
    if {[dict exists $taken $name] || ($port && [dict exists $gate_ports $name]) ||
        (!$port && [dict exists $gate_names $name])} {
      continue
    }
    if {$from eq ""} {
      set target "$to$name"
    } elseif {[string equal -length [string length $from] $from $name]} {
      set target "$to[string range $name [string length $from] end]"
    } else {
      continue
    }
    if {[dict exists [expr {$port ? $gate_ports : $gate_names}] $target] &&
        ![dict exists $gold_names $target]} {
      yosys rename "\\$name" "\\$target"
      dict set taken $name 1
      incr count
    }
  }
  set origin [expr {$from eq "" ? "the top" : $from}]
  puts "split_equiv: $count gold wires moved from $origin to $to"
  if {$count == 0} {
    error "no gold wire lies under $to in the gate"
  }
}
yosys cd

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

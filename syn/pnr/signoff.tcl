# Sign-off figures of a routed unit

set signoff_file $::env(REPORTS_DIR)/signoff.rpt
set out [open $signoff_file w]

# Timing at each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]
    set worst ""
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      set total [expr {$total + $slack}]
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set check_paths [find_timing_paths -path_delay $delay -corner $corner]
    set least ""
    foreach path $check_paths {
      set slack [get_property $path slack]
      if {$least eq "" || $slack < $least} {
        set least $slack
      }
    }
    if {$least eq ""} {
      set least none
    }
    puts $out [format "timing corner %s %s worst_slack %s negative_paths %d tns %.2f" \
      $corner $delay $least [llength $paths] $total]
  }
}

# Paths between the core and APB clocks at each corner. Past the synchronizers' first stages,
# only the payload paths under a delay limit are timed between them.
set crossing_clocks [get_clocks -quiet {clk pclk}]
puts $out "crossing clocks [llength $crossing_clocks]"
if {[llength $crossing_clocks] == 2} {
  foreach corner $::env(CORNERS) {
    foreach {from to} {pclk clk clk pclk} {
      foreach delay {max min} {
        set paths [find_timing_paths -path_delay $delay -corner $corner \
          -from [get_clocks $from] -to [get_clocks $to] \
          -group_path_count 100000 -endpoint_path_count 1]
        set worst ""
        set endpoints [dict create]
        foreach path $paths {
          set slack [get_property $path slack]
          if {$worst eq "" || $slack < $worst} {
            set worst $slack
          }
          dict set endpoints [get_full_name [get_property $path endpoint]] 1
        }
        if {$worst eq ""} {
          set worst none
        }
        puts $out [format "crossing corner %s from %s to %s %s worst_slack %s endpoints %d" \
          $corner $from $to $delay $worst [dict size $endpoints]]
      }
    }
  }
}

# Ports without both delays, unclocked registers, untimed endpoints and loops
set setup_file $::env(REPORTS_DIR)/check_setup.rpt
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  -loops > $setup_file
set setup_in [open $setup_file r]
set gaps 0
foreach line [split [read $setup_in] "\n"] {
  if {[string match "Warning*" $line]} {
    incr gaps
  }
}
close $setup_in
puts $out "constraints gaps $gaps"

# Signal nets with two or more pins and no routed wire
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  set type [$net getSigType]
  if {$type eq "POWER" || $type eq "GROUND"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts $out "route signal_nets $signal_nets unrouted $unrouted"

# Cells and macros
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {![$master isFiller] && ![$master isEndCap]} {
    incr cells
  }
}
puts $out "design cells $cells macros $macros"
close $out
puts "Sign-off figures written to $signoff_file"

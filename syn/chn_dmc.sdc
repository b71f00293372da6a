# Chinon-DMC timing constraints (ASAP7, times in ps)

# The same file constrains the top level and each unit that is laid out alone. Ports are
# sorted by name: the APB ports belong to pclk, resets are asynchronous, everything else
# belongs to clk.

# Clock periods and external delays
set core_period 2500
set apb_period 5000
set core_io_max 1000
set apb_io_max 2000
set io_min 50

# Jitter and margin on setup. A hold check compares one edge with itself, so it sees no
# cycle jitter and keeps only a skew margin.
set setup_uncertainty 100
set hold_uncertainty 30

# Port names by domain
set clock_names {clk pclk}
set reset_names {rst_n presetn apb_rst_n core_rst_n}
set apb_input_names {psel penable pwrite paddr pwdata pstrb pprot}
set apb_output_names {pready prdata pslverr}

# Clocks
set clocks {}
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period $core_period [get_ports clk]
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]
  lappend clocks clk
}
if {[llength [get_ports -quiet pclk]] > 0} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks pclk]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks pclk]
  lappend clocks pclk
}

# The APB clock is asynchronous to the core clock; crossings go through synchronizer wrappers
if {[llength $clocks] == 2} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# Sort the data ports by clock
set core_inputs {}
set apb_inputs {}
set reset_inputs {}
foreach port [get_ports -quiet *] {
  set name [get_property $port name]
  regsub {\[[0-9]+\]$} $name {} base
  if {[lsearch -exact $clock_names $base] >= 0} {
    continue
  }
  if {[get_property $port direction] ne "input"} {
    continue
  }
  if {[lsearch -exact $reset_names $base] >= 0} {
    lappend reset_inputs $name
  } elseif {[lsearch -exact $apb_input_names $base] >= 0} {
    lappend apb_inputs $name
  } else {
    lappend core_inputs $name
  }
}
set core_outputs {}
set apb_outputs {}
foreach port [all_outputs] {
  set name [get_property $port name]
  regsub {\[[0-9]+\]$} $name {} base
  if {[lsearch -exact $apb_output_names $base] >= 0} {
    lappend apb_outputs $name
  } else {
    lappend core_outputs $name
  }
}

# Core-clock inputs and outputs: the external logic takes 40% of a cycle at the slow corner
if {[llength $core_inputs] > 0} {
  set_input_delay -clock clk -max $core_io_max [get_ports $core_inputs]
  set_input_delay -clock clk -min $io_min [get_ports $core_inputs]
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk -max $core_io_max [get_ports $core_outputs]
  set_output_delay -clock clk -min $io_min [get_ports $core_outputs]
}

# APB inputs and outputs
if {[llength $apb_inputs] > 0} {
  set_input_delay -clock pclk -max $apb_io_max [get_ports $apb_inputs]
  set_input_delay -clock pclk -min $io_min [get_ports $apb_inputs]
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -clock pclk -max $apb_io_max [get_ports $apb_outputs]
  set_output_delay -clock pclk -min $io_min [get_ports $apb_outputs]
}

# Resets are asynchronous and released through reset synchronizers
if {[llength $reset_inputs] > 0} {
  set_input_delay -clock clk -max $core_io_max [get_ports $reset_inputs]
  set_input_delay -clock clk -min $io_min [get_ports $reset_inputs]
  set_false_path -from [get_ports $reset_inputs]
}

set_load 2 [all_outputs]

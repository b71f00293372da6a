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

# APB crossing. The two clocks are asynchronous, and only the request, acknowledge and alive
# flags pass synchronizers. The first stage of each is the only path between the clocks left
# untimed. The request payload and the response stay steady from their flag's launch until the
# receiving side takes them, at least two of its edges after the flag's first stage. Each payload
# path is therefore bounded to one period of the receiving clock on its data path alone, without
# clock latency because the two trees have no fixed phase, and keeps a hold check by a minimum
# delay of zero on the same path.
if {[llength $clocks] == 2} {
  set request_sync [get_cells -quiet *u_req_sync.meta_q*]
  if {[llength $request_sync] != 1} {
    error "APB crossing: [llength $request_sync] request synchronizers found, one expected"
  }
  regsub {u_req_sync\.meta_q.*$} [get_full_name [lindex $request_sync 0]] {} bridge

  # Registers of each crossing, by the bridge's names
  set crossing_groups {
    core_first_stages {u_req_sync.meta_q* u_echo_sync.meta_q*}
    apb_first_stages {u_ack_sync.meta_q* u_alive_sync.meta_q*}
    request_launch {pay_addr_q* pay_wdata_q* pay_write_q*}
    request_capture {reg_addr_q* reg_wdata_q* reg_write_q*}
    response_launch {core_rdata_q* core_err_q*}
    response_capture {prdata_q* pslverr_q*}
  }

  # Stop where a name finds no register, rather than leave the crossing unconstrained
  foreach {group patterns} $crossing_groups {
    set cells {}
    foreach pattern $patterns {
      set found [get_cells -quiet $bridge$pattern]
      if {[llength $found] == 0} {
        error "APB crossing: no register matches $bridge$pattern"
      }
      lappend cells {*}$found
    }
    set crossing($group) $cells
  }

  # Synchronizer first stages
  set_false_path -from [get_clocks pclk] -to $crossing(core_first_stages)
  set_false_path -from [get_clocks clk] -to $crossing(apb_first_stages)

  # Request payload into the core clock, response into the APB clock
  set_max_delay -ignore_clock_latency -from $crossing(request_launch) \
    -to $crossing(request_capture) $core_period
  set_min_delay -ignore_clock_latency -from $crossing(request_launch) \
    -to $crossing(request_capture) 0
  set_max_delay -ignore_clock_latency -from $crossing(response_launch) \
    -to $crossing(response_capture) $apb_period
  set_min_delay -ignore_clock_latency -from $crossing(response_launch) \
    -to $crossing(response_capture) 0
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

# Synthesis of one build with the layout estimate report
# Inputs come from the environment: SYN_TOP, SYN_LIBS, SYN_FILES, SYN_PARAMS, SYN_OUT, SYN_THREADS

set_thread_count $::env(SYN_THREADS)
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
set_dont_use SDF*

set read_args [list -top $::env(SYN_TOP) -include rtl/include -define CHN_ASAP7_CELLS]
foreach param $::env(SYN_PARAMS) {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$::env(SYN_FILES)
set_design_rules -same_polarity
read_sdc syn/chn_dmc.sdc

# Aim at 96% of the period, so that 100 ps stay for layout. Otherwise the spare time is traded
# for smaller cells and slower operators, and the estimate's slack stays at a few ps.
set_layout_estimate -figures {aim 0.96}
synthesize
write_verilog $::env(SYN_OUT)/$::env(SYN_TOP).v

# Report the paths between the core and APB clocks
set crossing_clocks [get_clocks -quiet {clk pclk}]
puts "Crossing paths"
puts "Clocks [llength $crossing_clocks]"
if {[llength $crossing_clocks] == 2} {
  foreach {from to} {pclk clk clk pclk} {
    puts "From $from to $to"
    report_checks -from [get_clocks $from] -to [get_clocks $to] -path_count 1000000 -format end
  }
}
puts "End of crossing paths"

report_estimate -path_count 4
puts "Endpoints by slack"
report_checks -path_count 1000000 -format end

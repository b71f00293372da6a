# Chinon-DMC timing constraints (ASAP7, times in ps)

# Clocks
create_clock -name clk -period 2500 [get_ports clk]
create_clock -name pclk -period 5000 [get_ports pclk]

# The APB clock is asynchronous to the core clock; crossings go through synchronizer wrappers
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

set_clock_uncertainty 100 [get_clocks clk]
set_clock_uncertainty 100 [get_clocks pclk]

# Core-clock inputs and outputs: half a cycle of the external logic at the slow corner
set core_inputs [remove_from_collection [all_inputs] [get_ports {clk pclk rst_n presetn psel penable pwrite paddr* pwdata* pstrb* pprot*}]]
set_input_delay -clock clk -max 1000 $core_inputs
set_input_delay -clock clk -min 50 $core_inputs
set core_outputs [remove_from_collection [all_outputs] [get_ports {pready prdata* pslverr}]]
set_output_delay -clock clk -max 1000 $core_outputs
set_output_delay -clock clk -min 50 $core_outputs

# APB inputs and outputs
set apb_inputs [get_ports {psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set_input_delay -clock pclk -max 2000 $apb_inputs
set_input_delay -clock pclk -min 50 $apb_inputs
set_output_delay -clock pclk -max 2000 [get_ports {pready prdata* pslverr}]
set_output_delay -clock pclk -min 50 [get_ports {pready prdata* pslverr}]

# Resets are asynchronous and released through reset synchronizers
set_false_path -from [get_ports {rst_n presetn}]

set_load 2 [all_outputs]

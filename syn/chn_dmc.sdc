# Chinon-DMC timing constraints (ASAP7, times in ps)

# Clocks
create_clock -name clk -period 2500 [get_ports clk]
create_clock -name pclk -period 5000 [get_ports pclk]

# The APB clock is asynchronous to the core clock; crossings go through synchronizer wrappers
set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]

set_clock_uncertainty 100 [get_clocks clk]
set_clock_uncertainty 100 [get_clocks pclk]

# Core-clock inputs and outputs: half a cycle of the external logic at the slow corner
set core_inputs [get_ports {s_axi_awid* s_axi_awaddr* s_axi_awlen* s_axi_awsize* s_axi_awburst* s_axi_awlock* s_axi_awcache* s_axi_awprot* s_axi_awqos* s_axi_awvalid* s_axi_wdata* s_axi_wstrb* s_axi_wlast* s_axi_wvalid* s_axi_bready* s_axi_arid* s_axi_araddr* s_axi_arlen* s_axi_arsize* s_axi_arburst* s_axi_arlock* s_axi_arcache* s_axi_arprot* s_axi_arqos* s_axi_arvalid* s_axi_rready* dfi_rddata\[* dfi_rddata_valid* dfi_init_complete* dfi_lp_ack* dfi_phyupd_req* dfi_ctrlupd_ack* dfi_retrain_ack*}]
set_input_delay -clock clk -max 1000 $core_inputs
set_input_delay -clock clk -min 50 $core_inputs
set core_outputs [get_ports {s_axi_awready* s_axi_wready* s_axi_bid* s_axi_bresp* s_axi_bvalid* s_axi_arready* s_axi_rid* s_axi_rdata* s_axi_rresp* s_axi_rlast* s_axi_rvalid* irq dfi_reset_n* dfi_cmd* dfi_bg* dfi_ba* dfi_row* dfi_col* dfi_bl16* dfi_half* dfi_ap* dfi_ma* dfi_op* dfi_wrdata* dfi_rddata_en* dfi_init_start* dfi_frequency* dfi_lp_req* dfi_lp_wakeup* dfi_phyupd_ack* dfi_ctrlupd_req* dfi_retrain_req* dfi_wck_en*}]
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

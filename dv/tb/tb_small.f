--timescale 1ps/1ps
+incdir+dv/tb
-f rtl/chn_dmc.f
-GSMALL=1
-f dv/models/macros.f
dv/models/chn_dv_pkg.sv
dv/models/chn_lpddr5_model.sv
dv/models/chn_phy_model.sv
dv/tb/chn_mem_model.sv
dv/tb/chn_axi_bfm.sv
dv/tb/chn_apb_bfm.sv
dv/tb/tb_top.sv
-f dv/tb/checkers.f
dv/checkers/chn_plan_cov.sv

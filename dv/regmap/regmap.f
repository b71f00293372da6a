--timescale 1ns/1ps
+incdir+rtl/include
rtl/chn_reset_sync.v
rtl/chn_sync.v
rtl/chn_apb_bridge.v
rtl/chn_regfile_prof.v
rtl/chn_regfile_cnt.v
rtl/chn_regfile_cfg.v
rtl/chn_regfile.v
dv/checkers/chn_apb_chk.sv
dv/regmap/tb_regmap.sv

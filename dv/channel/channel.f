--timescale 1ps/1ps
-f rtl/chn_dmc.f
-f dv/models/macros.f
dv/models/chn_dv_pkg.sv
dv/models/chn_lpddr5_model.sv
dv/models/chn_phy_model.sv
dv/channel/tb_channel.sv
dv/checkers/chn_refresh_chk.sv
dv/checkers/chn_refresh_freeze_chk.sv

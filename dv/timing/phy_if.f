+incdir+rtl/include
-f dv/models/macros.f
rtl/chn_ram_1r1w.v
rtl/chn_rrb.v
rtl/chn_phy_wr.v
rtl/chn_phy_rd.v
rtl/chn_phy_upd.v
rtl/chn_phy_if.v
dv/checkers/chn_phy_if_chk.sv
dv/timing/tb_phy_if.sv

+incdir+rtl/include
rtl/chn_ram_1r1w.v
rtl/chn_port_skid.v
rtl/chn_port_fifo.v
rtl/chn_addr_map.v
rtl/chn_port_dec.v
rtl/chn_port_rd.v
rtl/chn_rob.v
rtl/chn_port_wr.v
rtl/chn_port.v
rtl/chn_return_xbar.v
-f dv/models/macros.f
dv/checkers/chn_port_chk.sv
dv/checkers/chn_port_skid_chk.sv
dv/port/tb_chn_port.sv

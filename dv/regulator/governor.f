--timescale 1ns/1ps
+incdir+rtl/include
rtl/chn_governor.v
dv/regulator/tb_governor.sv

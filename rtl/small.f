-f rtl/chn_dmc.f
-GNUM_CH=1
-GNUM_PORTS=3
-GRQ_DEPTH=32
-GWQ_DEPTH=16
-GCAP_RESET=32

-f rtl/chn_dmc.f
-GNUM_CH=2
-GNUM_PORTS=6
-GRQ_DEPTH=64
-GWQ_DEPTH=32
-GCAP_RESET=16

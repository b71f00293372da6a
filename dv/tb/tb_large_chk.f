-f dv/tb/tb_large.f
-f dv/tb/checkers.f

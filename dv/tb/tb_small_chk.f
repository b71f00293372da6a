-f dv/tb/tb_small.f
-f dv/tb/checkers.f

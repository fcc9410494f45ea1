-f rtl/jsl_top.f
-f dv/bind/binds.f
dv/tb/jsl_tb_sizes_pkg.sv
-f dv/tb/tb_bench.f

+define+JSL_TB_NETLIST
rtl/common/jsl_pkg.sv
dv/tb/jsl_tb_sizes_reduced.sv
-f dv/tb/tb_bench.f

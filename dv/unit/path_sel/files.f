rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_lookup_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_fifo.sv
rtl/path_sel/jsl_path_sel_probe.sv
rtl/path_sel/jsl_path_sel_rate.sv
rtl/path_sel/jsl_path_sel.sv
rtl/path_sel/jsl_path_sel_chk.sv
dv/bind/jsl_path_sel_bind.sv
dv/unit/path_sel/tb_path_sel.sv

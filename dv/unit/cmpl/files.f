rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_axi_wr_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
rtl/common/jsl_fifo_chk.sv
rtl/cmpl/jsl_cmpl_pkg.sv
rtl/cmpl/jsl_cmpl_pool.sv
rtl/cmpl/jsl_cmpl_cnt.sv
rtl/cmpl/jsl_cmpl_open.sv
rtl/cmpl/jsl_cmpl_win.sv
rtl/cmpl/jsl_cmpl_ret.sv
rtl/cmpl/jsl_cmpl.sv
rtl/cmpl/jsl_cmpl_chk.sv
dv/bind/jsl_cmpl_bind.sv
dv/unit/cmpl/tb_cmpl.sv

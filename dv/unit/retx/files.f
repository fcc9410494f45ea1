rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_fifo.sv
rtl/retx/jsl_retx_pkg.sv
rtl/retx/jsl_retx_timer.sv
rtl/retx/jsl_retx_pool.sv
rtl/retx/jsl_retx_rtq.sv
rtl/retx/jsl_retx_reach.sv
rtl/retx/jsl_retx_ackq.sv
rtl/retx/jsl_retx_win_stage1.sv
rtl/retx/jsl_retx_win_stage2.sv
rtl/retx/jsl_retx_win.sv
rtl/retx/jsl_retx_sentq.sv
rtl/retx/jsl_retx.sv
rtl/retx/jsl_retx_chk.sv
dv/bind/jsl_retx_bind.sv
dv/unit/retx/tb_retx.sv

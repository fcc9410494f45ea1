rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
rtl/common/jsl_fifo_chk.sv
rtl/ack_gen/jsl_ack_gen.sv
rtl/ack_gen/jsl_ack_gen_chk.sv
dv/bind/jsl_ack_gen_bind.sv
dv/unit/ack_gen/tb_ack_gen.sv

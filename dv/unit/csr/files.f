rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_ram_1rw.sv
rtl/csr/jsl_csr_err.sv
rtl/csr/jsl_csr_cmd.sv
rtl/csr/jsl_csr_db.sv
rtl/csr/jsl_csr_cnt.sv
rtl/csr/jsl_csr.sv
rtl/csr/jsl_csr_chk.sv
dv/bind/jsl_csr_bind.sv
dv/unit/csr/tb_csr.sv

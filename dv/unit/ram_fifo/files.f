rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
rtl/common/jsl_ram_fifo_chk.sv
dv/bind/jsl_ram_fifo_bind.sv
dv/unit/ram_fifo/tb_ram_fifo_run.sv
dv/unit/ram_fifo/tb_ram_fifo.sv

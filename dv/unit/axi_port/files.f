rtl/common/jsl_pkg.sv
rtl/common/jsl_axi_wr_if.sv
rtl/common/jsl_axi_rd_if.sv
rtl/common/jsl_axi_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_reg_slice.sv
rtl/axi_port/jsl_axi_idpool.sv
rtl/axi_port/jsl_axi_port.sv
rtl/axi_port/jsl_axi_port_chk.sv
dv/bind/jsl_axi_port_bind.sv
dv/unit/axi_port/tb_axi_port.sv

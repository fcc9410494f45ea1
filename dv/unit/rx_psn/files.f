rtl/common/jsl_pkg.sv
rtl/common/jsl_ram_1r1w.sv
rtl/rx_psn/jsl_rx_psn_free.sv
rtl/rx_psn/jsl_rx_psn.sv
rtl/rx_psn/jsl_rx_psn_chk.sv
dv/bind/jsl_rx_psn_bind.sv
dv/unit/rx_psn/tb_rx_psn_run.sv
dv/unit/rx_psn/tb_rx_psn.sv

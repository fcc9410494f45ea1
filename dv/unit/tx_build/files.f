rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_lookup_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_axis_if.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
rtl/common/jsl_fifo_chk.sv
rtl/common/jsl_crc32c.sv
rtl/tx_build/jsl_tx_build_pkg.sv
rtl/tx_build/jsl_tx_build_hdr.sv
rtl/tx_build/jsl_tx_build_beatq.sv
rtl/tx_build/jsl_tx_build_asm.sv
rtl/tx_build/jsl_tx_build.sv
rtl/tx_build/jsl_tx_build_chk.sv
dv/bind/jsl_tx_build_bind.sv
rtl/rx_parse/jsl_rx_parse_pkg.sv
rtl/rx_parse/jsl_rx_parse_hdr.sv
rtl/rx_parse/jsl_rx_parse.sv
rtl/rx_parse/jsl_rx_parse_chk.sv
dv/bind/jsl_rx_parse_bind.sv
dv/unit/tx_build/tb_tx_build.sv

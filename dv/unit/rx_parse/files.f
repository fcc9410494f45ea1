rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_lookup_if.sv
rtl/common/jsl_axis_if.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_fifo.sv
rtl/common/jsl_ram_fifo.sv
rtl/common/jsl_fifo_chk.sv
rtl/common/jsl_crc32c.sv
rtl/rx_parse/jsl_rx_parse_pkg.sv
rtl/rx_parse/jsl_rx_parse_hdr.sv
rtl/rx_parse/jsl_rx_parse.sv
rtl/rx_parse/jsl_rx_parse_chk.sv
dv/bind/jsl_rx_parse_bind.sv
dv/unit/rx_parse/tb_rx_parse.sv

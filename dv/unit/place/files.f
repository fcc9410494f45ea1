rtl/common/jsl_pkg.sv
rtl/common/jsl_stream_if.sv
rtl/common/jsl_event_if.sv
rtl/common/jsl_bcast_if.sv
rtl/common/jsl_lookup_if.sv
rtl/common/jsl_cmd_if.sv
rtl/common/jsl_axi_wr_if.sv
rtl/common/jsl_ram_1rw.sv
rtl/common/jsl_ram_1r1w.sv
rtl/common/jsl_fifo.sv
rtl/place/jsl_place_pkg.sv
rtl/place/jsl_place_prot.sv
rtl/place/jsl_place_lane.sv
rtl/place/jsl_place.sv
rtl/place/jsl_place_chk.sv
dv/bind/jsl_place_bind.sv
dv/unit/place/tb_place.sv

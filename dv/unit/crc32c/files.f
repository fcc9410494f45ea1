rtl/common/jsl_crc32c.sv
dv/unit/crc32c/tb_crc32c.sv

dv/tb/jsl_tb_mac_if.sv
dv/tb/jsl_tb_axi_if.sv
dv/tb/jsl_tb_apb_if.sv
dv/tb/jsl_tb_pkg.sv
dv/tb/jsl_tb_hostile.sv
dv/tb/jsl_tb_xcheck.sv
dv/tb/jsl_tb_err_order.sv
dv/tb/jsl_tb_probe_count.sv
dv/tests/jsl_tests_pkg.sv
dv/tests/jsl_tests_fail_pkg.sv
dv/tests/jsl_tests_loss_pkg.sv
dv/tests/jsl_tests_path_pkg.sv
dv/tests/jsl_tests_review_pkg.sv
dv/tests/jsl_tests_load_pkg.sv
dv/tests/jsl_tests_cause_pkg.sv
dv/tests/jsl_tests_cmd_pkg.sv
dv/tests/jsl_tests_port_pkg.sv
dv/tests/jsl_tests_mix_pkg.sv
dv/tests/jsl_tests_forge_pkg.sv
dv/tb/tb_top.sv

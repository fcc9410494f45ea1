# Bounded check of the context pipeline against a serial copy of itself, three operations
# in 30 cycles from reset, and reachability of the last comparison.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30
multiclock off
# Yosys replays the cover witness into the trace, because the solver took longer to
# dump the trace signal by signal than to reach the cover.
vcd_sim on

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang --top jsl_qp_ctx_serial_formal jsl_pkg.sv jsl_stream_if.sv jsl_event_if.sv jsl_bcast_if.sv jsl_lookup_if.sv jsl_cmd_if.sv jsl_ram_1r1w.sv jsl_ram_1rw.sv jsl_qp_ctx_pkg.sv jsl_rx_psn_free.sv jsl_rx_psn.sv jsl_qp_ctx_arb.sv jsl_qp_ctx_cfg.sv jsl_qp_ctx_mod.sv jsl_qp_ctx_flags.sv jsl_qp_ctx_commit.sv jsl_qp_ctx.sv jsl_qp_ctx_serial_formal.sv
prep -top jsl_qp_ctx_serial_formal
memory_map
opt -fast
setundef -zero -init
opt -fast

[files]
../../rtl/common/jsl_pkg.sv
../../rtl/common/jsl_stream_if.sv
../../rtl/common/jsl_event_if.sv
../../rtl/common/jsl_bcast_if.sv
../../rtl/common/jsl_lookup_if.sv
../../rtl/common/jsl_cmd_if.sv
../../rtl/common/jsl_ram_1r1w.sv
../../rtl/common/jsl_ram_1rw.sv
../../rtl/qp_ctx/jsl_qp_ctx_pkg.sv
../../rtl/rx_psn/jsl_rx_psn_free.sv
../../rtl/rx_psn/jsl_rx_psn.sv
../../rtl/qp_ctx/jsl_qp_ctx_arb.sv
../../rtl/qp_ctx/jsl_qp_ctx_cfg.sv
../../rtl/qp_ctx/jsl_qp_ctx_mod.sv
../../rtl/qp_ctx/jsl_qp_ctx_flags.sv
../../rtl/qp_ctx/jsl_qp_ctx_commit.sv
../../rtl/qp_ctx/jsl_qp_ctx.sv
jsl_qp_ctx_serial_formal.sv

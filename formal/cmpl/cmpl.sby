# Bounded check of the completion tracker's posting order, and reachability of a second
# posting. Deeper steps take the solver minutes each.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 38
cover: mode cover
cover: depth 38
multiclock off
# Yosys replays the cover witness into the trace, which is faster than the solver
# writing it signal by signal.
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top jsl_cmpl_formal jsl_pkg.sv jsl_stream_if.sv jsl_event_if.sv jsl_bcast_if.sv jsl_cmd_if.sv jsl_axi_wr_if.sv jsl_ram_1r1w.sv jsl_ram_1rw.sv jsl_fifo.sv jsl_ram_fifo.sv jsl_cmpl_pkg.sv jsl_cmpl_pool.sv jsl_cmpl_cnt.sv jsl_cmpl_open.sv jsl_cmpl_win.sv jsl_cmpl_ret.sv jsl_cmpl.sv jsl_cmpl_formal.sv
flatten
prep -top jsl_cmpl_formal
memory_map
opt -fast

[files]
../../rtl/common/jsl_pkg.sv
../../rtl/common/jsl_stream_if.sv
../../rtl/common/jsl_event_if.sv
../../rtl/common/jsl_bcast_if.sv
../../rtl/common/jsl_cmd_if.sv
../../rtl/common/jsl_axi_wr_if.sv
../../rtl/common/jsl_ram_1r1w.sv
../../rtl/common/jsl_ram_1rw.sv
../../rtl/common/jsl_fifo.sv
../../rtl/common/jsl_ram_fifo.sv
../../rtl/cmpl/jsl_cmpl_pkg.sv
../../rtl/cmpl/jsl_cmpl_pool.sv
../../rtl/cmpl/jsl_cmpl_cnt.sv
../../rtl/cmpl/jsl_cmpl_open.sv
../../rtl/cmpl/jsl_cmpl_win.sv
../../rtl/cmpl/jsl_cmpl_ret.sv
../../rtl/cmpl/jsl_cmpl.sv
jsl_cmpl_formal.sv

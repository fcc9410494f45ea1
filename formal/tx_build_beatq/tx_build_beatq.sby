# Unbounded check by induction that the frame assembly never offers a beat to a full beat queue
# of the full depth, and reachability of a full queue at a depth of eight.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 20
multiclock off
# Yosys replays the cover witness into the trace, which is faster than the solver
# writing it signal by signal.
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --top jsl_tx_build_beatq_formal jsl_pkg.sv jsl_lookup_if.sv jsl_event_if.sv jsl_axis_if.sv jsl_ram_1r1w.sv jsl_fifo.sv jsl_crc32c.sv jsl_tx_build_pkg.sv jsl_tx_build_beatq.sv jsl_tx_build_asm.sv jsl_tx_build_beatq_formal.sv
cover: read_slang -G DEPTH=8 --top jsl_tx_build_beatq_formal jsl_pkg.sv jsl_lookup_if.sv jsl_event_if.sv jsl_axis_if.sv jsl_ram_1r1w.sv jsl_fifo.sv jsl_crc32c.sv jsl_tx_build_pkg.sv jsl_tx_build_beatq.sv jsl_tx_build_asm.sv jsl_tx_build_beatq_formal.sv
flatten
prep -top jsl_tx_build_beatq_formal

[files]
../../rtl/common/jsl_pkg.sv
../../rtl/common/jsl_lookup_if.sv
../../rtl/common/jsl_event_if.sv
../../rtl/common/jsl_axis_if.sv
../../rtl/common/jsl_ram_1r1w.sv
../../rtl/common/jsl_fifo.sv
../../rtl/common/jsl_crc32c.sv
../../rtl/tx_build/jsl_tx_build_pkg.sv
../../rtl/tx_build/jsl_tx_build_beatq.sv
../../rtl/tx_build/jsl_tx_build_asm.sv
jsl_tx_build_beatq_formal.sv

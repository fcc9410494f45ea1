# Bounded check of the PSN tracker, 28 cycles from reset, and reachability of a rejected repeat
# and of a jump of the cumulative point.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 24
multiclock off
# Yosys replays the cover witness into the trace, which is faster than the solver
# writing it signal by signal.
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top jsl_rx_psn_formal jsl_pkg.sv jsl_ram_1r1w.sv jsl_rx_psn_free.sv jsl_rx_psn.sv jsl_rx_psn_formal.sv
prep -top jsl_rx_psn_formal

[files]
../../rtl/common/jsl_pkg.sv
../../rtl/common/jsl_ram_1r1w.sv
../../rtl/rx_psn/jsl_rx_psn_free.sv
../../rtl/rx_psn/jsl_rx_psn.sv
jsl_rx_psn_formal.sv

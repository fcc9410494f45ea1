# Bounded checks of the retransmission tracker. The queue task checks that a resend request reaches
# the retransmit port within the bound, and the expiry task that an expiry queues every PSN it
# must resend, from any window record. The cover tasks reach the bound with no request ahead, a
# resend delayed by a request ahead, and expiries that resend refused and SACK-split PSNs.
[tasks]
queue queue_files
cover queue_files
expiry expiry_files
expiry_cover expiry_files

[options]
queue: mode bmc
queue: depth 12
expiry: mode bmc
expiry: depth 5
cover: mode cover
cover: depth 12
expiry_cover: mode cover
expiry_cover: depth 5
multiclock off
# Yosys replays the cover witness into the trace, which is faster than the solver
# writing it signal by signal.
vcd_sim on

[engines]
queue: abc bmc3
cover: smtbmc bitwuzla
expiry_files: smtbmc bitwuzla

[script]
queue_files: read_slang --top jsl_retx_formal jsl_pkg.sv jsl_fifo.sv jsl_retx_pkg.sv jsl_retx_rtq.sv jsl_retx_formal.sv
queue_files: prep -top jsl_retx_formal
expiry_files: read_slang --top jsl_retx_expiry_formal jsl_pkg.sv jsl_ram_1r1w.sv jsl_fifo.sv jsl_retx_pkg.sv jsl_retx_pool.sv jsl_retx_win_stage1.sv jsl_retx_win_stage2.sv jsl_retx_win.sv jsl_retx_expiry_formal.sv
expiry_files: prep -top jsl_retx_expiry_formal

[files]
../../rtl/common/jsl_pkg.sv
../../rtl/common/jsl_ram_1r1w.sv
../../rtl/common/jsl_fifo.sv
../../rtl/retx/jsl_retx_pkg.sv
../../rtl/retx/jsl_retx_pool.sv
../../rtl/retx/jsl_retx_rtq.sv
../../rtl/retx/jsl_retx_win_stage1.sv
../../rtl/retx/jsl_retx_win_stage2.sv
../../rtl/retx/jsl_retx_win.sv
jsl_retx_formal.sv
jsl_retx_expiry_formal.sv

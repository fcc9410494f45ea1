# Settings for synthesis and for timing before placement, read after jsl_top.sdc.

# Synthesis builds buffer trees only under a fan-out limit. Without one, nets of several
# thousand readers (RAM addresses, wide enables) stay on one gate, and the netlist cannot be
# timed before the router repairs it.
set_max_fanout 32 [current_design]

# The reset reaches every register as data through its own gates, and its tree of buffers is
# built only in placement. Until then its one net drives every register, so its paths are not
# timed here; the router's timing covers them.
set_false_path -from [get_ports rst_n]

# Bounded check of the protection pipeline, 12 cycles from reset, and reachability of an
# accepted request of each kind.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12
multiclock off
# Yosys replays the cover witness into the trace, which is faster than the solver
# writing it signal by signal.
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top jsl_place_prot_formal jsl_pkg.sv jsl_lookup_if.sv jsl_event_if.sv jsl_ram_1r1w.sv jsl_ram_1rw.sv jsl_place_prot.sv jsl_place_prot_formal.sv
prep -top jsl_place_prot_formal

[files]
../../rtl/common/jsl_pkg.sv
../../rtl/common/jsl_lookup_if.sv
../../rtl/common/jsl_event_if.sv
../../rtl/common/jsl_ram_1r1w.sv
../../rtl/common/jsl_ram_1rw.sv
../../rtl/place/jsl_place_prot.sv
jsl_place_prot_formal.sv

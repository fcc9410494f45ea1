# Unbounded check of the context pipeline arbiter by property-directed reachability, with
# three sources and with the design's five, and reachability of a descriptor granted after
# waiting, a free operation that follows its own QP, a descriptor losing to an internal
# operation and a descriptor that lost twice.
[tasks]
prove
prove_five
cover

[options]
prove: mode prove
prove_five: mode prove
cover: mode cover
cover: depth 8
multiclock off

[engines]
prove: abc pdr
prove_five: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang --top jsl_qp_ctx_arb_formal jsl_qp_ctx_arb.sv jsl_qp_ctx_arb_formal.sv
prove_five: read_slang --top jsl_qp_ctx_arb_formal -G SOURCES=5 jsl_qp_ctx_arb.sv jsl_qp_ctx_arb_formal.sv
cover: read_slang --top jsl_qp_ctx_arb_formal jsl_qp_ctx_arb.sv jsl_qp_ctx_arb_formal.sv
prep -top jsl_qp_ctx_arb_formal

[files]
../../rtl/qp_ctx/jsl_qp_ctx_arb.sv
jsl_qp_ctx_arb_formal.sv

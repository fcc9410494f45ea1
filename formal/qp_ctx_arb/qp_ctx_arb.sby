# Unbounded check of the context pipeline arbiter by induction, and reachability of a
# descriptor granted after waiting, a free operation that follows its own QP and a
# descriptor losing to an internal operation.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 8
multiclock off

[engines]
smtbmc bitwuzla

[script]
read_slang --top jsl_qp_ctx_arb_formal jsl_qp_ctx_arb.sv jsl_qp_ctx_arb_formal.sv
prep -top jsl_qp_ctx_arb_formal

[files]
../../rtl/qp_ctx/jsl_qp_ctx_arb.sv
jsl_qp_ctx_arb_formal.sv

# Commands of the team's simulator and synthesis tools, included by the Makefile.

SIM2_NAME := poppy
SIM2_RUN  := poppy sim -f {filelist} --top {top} --seed {seed} --cache {cache} {init} {plusargs}
SIM2_INIT := --two-state=random:{seed} --two-state-module {module}
SIM2_ELAB := poppy sim -f {filelist} --top {top} --lint-only

ELAB_TOP  ?= jsl_top
ELAB_RUN   = tools/elab.sh $(ELAB_TOP) rtl/jsl_top.f

SYNTH_RUN  = tools/synth.sh $(OUT)/synth
PNR_RUN    = tools/pnr.sh $(OUT)/pnr

TOOLS_REQUIRED := poppy gatesyn

NETLIST_RUN = tools/netlist.sh $(OUT)/netlist

# Jaslo-RDMA build and test targets.

SHELL := /bin/bash
OUT   ?= build
JOBS  ?= $(shell nproc)
BUILD_JOBS ?= 4
ONLY  ?=
COVERAGE ?= 0
SECOND ?= ci

include tools/tools.mk

TOP_F  := rtl/jsl_top.f
BIND_F := dv/bind/binds.f
LINT_F := $(TOP_F) $(if $(wildcard $(BIND_F)),$(BIND_F))

.PHONY: all ci lint test test-full elab synth netlist pnr header formal model mutants coverage check-tools clean

all: ci

# The tests run once, with the Verilator builds instrumented, and the coverage report
# reads their data. The formal jobs start first and run beside every other step, because
# the protection check's bounded proof is the longest single job. The test step runs at a
# lower priority, so the proofs are not starved by the compiler processes and do not end
# last. The mutants run before the wait for formal, so they fill a core that the proofs
# leave idle. Any step that fails fails the run after the later steps have reported.
ci:
	@mkdir -p $(OUT); status=0; \
	$(MAKE) --no-print-directory formal > $(OUT)/formal.log 2>&1 & formal_pid=$$!; \
	$(MAKE) --no-print-directory lint || status=1; \
	$(MAKE) --no-print-directory elab || status=1; \
	nice -n 10 $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	wait $$formal_pid || status=1; \
	cat $(OUT)/formal.log; \
	exit $$status

check-tools:
	@for tool in verilator slang python3 $(TOOLS_REQUIRED); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# LINT
lint: check-tools header
	verilator --lint-only -Wall --top-module jsl_top $(addprefix -f ,$(LINT_F))
	# Width casts that are no-ops at the full sizes are needed at reduced sizes, so
	# the useless-cast warning is waived for parameterized code.
	slang --top jsl_top -Wextra -Wno-useless-cast -Werror $(addprefix -f ,$(LINT_F))
	@command -v verible-verilog-format >/dev/null || { echo "missing tool: verible-verilog-format"; exit 1; }
	# Every RTL and bind file keeps the formatter's default layout.
	@status=0; for file in $$(git ls-files 'rtl/*.sv' 'dv/bind/*.sv' 2>/dev/null || ls rtl/*/*.sv dv/bind/*.sv); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "not formatted: $$file"; status=1; }; \
	done; exit $$status

header:
	gcc -std=c11 -Wall -Wextra -Werror -fsyntax-only -x c sw/include/jsl_regs.h

# SELF-CHECKING TESTS
# Verilator runs every test. The other simulator runs the unit tests and the
# top-level tests marked @both in dv/tests.txt, and with SECOND=all (make
# test-full, before a release) every test. With COVERAGE=1 the Verilator builds
# also count lines, branches and cover points, and each test leaves its data in
# $(OUT)/test/coverage. The instrumented top-level builds can take most of an
# hour on a loaded two-core machine, so their time limit is raised to 90
# minutes.
test: check-tools
	python3 dv/run_tests.py --out $(OUT)/test --jobs $(JOBS) --build-jobs $(BUILD_JOBS) --only '$(ONLY)' \
	  $(if $(filter 1,$(COVERAGE)),--coverage --timeout 5400) --second $(SECOND) \
	  --sim '$(SIM2_NAME)=$(SIM2_RUN)' --init '$(SIM2_INIT)'

test-full:
	$(MAKE) --no-print-directory test SECOND=all

# SYNTHESIS READ OF THE WHOLE DESIGN
elab: check-tools
	mkdir -p $(OUT)/elab
	$(ELAB_RUN) 2>&1 | tee $(OUT)/elab/elab.log; test $${PIPESTATUS[0]} -eq 0

# SYNTHESIS AND TIMING AT FULL SIZE, outside CI
# Fails when the clock is missed before placement.
synth: check-tools
	$(SYNTH_RUN)

# SYNTHESIZED NETLIST IN SIMULATION, outside CI
# One top-level test at the testbench's reduced sizes: on the RTL, on the netlist from
# drawn start values, and on the netlist from x with every control output checked.
netlist: check-tools
	$(NETLIST_RUN)

# LAYOUT UNIT BY UNIT, outside CI
# Each unit is synthesized and taken through the stock OpenROAD flow by the router at the slow
# and fast corners, and its routed netlist is proved equal to its RTL. The sizes of each unit
# are set in syn/pnr/config.mk. Units run side by side, the largest first, as many at a time
# as the cores and memory allow. The summary fails on a unit that misses or left no figures.
# The netlist simulation of the reduced top runs after the units.
PNR_UNITS ?= tx_sched place tx_build retx rx_parse path_sel tx_sched_engine cmpl qp_ctx axi_port csr csr_cmd crc32c ack_gen csr_err rx_psn
pnr: check-tools
	@mkdir -p $(OUT)/pnr; status=0; \
	$(PNR_RUN) $(PNR_UNITS) || status=1; \
	$(MAKE) --no-print-directory netlist || status=1; \
	python3 syn/pnr_report.py --out $(OUT)/pnr $(PNR_UNITS) > $(OUT)/pnr/summary.txt || status=1; \
	cat $(OUT)/pnr/summary.txt; \
	exit $$status

# LINE, BRANCH AND COVER POINTS
# Reads the data that make test COVERAGE=1 left, so the tests run only once. It
# fails below the target, on a missed cover point, on a test without data, and on
# a line it cannot parse.
coverage:
	@for tool in verilator_coverage python3; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	python3 dv/coverage.py --data $(OUT)/test/coverage --only '$(ONLY)' --target 90

# ONE-LINE RTL FAULTS OF THE UNITS IN CI
# The mutants run in the other simulator, which compiles a unit testbench in
# seconds where a Verilator build takes minutes.
mutants:
	python3 dv/mutants/run.py --ci --out $(OUT)/mutants --jobs $(JOBS) \
	  --sim '$(SIM2_NAME)=$(SIM2_RUN)' --elab '$(SIM2_ELAB)'

# FORMAL PROOFS AT SMALL SIZES
# The jobs run side by side, and the target fails on any job that fails or stays undecided.
formal:
	@for tool in sby yosys yosys-smtbmc yosys-abc bitwuzla; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@mkdir -p $(OUT)/formal; status=0; pids=""; \
	for job in $(notdir $(wildcard formal/*)); do \
	  (cd formal/$$job && sby -f --prefix $(abspath $(OUT))/formal/$$job $$job.sby \
	    > $(abspath $(OUT))/formal/$$job.log 2>&1) & pids="$$pids $$!:$$job"; \
	done; \
	for entry in $$pids; do \
	  if wait $${entry%%:*}; then echo "PASS  formal $${entry#*:}"; \
	  else echo "FAIL  formal $${entry#*:}  log $(OUT)/formal/$${entry#*:}.log"; status=1; fi; \
	done; \
	exit $$status

# PROTOCOL MODELS, outside CI
model:
	$(MAKE) -C dv/model OUT=$(abspath $(OUT))/model

clean:
	rm -rf $(OUT)

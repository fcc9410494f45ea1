# Layout of one unit of Jaslo-RDMA on ASAP7, chosen by UNIT.

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
UNIT ?= rx_psn
PNR_OUT ?= $(REPO_ROOT)/build/pnr

# UNIT TABLE
# Each unit names its top, the RTL folders beside rtl/common and the sizes it is taken at.
# Units with interface ports are taken through a flat wrapper in syn/pnr/wrap.
UNIT_TOP_rx_psn       = jsl_rx_psn
UNIT_DIRS_rx_psn      = rx_psn
UNIT_PARAMS_rx_psn    =

UNIT_TOP_crc32c       = jsl_crc32c
UNIT_DIRS_crc32c      =
UNIT_PARAMS_crc32c    = BYTES=256

UNIT_TOP_path_sel     = jsl_path_sel_flat
UNIT_DIRS_path_sel    = path_sel
UNIT_PARAMS_path_sel ?=

# At 40 % utilization the path selector left more nets than tracks between its table macros.
ifeq ($(UNIT),path_sel)
  export CORE_UTILIZATION ?= 20
endif

UNIT_TOP_ack_gen      = jsl_ack_gen_flat
UNIT_DIRS_ack_gen     = ack_gen
UNIT_PARAMS_ack_gen   =

# The register file is taken whole at 32 QPs, where its tables are flops, and its command
# engine and one error queue are taken alone at sizes that keep the tables in macros.
UNIT_TOP_csr          = jsl_csr_flat
UNIT_DIRS_csr         = csr
UNIT_PARAMS_csr       = QPS=32

UNIT_TOP_csr_cmd      = jsl_csr_cmd_flat
UNIT_DIRS_csr_cmd     = csr
UNIT_PARAMS_csr_cmd   = QPS=1024

UNIT_TOP_csr_err      = jsl_csr_err
UNIT_DIRS_csr_err     = csr
UNIT_PARAMS_csr_err   =

UNIT_TOP_axi_port     = jsl_axi_port_flat
UNIT_DIRS_axi_port    = axi_port
UNIT_PARAMS_axi_port  =

# The parser and the builder carry a 2,048-bit beat through a CRC over 256 bytes at every
# size, so neither comes under 40,000 cells. Their header stages are taken alone, and the CRC
# is the crc32c unit.
UNIT_TOP_rx_parse     = jsl_rx_parse_flat
UNIT_DIRS_rx_parse    = rx_parse
UNIT_PARAMS_rx_parse  =

UNIT_TOP_rx_parse_hdr    = jsl_rx_parse_hdr
UNIT_DIRS_rx_parse_hdr   = rx_parse
UNIT_PARAMS_rx_parse_hdr =

UNIT_TOP_tx_build     = jsl_tx_build_flat
UNIT_DIRS_tx_build    = tx_build
UNIT_PARAMS_tx_build  =

UNIT_TOP_cmpl         = jsl_cmpl_flat
UNIT_DIRS_cmpl        = cmpl
UNIT_PARAMS_cmpl      = CNTS=256 CQS=8 QPS=16

UNIT_TOP_retx         = jsl_retx_flat
UNIT_DIRS_retx        = retx
UNIT_PARAMS_retx      = QPS=1024 BOARDS=128

UNIT_TOP_place        = jsl_place_flat
UNIT_DIRS_place       = place
UNIT_PARAMS_place     =

UNIT_TOP_qp_ctx       = jsl_qp_ctx_flat
UNIT_DIRS_qp_ctx      = qp_ctx rx_psn
UNIT_PARAMS_qp_ctx    = QPS=256 BITMAPS=64 PEERS=128

UNIT_TOP_tx_build_hdr    = jsl_tx_build_hdr
UNIT_DIRS_tx_build_hdr   = tx_build
UNIT_PARAMS_tx_build_hdr =

# The scheduler's payload buffer is 512 byte lanes, each a macro or, at 32 slots and fewer,
# a bank of flops, so the scheduler is over 40,000 cells at every size. Its engine is taken
# alone at 256 QPs.
UNIT_TOP_tx_sched         = jsl_tx_sched_flat
UNIT_DIRS_tx_sched        = tx_sched
UNIT_PARAMS_tx_sched      = QPS=16 RDJOBS=16

UNIT_TOP_tx_sched_engine    = jsl_tx_sched_engine_flat
UNIT_DIRS_tx_sched_engine   = tx_sched
UNIT_PARAMS_tx_sched_engine = QPS=256

ifeq ($(UNIT_TOP_$(UNIT)),)
  $(error unknown UNIT $(UNIT))
endif

export UNIT
export UNIT_PARAMS = $(UNIT_PARAMS_$(UNIT))
export DESIGN_NAME = $(UNIT_TOP_$(UNIT))
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = asap7

# SOURCES
# The order of rtl/jsl_top.f is kept, because packages come before their users. The macro
# models are left out, since the libraries give those cells.
UNIT_LIST_LINES := $(shell grep -E '^rtl/' $(REPO_ROOT)/rtl/jsl_top.f)
UNIT_SOURCES := $(filter-out %/jsl_macro_ram.sv %/jsl_macro_regfile.sv rtl/common/fake%, \
  $(filter rtl/common/% $(foreach dir,$(UNIT_DIRS_$(UNIT)),rtl/$(dir)/%),$(UNIT_LIST_LINES)))
UNIT_WRAPPER := $(wildcard $(REPO_ROOT)/syn/pnr/wrap/$(DESIGN_NAME).sv)
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(UNIT_SOURCES)) $(UNIT_WRAPPER)
export VERILOG_DEFINES = -DJSL_RAM_MACROS
export SDC_FILE = $(REPO_ROOT)/syn/pnr/jsl_unit.sdc

# NETLIST FROM SYNTHESIS
export SYNTH_NETLIST_FILES = $(PNR_OUT)/$(UNIT)/synth/$(UNIT).v

# CORNERS
export CORNERS = WC BC
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Only the macros that the netlist instantiates are read.
UNIT_MACROS := $(sort $(shell grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(SYNTH_NETLIST_FILES) 2>/dev/null))
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# With a 2 um halo the path selector's 432 macros at full size left channels of too few
# tracks, and the scheduler's WQE store macros sat beside the die edge where its thousands of
# port pins come in, so the router left shorts there or could not route it.
WIDE_HALO_UNITS = path_sel tx_sched
ifneq ($(filter $(UNIT),$(WIDE_HALO_UNITS)),)
  export MACRO_PLACE_HALO ?= 5 5
endif
export MACRO_PLACE_HALO ?= 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# Units with thousands of port bits take a pin on every track of the edge, because every
# second track leaves too few places on a die sized by the cells.
PIN_DENSE_UNITS = axi_port rx_parse tx_build qp_ctx csr csr_cmd tx_sched
ifneq ($(filter $(UNIT),$(PIN_DENSE_UNITS)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export CORE_ASPECT_RATIO ?= 1

# HOLD
# The QP context's hold repair stops at its buffer limit at the common margin and leaves
# misses behind. At 10 ps the repair after global routing ends within the limit.
ifeq ($(UNIT),qp_ctx)
  export HOLD_SLACK_MARGIN ?= 10
endif
export HOLD_SLACK_MARGIN ?= 20
export TNS_END_PERCENT ?= 100

# HOOKS
export POST_FLOORPLAN_TCL = $(REPO_ROOT)/syn/pnr/time_resets.tcl
export PRE_CTS_TCL = $(REPO_ROOT)/syn/pnr/jsl_unit_cts.sdc
export PRE_GLOBAL_ROUTE_TCL = $(REPO_ROOT)/syn/pnr/macro_pin_access.tcl
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/pnr/unit_report.tcl

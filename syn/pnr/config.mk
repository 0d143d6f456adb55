# Place and route of one unit of the reduced build on ASAP7

UNIT     ?= sfr_sched
BLOCK    ?=
CUT      ?=
REPO_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
RTL_FILES := $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*$$' $(REPO_DIR)/rtl/sfr_top.f))

export PLATFORM        = asap7
export SDC_FILE        = $(REPO_DIR)/syn/constraints.sdc

# Parameters of the unit in the reduced build. run_pnr.py passes every
# parameter that the reduced top gives the unit (ECC_PORTS of sfr_ctrl is
# derived in the top), so these defaults serve a direct call of the flow only.
FFT_SIZE_UNITS := sfr_ctrl sfr_ingest sfr_cube_writer sfr_range
PNR_PARAMS     ?= NUM_HEADS 2 $(if $(filter $(UNIT),$(FFT_SIZE_UNITS)),RANGE_FFT_SIZE 256)

# Design name of a block, from its instance path and whether children are cut
block_id    = $(subst .,_,$(subst [,,$(subst ],,$(1))))
BLOCK_NAME := $(UNIT)$(if $(strip $(BLOCK)),_$(call block_id,$(strip $(BLOCK))))$(if $(strip $(CUT)),_rest)

# RAM arrays over 4,096 bits become 1R1W register file macros
ifeq ($(strip $(BLOCK)$(CUT)),)
export DESIGN_NAME            = $(UNIT)
export VERILOG_FILES          = $(RTL_FILES)
export VERILOG_TOP_PARAMS     = $(PNR_PARAMS)
export SYNTH_CANONICALIZE_TCL = $(REPO_DIR)/syn/pnr/ram_macros.tcl
else
# A child instance of the unit (BLOCK, its instance path inside the unit, or
# the unit itself) is cut out of the elaborated unit in block.tcl, so it keeps
# the unit's parameters. CUT lists instances under it, by their paths relative
# to it, that block.tcl removes and whose connections become ports.
export DESIGN_NAME            = $(BLOCK_NAME)
export VERILOG_FILES          = $(REPO_DIR)/syn/pnr/block_stub.v
export VERILOG_DEFINES        = -D SFR_PNR_BLOCK=$(DESIGN_NAME)
export VERILOG_TOP_PARAMS     =
export SYNTH_CANONICALIZE_TCL = $(REPO_DIR)/syn/pnr/block.tcl
export SFR_PNR_UNIT           = $(UNIT)
export SFR_PNR_BLOCK          = $(strip $(BLOCK))
export SFR_PNR_CUT            = $(strip $(CUT))
export SFR_PNR_RTL_FILES      = $(RTL_FILES)
export SFR_PNR_UNIT_PARAMS    = $(PNR_PARAMS)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL = 0
export ADDER_MAP_FILE     :=

export ADDITIONAL_LEFS        = $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS        = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION  = 50
export CORE_MARGIN       = 1

# Die perimeter per port in um: the pin placer's slot pitch (4,320 slots on
# 420.76 um), and two M4 or M5 tracks with 15% to spare. A block whose ports
# need more slots than its die has at CORE_UTILIZATION gets a die sized by the
# second figure from syn/pnr/floorplan.tcl, which also counts each macro with
# its halo.
export SFR_PORT_SLOT      = 0.0975
export SFR_PORT_PERIMETER = 0.11
export PRE_FLOORPLAN_TCL  = $(REPO_DIR)/syn/pnr/floorplan.tcl
export PLACE_DENSITY     = 0.60
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*
export HOLD_SLACK_MARGIN = 60

# The repair after clock tree synthesis and after global route may add hold
# buffers up to half the instance count
export SFR_HOLD_BUFFER_PERCENT = 50
export PRE_CTS_TCL             = $(REPO_DIR)/syn/pnr/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL    = $(REPO_DIR)/syn/pnr/hold_repair.tcl

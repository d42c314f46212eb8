# =============================================================================
# config.mk : OpenROAD-flow-scripts configuration for ASAP7
# =============================================================================

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR := $(abspath $(SYN_DIR)/..)

# =============================================================================
# Design
# =============================================================================
export PLATFORM        = asap7
export DESIGN_NAME    ?= tdbs_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

export VERILOG_FILES  ?= $(addprefix $(REPO_DIR)/,$(shell grep -v '^\s*$$' $(REPO_DIR)/rtl/tdbs_syn.f))

# The constraints read DESIGN_NAME, and a unit run takes the unit budget
export SDC_FILE        = $(SYN_DIR)/constraint.sdc

export NUM_CORES      ?= $(shell nproc)

# =============================================================================
# Synthesis
# =============================================================================
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Flat ABC mapping of the whole block did not finish in 50 minutes, so every
# module above the platform's keep size is mapped on its own
export SYNTH_HIERARCHICAL = 1

# The adder map is left empty so that Yosys keeps its own adder mapping
export ADDER_MAP_FILE :=

# =============================================================================
# Corners and macros
# =============================================================================
export CORNER  = WC
export CORNERS = WC BC

RAM_MACROS = fakeram7_2048x39 \
             fakeram7_256x32 \
             fakeram7_128x64 \
             fakeram7_256x256 \
             fakeram7_64x256 \
             fakeram_256x128 \
             fakeram_256x64 \
             fakeregfile_128x64 \
             fakeregfile_64x64 \
             fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The RAM macros have no layout, so their GDS cells are empty
export GDS_ALLOW_EMPTY = fake.*

# =============================================================================
# Floorplan and placement
# =============================================================================
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Halos of 2 um left 1 um channels between the grid's 16 tile RAMs, which
# the PDN could not strap, and cube cells in channels that detailed
# placement could not legalize
ifneq ($(filter $(DESIGN_NAME),tdbs_cube tdbs_grid),)
export MACRO_PLACE_HALO  = 5 5
endif

# =============================================================================
# Reports
# =============================================================================
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/final_timing.tcl

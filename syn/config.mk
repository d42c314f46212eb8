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

# =============================================================================
# Sub-unit designs
# =============================================================================
# A sub-module laid out alone is elaborated with the parameters of its
# instance in the unit. A module placed at several parameter sets is laid out
# once a set, under a DESIGN_NICKNAME made of the module name and the index.
# The largest of the 22 arcsine stages stands for all of them, which differ
# only in their shifts and angle constant
TOP_PARAMS.tdbs_dbf_front       = SIDE_W 19
TOP_PARAMS.tdbs_dbf_beam_acc_0  = IMAG 0
TOP_PARAMS.tdbs_dbf_beam_acc_1  = IMAG 1
TOP_PARAMS.tdbs_dbsm_asin_stage = ITER 5 SIDE_W 94
TOP_PARAMS.tdbs_rfft_stage_0    = STAGE 0
TOP_PARAMS.tdbs_rfft_stage_1    = STAGE 1
TOP_PARAMS.tdbs_rfft_stage_2    = STAGE 2
TOP_PARAMS.tdbs_rfft_stage_3    = STAGE 3
TOP_PARAMS.tdbs_rfft_stage_4    = STAGE 4
TOP_PARAMS.tdbs_rfft_stage_5    = STAGE 5
TOP_PARAMS.tdbs_rfft_stage_6    = STAGE 6
TOP_PARAMS.tdbs_rfft_stage_7    = STAGE 7
TOP_PARAMS.tdbs_rfft_stage_8    = STAGE 8
TOP_PARAMS.tdbs_dfft_stage_0    = POS 0
TOP_PARAMS.tdbs_dfft_stage_1    = POS 1
TOP_PARAMS.tdbs_dfft_stage_2    = POS 2
TOP_PARAMS.tdbs_dfft_stage_3    = POS 3
TOP_PARAMS.tdbs_dfft_stage_4    = POS 4
TOP_PARAMS.tdbs_dfft_stage_5    = POS 5
TOP_PARAMS.tdbs_dfft_stage_6    = POS 6
TOP_PARAMS.tdbs_dfft_stage_7    = POS 7

# A stage module needs a nickname of its own. Without one it would be laid
# out at its default parameters, and slang ignores a parameter that the
# module does not have.
STAGED_MODULES = tdbs_rfft_stage tdbs_dfft_stage tdbs_dbf_beam_acc
STAGE_PARAMS   = $(if $(filter $(DESIGN_NAME)_%,$(DESIGN_NICKNAME)),$(TOP_PARAMS.$(DESIGN_NICKNAME)))

ifneq ($(filter $(STAGED_MODULES),$(DESIGN_NAME)),)
  ifeq ($(STAGE_PARAMS),)
    $(error $(DESIGN_NAME) needs DESIGN_NICKNAME=$(DESIGN_NAME)_<index>)
  endif
endif

export VERILOG_TOP_PARAMS ?= $(TOP_PARAMS.$(DESIGN_NICKNAME))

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
# The RAM macro of tdbs_rfft_stage_1 is 37.6 um tall with its halo, which is
# more than the side of its core at 40 % (36 um)
CORE_UTILIZATION.tdbs_rfft_stage_1 = 25

export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION.$(DESIGN_NICKNAME)),40)

# Hold repair after global routing left the data pins of the delay-line RAMs
# short at BC after detailed routing, by 8 ps in Doppler stage 6 and by 17 ps
# in stage 2 with a 20 ps margin, which only the final timing checks. The
# repair of every Doppler stage with a delay-line RAM therefore aims above
# zero. Stage 6 met hold with its margin of 20 ps. In stage 2 a margin of
# 60 ps ran out of hold buffers at clock tree synthesis, so it takes 40 ps.
$(foreach s,0 1 3 4 5,$(eval HOLD_SLACK_MARGIN.tdbs_dfft_stage_$(s) = 60))
HOLD_SLACK_MARGIN.tdbs_dfft_stage_2 = 40
HOLD_SLACK_MARGIN.tdbs_dfft_stage_6 = 20

# The register-file address pins of the dbsm reader were left 6 ps short at
# BC in the same way, so the other sub-units with RAM macros aim above zero
# too
$(foreach d,dbsm_reader dbsm_rowbuf itfm_read dbf_merge,$(eval HOLD_SLACK_MARGIN.tdbs_$(d) = 30))

# The block-pin inputs of tdbs_dma need more hold buffers than the resizer's
# default allowance of 20 % of the design
HOLD_BUFFER_PERCENT.tdbs_dma = 45

ifneq ($(HOLD_BUFFER_PERCENT.$(DESIGN_NICKNAME)),)
export HOLD_BUFFER_PERCENT  = $(HOLD_BUFFER_PERCENT.$(DESIGN_NICKNAME))
export PRE_CTS_TCL          = $(SYN_DIR)/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/hold_buffers.tcl
endif

ifneq ($(HOLD_SLACK_MARGIN.$(DESIGN_NICKNAME)),)
export HOLD_SLACK_MARGIN = $(HOLD_SLACK_MARGIN.$(DESIGN_NICKNAME))
endif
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

# =============================================================================
# Makefile : lint, elaboration, tests, format and ASAP7 flow
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

# A recipe that fails leaves no target behind, so a part-written netlist is
# never taken as up to date
.DELETE_ON_ERROR:

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
BUILD     := $(ROOT)/build
VENV      := $(BUILD)/venv
PYTHON    := $(VENV)/bin/python
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE   ?= verible-verilog-format

TOP       := tdbs_top
SIM_LIST  := rtl/tdbs.f
SYN_LIST  := rtl/tdbs_syn.f
VLT       := rtl/lint/verilator.vlt
LINT_LISTS = $(SIM_LIST) $(SYN_LIST)
RTL_SV     = $(shell find rtl -name '*.sv' | sort)
PRIM_LIST := $(BUILD)/lint/common.f

# Primitives linted alone, at sizes that take both the flop and macro paths
PRIM_TOPS := tdbs_skid \
             tdbs_fifo@DEPTH=3 \
             tdbs_fifo_ram \
             tdbs_fifo_ram@DEPTH=20@WIDTH=8 \
             tdbs_ram_sp@DEPTH=100@WIDTH=24 \
             tdbs_ram_sp@DEPTH=4096@WIDTH=48 \
             tdbs_ram_1r1w@DEPTH=64@WIDTH=32 \
             tdbs_ram_1r1w@DEPTH=600@WIDTH=40 \
             tdbs_cordic_stage@SHIFT=3 \
             tdbs_div_iter@FRAC=8

PIP_PACKAGES := cocotb==2.1.0 cocotbext-axi==0.1.28 numpy scipy pytest pytest-xdist

# Model builds of the tests, the proofs' simulations and the mutants compile
# Verilator's runtime objects once and copy them from build/objcache after that
test coverage coverage-ci formal latency test-long mutants: export OBJCACHE ?= $(PYTHON) $(ROOT)/dv/common/objcache.py

# one test a core: every simulation is single-threaded and needs under 0.5 GB
TEST_JOBS    ?= $(shell nproc)

DESIGN_NAME ?= tdbs_top
export DESIGN_NAME

ORFS_MAKE   = $(MAKE) -C $(BUILD)/syn -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(ROOT)/syn/config.mk WORK_HOME=$(BUILD)/syn
ORFS_QUERY  = $(ORFS_MAKE) -s --no-print-directory
STA_NETLIST = $(BUILD)/syn/results/asap7/$(DESIGN_NAME)/base/1_2_yosys.v
STA_DIR     = $(BUILD)/syn/sta/$(DESIGN_NAME)
PNR_REPORTS = $(BUILD)/syn/reports/asap7/$(DESIGN_NAME)/base
GLS_NETLIST ?= $(BUILD)/syn/results/asap7/$(DESIGN_NAME)/base/6_final.v

.PHONY: all lint elab test coverage coverage-ci fcov formal latency test-long mutants venv format format-check synth synth-top synth-glue sta pnr pnr-timing pnr-report gls gls-top clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================
lint: $(PRIM_LIST)
	for list in $(LINT_LISTS); do \
	  echo "lint $$list"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(VLT) -f $$list --top-module $(TOP); \
	  $(SLANG) -q -Werror -f $$list --top $(TOP); \
	done
	for spec in $(PRIM_TOPS); do \
	  top=$${spec%%@*}; params=""; \
	  [[ $$spec == *@* ]] && params="-G$${spec#*@}" && params=$${params//@/ -G}; \
	  echo "lint $$top $$params"; \
	  $(VERILATOR) --lint-only --quiet -Wall $(VLT) -f $(PRIM_LIST) --top-module $$top $$params; \
	  $(SLANG) -q -Werror -f $(PRIM_LIST) --top $$top $$params; \
	done

$(PRIM_LIST): $(SIM_LIST)
	mkdir -p $(dir $@)
	grep -E '^rtl/(common|macros)/' $< > $@

# =============================================================================
# Elaboration
# =============================================================================
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	$(SLANG) -q -Werror -Wunassigned-variable -Wundriven-net -f $(SYN_LIST) --top $(TOP)
	TMPDIR=/tmp python3 syn/block_pin_check.py $(YOSYS) $(SYN_LIST) syn/block_pins.tcl $(BUILD)/elab

# =============================================================================
# Tests
# =============================================================================
# Workers take unit tests a file at a time and top-level cases one by one
# (dv/conftest.py)
CI_TESTS  = -q -n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder --durations=15 dv --ignore=dv/formal

test: $(VENV)/.done
	$(PYTHON) -m pytest $(CI_TESTS)

# The tests of make test, with all their checks, on coverage builds, then the
# code and functional coverage report. The report runs after failing tests too,
# and the target fails if either does.
coverage: $(VENV)/.done
	rm -rf $(BUILD)/coverage/data $(BUILD)/coverage/fcov $(BUILD)/coverage/runs.txt $(BUILD)/coverage/dv/top/runs
	status=0; \
	TDBS_COVERAGE=1 $(PYTHON) -m pytest $(CI_TESTS) || status=$$?; \
	$(PYTHON) dv/coverage/report.py || status=$$?; \
	exit $$status

# CI form of make coverage, in place of make test, so every test runs once:
# the unit and model tests on coverage builds, and the top-level cases on the
# plain build with their functional bins. The two sessions run side by side
# with TEST_JOBS workers each, so that the cores which one leaves idle near
# its end go to the other. The top-level log is printed once both are done.
# The code coverage report judges every unit on its unit testbenches alone.
COVERAGE_CI_DIRS = $(filter-out dv/formal dv/tb,$(patsubst %/,%,$(wildcard dv/*/)))
COVERAGE_CI_LOG  = $(BUILD)/coverage-ci-top.log

coverage-ci: $(VENV)/.done
	rm -rf $(BUILD)/coverage/data $(BUILD)/coverage/fcov $(BUILD)/coverage/runs.txt $(BUILD)/fcov \
	  $(BUILD)/dv/top/runs $(COVERAGE_CI_LOG)
	status=0; \
	TDBS_FCOV=1 $(PYTHON) -m pytest -q -n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder \
	  --durations=15 dv/tb > $(COVERAGE_CI_LOG) 2>&1 & top=$$!; \
	TDBS_COVERAGE=1 $(PYTHON) -m pytest -q -n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder \
	  --durations=15 $(COVERAGE_CI_DIRS) || status=$$?; \
	wait $$top || status=$$?; \
	cat $(COVERAGE_CI_LOG); \
	$(PYTHON) dv/coverage/report.py --code || status=$$?; \
	$(PYTHON) dv/coverage/report.py --functional $(BUILD)/fcov || status=$$?; \
	exit $$status

# Functional bins alone, recorded on plain builds of the top-level cases
fcov: $(VENV)/.done
	rm -rf $(BUILD)/fcov $(BUILD)/dv/top/runs
	TDBS_FCOV=1 $(PYTHON) -m pytest -q -n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder dv/tb
	$(PYTHON) dv/coverage/report.py --functional $(BUILD)/fcov

# SymbiYosys proofs of descriptor ownership, staged-set atomicity and cube reordering
formal: $(VENV)/.done
	$(PYTHON) -m pytest -q dv/formal

# End-of-frame latency at 128 x 64 x 12, 200-cycle memory latency, 30 % stalls
latency: $(VENV)/.done
	TDBS_LATENCY=1 $(PYTHON) -m pytest -q dv/tb/test_top_latency.py
	cat $(BUILD)/dv/top/latency.txt

# Top-level cases and proofs too long for CI (full size, first ring wrap)
test-long: $(VENV)/.done
	TDBS_LONG=1 $(PYTHON) -m pytest -q -n $(TEST_JOBS) --dist loadgroup --no-loadscope-reorder --durations=0 -m long dv/tb dv/formal

venv: $(VENV)/.done

$(VENV)/.done: Makefile
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q --disable-pip-version-check $(PIP_PACKAGES)
	touch $@

# =============================================================================
# Mutants (deliberate test bugs, applied to copies under build/mutants)
# =============================================================================
# Units whose rows run; a unit joins in the landing where its own tests pass
MUTANT_UNITS ?= ingest itfm rfft cube dfft cfar dbf ego dbsm grid dma ctl
MUTANT_JOBS  ?= 2

mutants: $(VENV)/.done
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --unit $(MUTANT_UNITS)

# =============================================================================
# Format
# =============================================================================
format:
	$(VERIBLE) --inplace $(RTL_SV)

format-check:
	$(VERIBLE) --verify --inplace $(RTL_SV)

# =============================================================================
# ASAP7 flow (not part of CI)
# =============================================================================
# The whole block is synthesized unit by unit in parallel, the top with its
# units as black boxes, and the netlists are then joined under the top. Every
# netlist is a file target that depends on the files slang reads for it, so
# only the units whose RTL changed are synthesized again.
SYN_UNITS   := tdbs_ingest tdbs_itfm tdbs_rfft tdbs_cube tdbs_dfft tdbs_cfar \
               tdbs_dbf tdbs_ego tdbs_dbsm tdbs_grid tdbs_dma tdbs_ctl
SYN_RESULTS  = $(BUILD)/syn/results/asap7
SYN_DEPS     = $(BUILD)/syn/deps
SYN_INPUTS   = $(SYN_LIST) syn/config.mk syn/constraint.sdc
SYN_NETLISTS = $(foreach u,$(SYN_UNITS),$(SYN_RESULTS)/$(u)/base/1_2_yosys.v)
GLUE_NETLIST = $(SYN_RESULTS)/tdbs_top_glue/base/1_2_yosys.v
JOIN_NETLIST = $(SYN_RESULTS)/tdbs_top/base/1_2_yosys.v
SYNTH_JOBS  ?= $(shell nproc)
# The black-box cells carry their parameters, which OpenSTA does not read
SYN_GLUE     = $(BUILD)/syn/tdbs_top_glue.v

# Synthesis outputs of one design. They are removed before the design runs,
# because the stock flow judges its own intermediates by the whole file list
# and could otherwise keep a netlist of older RTL.
syn-outputs = $(addprefix $(SYN_RESULTS)/$(1)/base/,1_* mem*.json clock_period.txt) \
              $(BUILD)/syn/logs/asap7/$(1)/base/1_* $(BUILD)/syn/reports/asap7/$(1)/base/synth_*

# Dependency file of one netlist from the list of files slang read for it.
# Every file also gets an empty rule, so that a file taken out of the list
# does not stop make.
define syn-depfile
@{ echo "$(1) $(2): $$(tr '\n' ' ' < $(3))"; sed 's/$$/:/' $(3); } > $(2).tmp
@mv $(2).tmp $(2)
endef

# The glue also depends on the port and parameter header of every unit. The
# header is written by the unit's dependency rule and only when it changes,
# so that edits inside a unit leave the glue alone.
define syn-ports
@sed -n '/^module $(1)\b/,/^);/p' rtl/$(1).sv > $(SYN_DEPS)/$(1).ports.tmp
@test -s $(SYN_DEPS)/$(1).ports.tmp
@cmp -s $(SYN_DEPS)/$(1).ports.tmp $(SYN_DEPS)/$(1).ports \
  && rm $(SYN_DEPS)/$(1).ports.tmp || mv $(SYN_DEPS)/$(1).ports.tmp $(SYN_DEPS)/$(1).ports
endef

ifeq ($(DESIGN_NAME),tdbs_top)
synth:
	mkdir -p $(BUILD)/syn
	$(MAKE) -j$(SYNTH_JOBS) synth-top

synth-top: $(JOIN_NETLIST)

synth-glue: $(GLUE_NETLIST)

synth-unit-%: $(SYN_RESULTS)/%/base/1_2_yosys.v ;

# Dependency files, made before the netlist rules are read (make -n too)
ifneq ($(filter synth-top synth-glue synth-unit-%,$(MAKECMDGOALS)),)
include $(foreach u,$(SYN_UNITS) tdbs_top_glue,$(SYN_DEPS)/$(u).d)
endif

$(SYN_DEPS)/%.d: $(SYN_LIST)
	@mkdir -p $(SYN_DEPS)
	@echo "dependencies of $*"
	@$(SLANG) -q -D SYNTHESIS -f $(SYN_LIST) --top $* --depfile-trim --Mall $(SYN_DEPS)/$*.files
	$(call syn-depfile,$(SYN_RESULTS)/$*/base/1_2_yosys.v,$(SYN_DEPS)/$*.d,$(SYN_DEPS)/$*.files)
	$(call syn-ports,$*)

# The units' own top files are left out and every package is added, because
# slang only sees the black boxes' names here
$(SYN_DEPS)/tdbs_top_glue.d: $(SYN_LIST)
	@mkdir -p $(SYN_DEPS)
	@echo "dependencies of tdbs_top_glue"
	@$(SLANG) -q -D SYNTHESIS --ignore-unknown-modules --top tdbs_top --depfile-trim \
	  --Mall $(SYN_DEPS)/tdbs_top_glue.files \
	  $(filter-out $(SYN_UNITS:%=rtl/%.sv),$(shell cat $(SYN_LIST))) 2> $(SYN_DEPS)/tdbs_top_glue.log \
	  || { cat $(SYN_DEPS)/tdbs_top_glue.log; exit 1; }
	@grep '_pkg\.sv$$' $(SYN_LIST) >> $(SYN_DEPS)/tdbs_top_glue.files
	$(call syn-depfile,$(GLUE_NETLIST),$@,$(SYN_DEPS)/tdbs_top_glue.files)
	@echo "$(GLUE_NETLIST): $(SYN_UNITS:%=$(SYN_DEPS)/%.ports)" >> $@
	@printf '%s:\n' $(SYN_UNITS:%=$(SYN_DEPS)/%.ports) >> $@

$(SYN_NETLISTS): $(SYN_RESULTS)/%/base/1_2_yosys.v: $(SYN_INPUTS)
	rm -f $(call syn-outputs,$*)
	TMPDIR=/tmp $(ORFS_MAKE) DESIGN_NAME=$* $@ NUM_CORES=1 > $(BUILD)/syn/synth_$*.log 2>&1 \
	  || { tail -n 20 $(BUILD)/syn/synth_$*.log; exit 1; }

$(GLUE_NETLIST): $(SYN_INPUTS)
	rm -f $(call syn-outputs,tdbs_top_glue)
	TMPDIR=/tmp $(ORFS_MAKE) DESIGN_NICKNAME=tdbs_top_glue SYNTH_HIERARCHICAL=0 \
	  SYNTH_BLACKBOXES="$(SYN_UNITS)" $@ > $(BUILD)/syn/synth_glue.log 2>&1 \
	  || { tail -n 20 $(BUILD)/syn/synth_glue.log; exit 1; }

$(JOIN_NETLIST): $(GLUE_NETLIST) $(SYN_NETLISTS) $(SYN_INPUTS)
	perl -0pe 's/ #\(\n(?:    \.[^\n]*\n)*  \) (u_\w+) \(/ $$1 (/g' $(GLUE_NETLIST) > $(SYN_GLUE)
	test "$$(grep -c '#(' $(SYN_GLUE))" = 0
	cat $(SYN_GLUE) $(SYN_NETLISTS) | sed -n 's/^module \([^ (]*\).*/\1/p' | sort | uniq -d \
	  > $(BUILD)/syn/duplicates.txt
	test ! -s $(BUILD)/syn/duplicates.txt
	rm -f $(call syn-outputs,tdbs_top)
	TMPDIR=/tmp $(ORFS_MAKE) $@ SYNTH_NETLIST_FILES="$(SYN_GLUE) $(SYN_NETLISTS)"
else
synth:
	mkdir -p $(BUILD)/syn
	TMPDIR=/tmp $(ORFS_MAKE) synth
endif

# Slow-corner timing of the synthesized netlist, before placement
sta:
	rm -rf $(STA_DIR)
	mkdir -p $(STA_DIR)
	test -s $(STA_NETLIST)
	STA_LIBS="$$($(ORFS_QUERY) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	STA_SDC="$$($(ORFS_QUERY) print-SDC_FILE | sed -n 's/^SDC_FILE: //p')" \
	STA_NETLIST=$(STA_NETLIST) STA_TOP=$(DESIGN_NAME) STA_REPORT_DIR=$(STA_DIR) \
	  sta -no_init -exit syn/sta.tcl > $(STA_DIR)/sta.log 2>&1
	! grep -q '^Error' $(STA_DIR)/sta.log
	python3 syn/sta_report.py $(STA_DIR) | tee $(STA_DIR)/sta_report.txt

# One layout at a time: the whole block needs more memory than the machine has
pnr:
	mkdir -p $(BUILD)/syn
	TMPDIR=/tmp $(ORFS_MAKE) route
	TMPDIR=/tmp $(ORFS_MAKE) finish

# Slack by corner and path class of a finished layout, rerun outside the flow
pnr-timing:
	TMPDIR=/tmp $(ORFS_MAKE) run RUN_SCRIPT=$(ROOT)/syn/final_timing.tcl RUN_LOG_NAME_STEM=6_timing

pnr-report:
	python3 syn/pnr_report.py $(BUILD)/syn $(DESIGN_NAME) | tee $(PNR_REPORTS)/pnr_report.txt

# The unit's own test on its routed netlist in Icarus, against its RTL run
gls: $(VENV)/.done
	$(PYTHON) syn/gls.py $(DESIGN_NAME) $(GLS_NETLIST)

# The joined whole-block netlist, started from X in Icarus, and one top-level
# case on it. Without a netlist these fail, where make test skips them.
TOP_NETLIST ?= $(BUILD)/syn/results/asap7/tdbs_top/base/1_2_yosys.v

gls-top: $(VENV)/.done
	TDBS_GLS_REQUIRED=1 TDBS_TOP_NETLIST=$(abspath $(TOP_NETLIST)) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider -rs dv/gls/test_top_gls.py

clean:
	rm -rf $(BUILD)/sim $(BUILD)/lint $(BUILD)/elab $(BUILD)/syn $(BUILD)/mutants $(BUILD)/formal $(BUILD)/gls

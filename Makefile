# Alphecca-LBIST: lint, elab and test run in CI; synth and pnr run outside it. What the blocks
# share is here; each block's benches, tests and flows are in its fragment (lbist.mk, mbist.mk).

BUILD ?= build
VENV := $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
JOBS ?= $(shell nproc)

RTL := $(wildcard rtl/*/*.v rtl/*/*.vh rtl/*/*.f)
RTL_COMMON := $(wildcard rtl/common/*.v) rtl/common/common.f

# Benches: assertions on, unknowns randomised (run with +verilator+rand+reset+2).
# Loop unrolling is limited: the benches' wide bit loops otherwise make minutes of C++.
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -O2 --x-assign unique --x-initial unique \
	--unroll-count 4 --unroll-stmts 30 \
	--timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Idv/common/jtag -Idv/common/checkers

# sky130hd libraries and the OpenROAD flow (synth and pnr, outside CI).
PDK_ROOT ?= /opt/pdk
HD_LIB := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
LIB_SLOW := $(HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib
LIB_FAST := $(HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib
FLOW_HOME ?= /opt/orfs/flow
PLATFORM := $(FLOW_HOME)/platforms/sky130hd

# <block>-<configuration> pairs for lint and elab: file list rtl/<block>/<configuration>.f, top
# alb_<block>_<configuration>. Each block's fragment appends its own.
LINT_TOPS :=

# SymbiYosys runs, <file>[-<task>] of formal/*/<file>.sby; each block's fragment appends its own.
# The shared units run on the LBIST pad's widths and on the MBIST mcu's and pad's (the prefixes).
XING_TASKS := sync_late sync_late_data status_late status_late_data sync sync_data status \
	status_data status_cover
FORMAL_RUNS := $(addprefix alb_xing-,$(addprefix mbist_mcu_,$(XING_TASKS)) $(XING_TASKS) \
	$(addprefix mbist_pad_,$(XING_TASKS))) alb_tap-lbist_pad alb_tap-mbist_pad alb_tap-mbist_mcu

# Python packages of the models and the tests, in a venv of the build folder.
$(VENV)/.installed: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/python -m pip install -q --disable-pip-version-check -r dv/requirements.txt
	touch $@

# Each fragment adds its block's part to these targets (test: test-lbist, and so on).
.PHONY: all check lint elab test sims fault coverage mutants demo formal synth pnr clean

all: lint elab test

# What CI runs (.ci/run): every check in one make run, so that independent targets overlap
# (CHECK_JOBS at a time, each Verilator build compiling on CHECK_BUILD_JOBS); the longest chains
# (fault grading, mutants) are named first so they start first; coverage is taken from the tests.
CHECK_JOBS ?= $(JOBS)
CHECK_BUILD_JOBS ?= 2
check:
	$(MAKE) -j$(CHECK_JOBS) JOBS=$(CHECK_BUILD_JOBS) lint elab fault mutants test coverage formal

include lbist.mk
# The memory BIST's fragment, once it is in the tree.
-include mbist.mk

# ---------------------------------------------------------------- lint
lint: $(addprefix lint-,$(LINT_TOPS))

lint-% elab-%: FILE_LIST = rtl/$(word 1,$(subst -, ,$*))/$(word 2,$(subst -, ,$*)).f
lint-% elab-%: TOP = alb_$(subst -,_,$*)

lint-%: $(RTL)
	$(VERILATOR) --lint-only -Wall -f $(FILE_LIST) --top-module $(TOP)
	$(SLANG) -f $(FILE_LIST) --top $(TOP) -Wextra --error-limit=0 -Werror

# ---------------------------------------------------------------- elab
# Yosys reads the whole design; check -assert fails on a combinational loop, an undriven or a
# multiply driven net; the select fails on any latch that proc inferred.
elab: $(addprefix elab-,$(LINT_TOPS))

elab-%: $(RTL)
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -f $(FILE_LIST) --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"

# ---------------------------------------------------------------- formal (outside CI for now)
# Unbounded proofs (abc pdr, k-induction) on the pad parameters (the shared TAP core and crossing
# also on the MBIST mcu's), one make target each, so make -j runs them side by side; sby -f fails
# on FAIL, UNKNOWN and ERROR. The crossing runs with the real
# synchronizer and with one whose first flop may resolve late (*_late), its data tasks (*_data)
# assume what the control tasks prove, and alb_xing:status_cover shows the status proof is not
# vacuous. formal-<file>[-<task>] runs one.
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_RUNS))

.PHONY: $(FORMAL_TARGETS)
formal: $(FORMAL_TARGETS)

# The .sby file by name under formal/*/ (a missing one is passed on as formal/<file>.sby, and fails).
formal-%: SBY_FILE = $(or $(wildcard formal/*/$(SBY_NAME).sby),formal/$(SBY_NAME).sby)
formal-%: SBY_NAME = $(word 1,$(subst -, ,$*))

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/$(subst -,_,$*) $(SBY_FILE) $(word 2,$(subst -, ,$*))

clean:
	rm -rf $(BUILD)

# Alphecca-LBIST: lint, elab and test run in CI; synth runs outside it.

CONFIGS := mcu pad
BUILD ?= build
VENV := $(BUILD)/venv
PYTHON ?= $(VENV)/bin/python
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

RTL := $(wildcard rtl/*.v rtl/*.vh) rtl/alb_lbist.f rtl/mcu.f rtl/pad.f

# Benches: assertions on, unknowns randomised (run with +verilator+rand+reset+2).
# Loop unrolling is limited: the benches' wide bit loops otherwise make minutes of C++.
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -O2 --x-assign unique --x-initial unique \
	--unroll-count 4 --unroll-stmts 30 \
	--timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/jtag -Idv/top -Idv/checkers

# Python packages of the model and the tests, in a venv of the build folder.
$(VENV)/.installed: dv/requirements.txt
	python3 -m venv $(VENV)
	$(VENV)/bin/python -m pip install -q --disable-pip-version-check -r dv/requirements.txt
	touch $@

.PHONY: all check lint elab test fault formal sims demo synth clean

all: lint elab test

# What CI runs (.ci/run): the quick checks, then the proofs, fault grading, coverage and mutants.
check:
	$(MAKE) -j4 lint elab test
	$(MAKE) -j4 formal
	$(MAKE) fault
	$(MAKE) coverage
	$(MAKE) mutants

# ---------------------------------------------------------------- lint
lint: $(addprefix lint-,$(CONFIGS))

lint-%: $(RTL)
	$(VERILATOR) --lint-only -Wall -f rtl/$*.f --top-module alb_lbist_$*
	$(SLANG) -f rtl/$*.f --top alb_lbist_$* -Wextra --error-limit=0 -Werror

# ---------------------------------------------------------------- elab
# Yosys reads the whole design; check -assert fails on a combinational loop, an undriven or a
# multiply driven net; the select fails on any latch that proc inferred.
elab: $(addprefix elab-,$(CONFIGS))

elab-%: $(RTL)
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -f rtl/$*.f --top alb_lbist_$*; \
	  hierarchy -check -top alb_lbist_$*; proc; flatten; opt_clean; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert"

# ---------------------------------------------------------------- simulation binaries
# Bound checkers: compiled into every bench; binds to units a bench lacks are ignored.
CHECKERS := $(addprefix dv/checkers/,alb_tap_checker.sv alb_xing_checker.sv alb_seq_checker.sv \
	alb_prpg_checker.sv alb_cmp_checker.sv alb_cover.sv alb_binds.sv)
TB_TOP := dv/top/tb_alb_top.sv dv/top/alb_tb_chain.sv dv/top/alb_tb_icg.sv $(CHECKERS)
TB_DEPS := $(RTL) $(wildcard dv/jtag/*.svh dv/checkers/*.sv dv/top/*.sv dv/tap/*.sv dv/xing/*.sv dv/xing/*.v)

$(BUILD)/top_mcu/Vtb_alb_top: $(TB_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -DALB_CFG_MCU -Mdir $(BUILD)/top_mcu -f rtl/mcu.f $(TB_TOP) \
	  --top-module tb_alb_top -o Vtb_alb_top

$(BUILD)/top_pad/Vtb_alb_top: $(TB_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -DALB_CFG_PAD -Mdir $(BUILD)/top_pad -f rtl/pad.f $(TB_TOP) \
	  --top-module tb_alb_top -o Vtb_alb_top

$(BUILD)/top_one/Vtb_alb_top: $(TB_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -DALB_CFG_ONE -Mdir $(BUILD)/top_one -f rtl/pad.f $(TB_TOP) \
	  --top-module tb_alb_top -o Vtb_alb_top

# OpenOCD bench: remote_bitbang server in C over DPI, mcu top with chain models.
OCD_TB := dv/ocd/tb_alb_ocd.sv dv/top/alb_tb_chain.sv dv/top/alb_tb_icg.sv dv/ocd/alb_rbb.c \
	$(CHECKERS)

$(BUILD)/ocd_mcu/Vtb_alb_ocd: $(TB_DEPS) $(wildcard dv/ocd/*.sv dv/ocd/*.c)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/ocd_mcu -f rtl/mcu.f $(OCD_TB) \
	  --top-module tb_alb_ocd -o Vtb_alb_ocd

# Unit benches of alb_tap and alb_xing (the crossing bench uses a random-latency alb_sync model).
UNIT_FLAGS := $(SIM_FLAGS) -Wno-ZERODLY
TAP_SRC := rtl/alb_sync.v rtl/alb_rst_sync.v rtl/alb_tap.v dv/tap/tb_alb_tap.sv $(CHECKERS)
XING_SRC := dv/xing/alb_sync_rand.v rtl/alb_rst_sync.v rtl/alb_xing.v dv/xing/tb_alb_xing.sv \
	$(CHECKERS)

$(BUILD)/tap_mcu/Vtb_alb_tap $(BUILD)/tap_pad/Vtb_alb_tap: $(BUILD)/tap_%/Vtb_alb_tap: $(TB_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(UNIT_FLAGS) $(if $(filter pad,$*),+define+ALB_PAD) -Mdir $(BUILD)/tap_$* \
	  $(TAP_SRC) --top-module tb_alb_tap -o Vtb_alb_tap

$(BUILD)/xing_mcu/Vtb_alb_xing $(BUILD)/xing_pad/Vtb_alb_xing: $(BUILD)/xing_%/Vtb_alb_xing: $(TB_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(UNIT_FLAGS) $(if $(filter pad,$*),+define+ALB_PAD) -Mdir $(BUILD)/xing_$* \
	  $(XING_SRC) --top-module tb_alb_xing -o Vtb_alb_xing

UNIT_SIMS := $(foreach c,mcu pad,$(BUILD)/tap_$(c)/Vtb_alb_tap $(BUILD)/xing_$(c)/Vtb_alb_xing)

# Fixture benches, at the mcu (16x16, 32 x 12, 4 domains) and pad (8x8, 4 x 64, 1 domain) sizes.
FX_RTL := dv/fixture/alb_fx_scan_cell.v dv/fixture/alb_fx_mul.v dv/fixture/alb_fx_top.v
FX_MCU := -GWIDTH=16 -GNUM_CHAINS=32 -GCHAIN_LEN=12 -GNUM_DOMAINS=4
FX_PAD := -GWIDTH=8 -GNUM_CHAINS=4 -GCHAIN_LEN=64 -GNUM_DOMAINS=1

define fx_bench
$$(BUILD)/fx_$(1)_$(2)/Vtb_fx_$(1): $$(FX_RTL) dv/fixture/tb_fx_$(1).sv dv/top/alb_tb_icg.sv
	@mkdir -p $$(BUILD)
	$$(VERILATOR) $$(SIM_FLAGS) $(3) -Mdir $$(BUILD)/fx_$(1)_$(2) $$(FX_RTL) dv/top/alb_tb_icg.sv \
	  dv/fixture/tb_fx_$(1).sv --top-module tb_fx_$(1) -o Vtb_fx_$(1)
endef
$(eval $(call fx_bench,smoke,mcu,$(FX_MCU)))
$(eval $(call fx_bench,smoke,pad,$(FX_PAD)))
$(eval $(call fx_bench,shift,mcu,$(FX_MCU)))
$(eval $(call fx_bench,shift,pad,$(FX_PAD)))
FX_SIMS := $(foreach b,smoke shift,$(foreach c,mcu pad,$(BUILD)/fx_$(b)_$(c)/Vtb_fx_$(b)))

# Fault injection: the fixture's gate netlist under alb_lbist_mcu, one stuck-at pin forced per
# run (+fault=<n>) from the force file alb_faults.py writes for the committed sample.
INJECT_DIR := $(BUILD)/inject_mcu
FX_NETLIST_MCU := $(BUILD)/fixture_mcu/alb_fx_netlist.v
FAULT_SAMPLE := dv/tests/cases/fault/mcu_sample.txt
INJECT_TB := dv/fault/tb_alb_inject.sv dv/fixture/alb_fx_gates.v dv/top/alb_tb_icg.sv $(CHECKERS)

$(FX_NETLIST_MCU): $(FX_RTL) dv/fixture/netlist.ys $(VENV)/.installed
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -c "import sys; sys.path.insert(0, 'dv/model'); \
	  import alb_fixture; alb_fixture.build_netlist('mcu')"
	touch $@

$(INJECT_DIR)/alb_fault_forces.svh: $(FX_NETLIST_MCU) $(FAULT_SAMPLE) dv/fault/alb_faults.py
	@mkdir -p $(INJECT_DIR)
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) dv/fault/alb_faults.py forces --config mcu \
	  --faults $(FAULT_SAMPLE) --out $@

$(INJECT_DIR)/Vtb_alb_inject: $(TB_DEPS) $(INJECT_TB) $(FX_NETLIST_MCU) $(INJECT_DIR)/alb_fault_forces.svh
	$(VERILATOR) $(SIM_FLAGS) -I$(INJECT_DIR) -Mdir $(INJECT_DIR) -f rtl/mcu.f $(FX_NETLIST_MCU) \
	  $(INJECT_TB) --top-module tb_alb_inject -o Vtb_alb_inject

# Top bench with the multiplier fixture in place of the chain models.
TB_FX := $(FX_RTL)

$(BUILD)/top_mcu_fx/Vtb_alb_top: $(TB_DEPS) $(TB_FX)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -DALB_CFG_MCU -DALB_FIXTURE -Mdir $(BUILD)/top_mcu_fx -f rtl/mcu.f \
	  $(TB_FX) $(TB_TOP) --top-module tb_alb_top -o Vtb_alb_top

$(BUILD)/top_pad_fx/Vtb_alb_top: $(TB_DEPS) $(TB_FX)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -DALB_CFG_PAD -DALB_FIXTURE -Mdir $(BUILD)/top_pad_fx -f rtl/pad.f \
	  $(TB_FX) $(TB_TOP) --top-module tb_alb_top -o Vtb_alb_top

# OpenOCD bench on the 16x16 fixture.
$(BUILD)/ocd_mcu_fx/Vtb_alb_ocd: $(TB_DEPS) $(TB_FX) $(wildcard dv/ocd/*.sv dv/ocd/*.c)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -DALB_FIXTURE -Mdir $(BUILD)/ocd_mcu_fx -f rtl/mcu.f $(FX_RTL) \
	  $(OCD_TB) --top-module tb_alb_ocd -o Vtb_alb_ocd

SIMS := $(UNIT_SIMS) $(FX_SIMS) $(BUILD)/top_mcu/Vtb_alb_top $(BUILD)/top_pad/Vtb_alb_top \
	$(BUILD)/top_one/Vtb_alb_top $(BUILD)/top_mcu_fx/Vtb_alb_top $(BUILD)/top_pad_fx/Vtb_alb_top \
	$(BUILD)/ocd_mcu/Vtb_alb_ocd $(BUILD)/ocd_mcu_fx/Vtb_alb_ocd

sims: $(SIMS)

# ---------------------------------------------------------------- test
test: sims $(VENV)/.installed
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -p no:cacheprovider dv --ignore=dv/fault \
	  --ignore=dv/netlist

# Fault grading of the mcu fixture (minutes): kyupy coverage after 4,096 patterns, and the
# 200 sampled faults injected into the netlist under the RTL, against kyupy's verdicts.
fault: $(VENV)/.installed $(BUILD)/inject_mcu/Vtb_alb_inject
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -p no:cacheprovider dv/fault

# ---------------------------------------------------------------- coverage
# Line and branch coverage of rtl/ and the checkers' cover points. The same benches built with
# --coverage-line --coverage-user (dv/cov/alb_cov.vlt keeps dv/ out), run by their pytest suites;
# dv/cov/alb_cov.py gives each run its own coverage file, merges them and checks the figures.
# Fixture, OpenOCD, one-chain and Icarus cases are left out for time (doc/verification.rst).
COV_BUILD := $(BUILD)/cov
COV_SIMS := $(COV_BUILD)/tap_mcu/Vtb_alb_tap $(COV_BUILD)/xing_mcu/Vtb_alb_xing \
	$(COV_BUILD)/top_mcu/Vtb_alb_top $(COV_BUILD)/top_pad/Vtb_alb_top
COV_TESTS := dv/tap/test_tap.py dv/xing/test_xing.py dv/top/test_top.py dv/top/test_chains.py
COV_SELECT := not pad- and not _fx and not one_pass and not x4_

.PHONY: coverage
coverage: $(VENV)/.installed
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) VENV=$(VENV) JOBS=$(JOBS) \
	  "SIM_FLAGS=$(SIM_FLAGS) --coverage-line --coverage-user dv/cov/alb_cov.vlt" $(COV_SIMS)
	$(PYTHON) dv/cov/alb_cov.py --build $(COV_BUILD) --sims $(COV_SIMS) --jobs $(JOBS) \
	  --exclusions dv/cov/exclusions.txt -- -p no:cacheprovider $(COV_TESTS) -k "$(COV_SELECT)"

# ---------------------------------------------------------------- mutants
# The planted one-line faults of dv/mutants/mutants.tsv, each applied to a copy of the tree under
# $(BUILD)/mutants/<id> and run against its test, 4 at a time (doc/verification.rst). Mutant
# benches keep SIM_FLAGS but compile their C++ at MUTANT_CXX_OPT; the unmutated baseline reuses
# the benches of $(BUILD) that are up to date.
MUTANT_CXX_OPT ?= -O0
.PHONY: mutants
mutants: $(VENV)/.installed
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --venv $(abspath $(VENV)) --jobs 4 \
	  --reuse $(abspath $(BUILD)) --cxx-opt="$(MUTANT_CXX_OPT)"

demo: $(BUILD)/top_mcu/Vtb_alb_top $(VENV)/.installed
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -p no:cacheprovider dv/top -s \
	  -k "test_top and mcu_pass and not ckpts and not masked"

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------- synthesis and timing (outside CI)
PDK_ROOT ?= /opt/pdk
HD_LIB := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
LIB_SLOW := $(HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib
LIB_FAST := $(HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib
FLOW_HOME ?= /opt/orfs/flow
PLATFORM := $(FLOW_HOME)/platforms/sky130hd

synth: $(addprefix synth-,$(CONFIGS))

synth-%: $(RTL) syn/synth.tcl syn/sta.tcl syn/alb_lbist.sdc
	@mkdir -p $(BUILD)/synth
	ALB_CFG=$* ALB_LIB=$(LIB_SLOW) ALB_OUT=$(BUILD)/synth \
	  $(YOSYS) -q -l $(BUILD)/synth/$*.yosys.log -c syn/synth.tcl
	for corner in slow fast; do \
	  lib=$(LIB_SLOW); [ $$corner = fast ] && lib=$(LIB_FAST); \
	  ALB_CFG=$* ALB_LIB=$$lib ALB_NETLIST=$(BUILD)/synth/$*.v \
	    ALB_REPORT=$(BUILD)/synth/$*.$$corner.sta ALB_PLATFORM=$(PLATFORM) \
	    openroad -no_init -exit syn/sta.tcl > $(BUILD)/synth/$*.$$corner.log || exit 1; \
	done
	@grep -E "Chip area" $(BUILD)/synth/$*.stat
	@for corner in slow fast; do echo "$* $$corner:"; grep -E "^(wns|tns|worst slack)" $(BUILD)/synth/$*.$$corner.sta; done

# ---------------------------------------------------------------- layout (release, outside CI)
# The stock OpenROAD flow takes pad to a routed layout in $(BUILD)/pnr; the figures are checked
# from the flow's reports, then the routed netlist runs the Icarus checks of dv/netlist.
PNR_WORK := $(abspath $(BUILD))/pnr

.PHONY: pnr
pnr: $(VENV)/.installed
	@mkdir -p $(PNR_WORK)
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(PNR_WORK) NUM_CORES=$(JOBS) finish
	$(PYTHON) syn/pnr/pnr_report.py --work $(PNR_WORK)
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -s -p no:cacheprovider dv/netlist

# ---------------------------------------------------------------- formal (outside CI for now)
# Unbounded proofs (abc pdr, k-induction) on the pad parameters, one make target each, so make -j
# runs them side by side; sby -f fails on FAIL, UNKNOWN and ERROR. The crossing runs with the real
# synchronizer and with one whose first flop may resolve late (*_late), its data tasks (*_data)
# assume what the control tasks prove, and alb_xing:status_cover shows the status proof is not
# vacuous. formal-<file>[-<task>] runs one.
SBY ?= sby
FORMAL_RUNS := alb_xing-sync_late alb_xing-sync_late_data alb_xing-status_late \
	alb_xing-status_late_data alb_xing-sync alb_xing-sync_data alb_xing-status \
	alb_xing-status_data alb_xing-status_cover alb_tap alb_seq_se-d1 alb_seq_se-d2 \
	alb_seq_se-d4 alb_seq_abort
FORMAL_TARGETS := $(addprefix formal-,$(FORMAL_RUNS))

.PHONY: $(FORMAL_TARGETS)
formal: $(FORMAL_TARGETS)

$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(BUILD)/formal
	$(SBY) -f -d $(BUILD)/formal/$(subst -,_,$*) formal/$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*))

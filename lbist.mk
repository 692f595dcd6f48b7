# Logic BIST: benches, tests, fault grading, coverage, mutants, demo, synth and pnr; included by
# the Makefile, whose variables it uses.

LBIST_CONFIGS := mcu pad
LINT_TOPS += $(addprefix lbist-,$(LBIST_CONFIGS))
FORMAL_RUNS += alb_seq_se-d1 alb_seq_se-d2 alb_seq_se-d4 alb_seq_abort

LBIST_RTL := $(RTL_COMMON) $(wildcard rtl/lbist/*.v rtl/lbist/*.vh) rtl/lbist/lbist.f \
	rtl/lbist/mcu.f rtl/lbist/pad.f
# Bench builds. The generated C++ is compiled at -O0 (LBIST_CXX_OPT): most bench runs take
# seconds and their builds are mostly gcc. The benches with long runs (the mcu top, OpenOCD, fault
# injection) keep Verilator's -Os for the code run every cycle and its runtime library
# (LBIST_FAST_CXX_OPT). Long generated functions are split so gcc's time stays linear. Benches that
# the tests run carry line, branch and cover-point counters (COV_FLAGS): make test writes the
# coverage that make coverage checks.
LBIST_CXX_OPT ?= -O0
LBIST_FAST_CXX_OPT ?= -Os
COV_FLAGS ?= --coverage-line --coverage-user dv/cov/alb_cov.vlt
cxx_opt = -MAKEFLAGS OPT_FAST=$(1) -MAKEFLAGS OPT_SLOW=$(LBIST_CXX_OPT) -MAKEFLAGS OPT_GLOBAL=$(1)
LBIST_BASE_FLAGS := $(SIM_FLAGS) -Irtl/lbist -Idv/lbist/top -Idv/lbist/checkers \
	--output-split-cfuncs 1000
LBIST_SIM_FLAGS := $(LBIST_BASE_FLAGS) $(COV_FLAGS) $(call cxx_opt,$(LBIST_CXX_OPT))
LBIST_FAST_FLAGS := $(LBIST_BASE_FLAGS) $(COV_FLAGS) $(call cxx_opt,$(LBIST_FAST_CXX_OPT))

# ---------------------------------------------------------------- simulation binaries
# The multiplier fixture (doc/lbist/fixture.rst).
FX_RTL := dv/lbist/fixture/alb_fx_scan_cell.v dv/lbist/fixture/alb_fx_mul.v \
	dv/lbist/fixture/alb_fx_top.v

# Bound checkers: compiled into every bench; binds to units a bench lacks are ignored.
CHECKERS := $(addprefix dv/common/checkers/,alb_tap_checker.sv alb_xing_checker.sv) \
	$(addprefix dv/lbist/checkers/,alb_seq_checker.sv alb_prpg_checker.sv alb_cmp_checker.sv \
	alb_cover.sv alb_binds.sv)
TB_TOP := dv/lbist/top/tb_alb_top.sv dv/lbist/top/alb_tb_chain.sv dv/lbist/top/alb_tb_icg.sv \
	$(CHECKERS)
TB_DEPS := $(LBIST_RTL) $(wildcard dv/common/jtag/*.svh dv/common/checkers/*.sv \
	dv/lbist/checkers/*.sv dv/lbist/top/*.sv dv/lbist/top/*.svh dv/common/tap/*.sv \
	dv/common/xing/*.sv dv/common/xing/*.v)

# Top benches: chain models and the multiplier fixture in one build, +fixture picks the fixture.
$(BUILD)/top_mcu/Vtb_alb_top: $(TB_DEPS) $(FX_RTL)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(LBIST_FAST_FLAGS) -DALB_CFG_MCU -Mdir $(BUILD)/top_mcu -f rtl/lbist/mcu.f \
	  $(FX_RTL) $(TB_TOP) --top-module tb_alb_top -o Vtb_alb_top

$(BUILD)/top_pad/Vtb_alb_top: $(TB_DEPS) $(FX_RTL)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(LBIST_SIM_FLAGS) -DALB_CFG_PAD -Mdir $(BUILD)/top_pad -f rtl/lbist/pad.f \
	  $(FX_RTL) $(TB_TOP) --top-module tb_alb_top -o Vtb_alb_top

$(BUILD)/top_one/Vtb_alb_top: $(TB_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(LBIST_SIM_FLAGS) -DALB_CFG_ONE -Mdir $(BUILD)/top_one -f rtl/lbist/pad.f $(TB_TOP) \
	  --top-module tb_alb_top -o Vtb_alb_top

# OpenOCD bench: remote_bitbang server in C over DPI, mcu top with chain models.
OCD_TB := dv/lbist/ocd/tb_alb_ocd.sv dv/lbist/top/alb_tb_chain.sv dv/lbist/top/alb_tb_icg.sv \
	dv/lbist/ocd/alb_rbb.c $(CHECKERS)

$(BUILD)/ocd_mcu/Vtb_alb_ocd: $(TB_DEPS) $(wildcard dv/lbist/ocd/*.sv dv/lbist/ocd/*.c)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(LBIST_FAST_FLAGS) -Mdir $(BUILD)/ocd_mcu -f rtl/lbist/mcu.f $(OCD_TB) \
	  --top-module tb_alb_ocd -o Vtb_alb_ocd

# Unit benches of the shared alb_tap (with the LBIST register map) and alb_xing (on the LBIST's
# widths, with a random-latency alb_sync model).
UNIT_FLAGS := $(LBIST_SIM_FLAGS) -Irtl/common -Wno-ZERODLY
TAP_SRC := rtl/common/alb_sync.v rtl/common/alb_rst_sync.v rtl/common/alb_tap.v \
	rtl/lbist/alb_lbist_regmap.v dv/common/tap/tb_alb_tap.sv $(CHECKERS)
XING_SRC := dv/common/xing/alb_sync_rand.v rtl/common/alb_rst_sync.v rtl/common/alb_xing.v \
	dv/common/xing/tb_alb_xing.sv $(CHECKERS)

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
FX_MCU := -GWIDTH=16 -GNUM_CHAINS=32 -GCHAIN_LEN=12 -GNUM_DOMAINS=4
FX_PAD := -GWIDTH=8 -GNUM_CHAINS=4 -GCHAIN_LEN=64 -GNUM_DOMAINS=1

define fx_bench
$$(BUILD)/fx_$(1)_$(2)/Vtb_fx_$(1): $$(FX_RTL) dv/lbist/fixture/tb_fx_$(1).sv dv/lbist/top/alb_tb_icg.sv
	@mkdir -p $$(BUILD)
	$$(VERILATOR) $$(LBIST_BASE_FLAGS) $$(call cxx_opt,$$(LBIST_CXX_OPT)) $(3) \
	  -Mdir $$(BUILD)/fx_$(1)_$(2) $$(FX_RTL) dv/lbist/top/alb_tb_icg.sv \
	  dv/lbist/fixture/tb_fx_$(1).sv --top-module tb_fx_$(1) -o Vtb_fx_$(1)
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
FAULT_SAMPLE := dv/tests/cases/lbist/fault/mcu_sample.txt
INJECT_TB := dv/lbist/fault/tb_alb_inject.sv dv/lbist/fixture/alb_fx_gates.v \
	dv/lbist/top/alb_tb_icg.sv $(CHECKERS)

$(FX_NETLIST_MCU): $(FX_RTL) dv/lbist/fixture/netlist.ys $(VENV)/.installed
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -c "import sys; sys.path.insert(0, 'dv/lbist/model'); \
	  import alb_fixture; alb_fixture.build_netlist('mcu')"
	touch $@

$(INJECT_DIR)/alb_fault_forces.svh: $(FX_NETLIST_MCU) $(FAULT_SAMPLE) dv/lbist/fault/alb_faults.py
	@mkdir -p $(INJECT_DIR)
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) dv/lbist/fault/alb_faults.py forces --config mcu \
	  --faults $(FAULT_SAMPLE) --out $@

$(INJECT_DIR)/Vtb_alb_inject: $(TB_DEPS) $(INJECT_TB) $(FX_NETLIST_MCU) $(INJECT_DIR)/alb_fault_forces.svh
	$(VERILATOR) $(LBIST_BASE_FLAGS) $(call cxx_opt,$(LBIST_FAST_CXX_OPT)) -I$(INJECT_DIR) \
	  -Mdir $(INJECT_DIR) -f rtl/lbist/mcu.f \
	  $(FX_NETLIST_MCU) $(INJECT_TB) --top-module tb_alb_inject -o Vtb_alb_inject

# OpenOCD bench on the 16x16 fixture.
$(BUILD)/ocd_mcu_fx/Vtb_alb_ocd: $(TB_DEPS) $(FX_RTL) $(wildcard dv/lbist/ocd/*.sv dv/lbist/ocd/*.c)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(LBIST_FAST_FLAGS) -DALB_FIXTURE -Mdir $(BUILD)/ocd_mcu_fx -f rtl/lbist/mcu.f \
	  $(FX_RTL) $(OCD_TB) --top-module tb_alb_ocd -o Vtb_alb_ocd

LBIST_SIMS := $(UNIT_SIMS) $(FX_SIMS) $(BUILD)/top_mcu/Vtb_alb_top $(BUILD)/top_pad/Vtb_alb_top \
	$(BUILD)/top_one/Vtb_alb_top $(BUILD)/ocd_mcu/Vtb_alb_ocd $(BUILD)/ocd_mcu_fx/Vtb_alb_ocd

sims: $(LBIST_SIMS)

# ---------------------------------------------------------------- test
# The shared units' benches (dv/common) and the LBIST's but for fault grading and the netlist, in
# groups that make runs side by side, each as soon as its benches are built: dv/common, the top
# cases, the chain cases (Verilator; Icarus), OpenOCD, and the rest of dv/lbist. Each group's
# simulations write their coverage to $(COV_DIR)/dat/<group>; the fixture netlists are built first,
# so that no two groups synthesize them at once.
.PHONY: test-lbist fault-lbist coverage-lbist mutants-lbist demo-lbist synth-lbist pnr-lbist
COV_DIR := $(BUILD)/cov
TOP_SIMS := $(BUILD)/top_mcu/Vtb_alb_top $(BUILD)/top_pad/Vtb_alb_top $(BUILD)/top_one/Vtb_alb_top
OCD_SIMS := $(BUILD)/ocd_mcu/Vtb_alb_ocd $(BUILD)/ocd_mcu_fx/Vtb_alb_ocd
COV_SIMS := $(UNIT_SIMS) $(TOP_SIMS) $(OCD_SIMS)
FX_NETLISTS := $(FX_NETLIST_MCU) $(BUILD)/fixture_pad/alb_fx_netlist.v

LBIST_TEST_GROUPS := common top chains chains_x4 ocd other
TEST_SIMS_common := $(UNIT_SIMS)
TEST_ARGS_common := dv/common
TEST_SIMS_top := $(TOP_SIMS)
TEST_ARGS_top := dv/lbist/top/test_top.py
TEST_SIMS_chains := $(TOP_SIMS)
TEST_ARGS_chains := dv/lbist/top/test_chains.py -k "not x4_"
TEST_SIMS_chains_x4 := $(TOP_SIMS)
TEST_ARGS_chains_x4 := dv/lbist/top/test_chains.py -k "x4_"
TEST_SIMS_ocd := $(OCD_SIMS)
TEST_ARGS_ocd := dv/lbist/ocd
TEST_SIMS_other := $(LBIST_SIMS)
TEST_ARGS_other := dv/lbist --ignore=dv/lbist/top/test_top.py --ignore=dv/lbist/top/test_chains.py \
	--ignore=dv/lbist/ocd --ignore=dv/lbist/fault --ignore=dv/lbist/netlist

# A bench binary the tests call is a wrapper that gives each run its own coverage file.
$(COV_SIMS:=.bin): %.bin: % dv/cov/alb_cov.py
	python3 dv/cov/alb_cov.py wrap $<

$(BUILD)/fixture_pad/alb_fx_netlist.v: $(FX_RTL) dv/lbist/fixture/netlist.ys $(VENV)/.installed
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -c "import sys; sys.path.insert(0, 'dv/lbist/model'); \
	  import alb_fixture; alb_fixture.build_netlist('pad')"
	touch $@

define test_group
test-lbist-$(1): $$(FX_NETLISTS) $$(TEST_SIMS_$(1)) \
		$$(addsuffix .bin,$$(filter $$(COV_SIMS),$$(TEST_SIMS_$(1)))) $$(VENV)/.installed
	rm -rf $$(COV_DIR)/dat/$(1) && mkdir -p $$(COV_DIR)/dat/$(1) $$(BUILD)/pytest
	ALB_BUILD=$$(abspath $$(BUILD)) ALB_COV_DIR=$$(abspath $$(COV_DIR))/dat/$(1) $$(PYTHON) -m pytest \
	  -q -p no:cacheprovider --basetemp=$$(abspath $$(BUILD))/pytest/$(1) $$(TEST_ARGS_$(1))
endef
$(foreach g,$(LBIST_TEST_GROUPS),$(eval $(call test_group,$(g))))

LBIST_TEST_TARGETS := $(addprefix test-lbist-,$(LBIST_TEST_GROUPS))
.PHONY: $(LBIST_TEST_TARGETS)
test: test-lbist
test-lbist: $(LBIST_TEST_TARGETS)

# Fault grading of the mcu fixture (minutes): kyupy coverage after 4,096 patterns, and the
# 200 sampled faults injected into the netlist under the RTL, against kyupy's verdicts; the two
# run side by side, the first needing only the netlist.
fault: fault-lbist
fault-lbist: fault-lbist-grading fault-lbist-injection
.PHONY: fault-lbist-grading fault-lbist-injection
fault-lbist-grading: $(FX_NETLISTS) $(VENV)/.installed
fault-lbist-injection: $(FX_NETLISTS) $(BUILD)/inject_mcu/Vtb_alb_inject $(VENV)/.installed
FAULT_TESTS_grading := dv/lbist/fault/test_fault_coverage.py
FAULT_TESTS_injection := dv/lbist/fault/test_fault_injection.py
fault-lbist-grading fault-lbist-injection: fault-lbist-%:
	@mkdir -p $(BUILD)/pytest
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -p no:cacheprovider \
	  --basetemp=$(abspath $(BUILD))/pytest/fault_$* $(FAULT_TESTS_$*)

# ---------------------------------------------------------------- coverage
# Line and branch coverage of rtl/ and the checkers' cover points, from what the test groups'
# simulations wrote (dv/cov/alb_cov.vlt keeps dv/ out): dv/cov/alb_cov.py merges the files and
# checks the figures. It runs the tests it needs; make check runs them once for both.
coverage: coverage-lbist
coverage-lbist: $(LBIST_TEST_TARGETS)
	python3 dv/cov/alb_cov.py report --build $(COV_DIR) --sims $(COV_SIMS) \
	  --groups $(LBIST_TEST_GROUPS) --exclusions dv/cov/exclusions.txt

# ---------------------------------------------------------------- mutants
# The planted one-line faults of dv/mutants/mutants.tsv, each applied to a copy of the tree under
# $(BUILD)/mutants/<id> and run against its test, MUTANT_JOBS at a time (doc/verification.rst).
# Mutant benches are built without coverage and at -O0 throughout; the unmutated baseline reuses
# the benches of $(BUILD), so it waits for the ones the table names (and for their wrappers).
MUTANT_JOBS ?= 4
MUTANT_BENCHES := $(BUILD)/top_pad/Vtb_alb_top $(BUILD)/tap_pad/Vtb_alb_tap \
	$(BUILD)/xing_pad/Vtb_alb_xing
mutants: mutants-lbist
mutants-lbist: $(VENV)/.installed $(MUTANT_BENCHES) $(addsuffix .bin,$(MUTANT_BENCHES))
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD)/mutants --venv $(abspath $(VENV)) \
	  --jobs $(MUTANT_JOBS) --reuse $(abspath $(BUILD))

# The user's view: the Tcl layer from OpenOCD against the mcu top with the 16x16 fixture on a good
# die, a stuck-at fault and a broken chain, as a transcript checked reply by reply against the model.
demo: demo-lbist
demo-lbist: $(BUILD)/ocd_mcu_fx/Vtb_alb_ocd $(VENV)/.installed
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) dv/lbist/ocd/alb_demo.py

# ---------------------------------------------------------------- synthesis and timing (outside CI)
synth: synth-lbist
synth-lbist: $(addprefix synth-lbist-,$(LBIST_CONFIGS))

LBIST_SYNTH := $(BUILD)/synth/lbist

synth-lbist-%: $(LBIST_RTL) syn/synth.tcl syn/sta.tcl syn/lbist/alb_lbist.sdc syn/sta_check.py
	@mkdir -p $(LBIST_SYNTH)
	ALB_BLOCK=lbist ALB_CFG=$* ALB_LIB=$(LIB_SLOW) ALB_OUT=$(LBIST_SYNTH) \
	  $(YOSYS) -q -l $(LBIST_SYNTH)/$*.yosys.log -c syn/synth.tcl
	for corner in slow fast; do \
	  lib=$(LIB_SLOW); [ $$corner = fast ] && lib=$(LIB_FAST); \
	  ALB_BLOCK=lbist ALB_CFG=$* ALB_LIB=$$lib ALB_NETLIST=$(LBIST_SYNTH)/$*.v \
	    ALB_REPORT=$(LBIST_SYNTH)/$*.$$corner.sta ALB_PLATFORM=$(PLATFORM) \
	    openroad -no_init -exit syn/sta.tcl > $(LBIST_SYNTH)/$*.$$corner.log || exit 1; \
	done
	@grep -E "Chip area" $(LBIST_SYNTH)/$*.stat
	python3 syn/sta_check.py --config lbist-$* \
	  $(foreach c,slow fast,--corner $(c) $(LBIST_SYNTH)/$*.$(c).sta $(LBIST_SYNTH)/$*.$(c).log)

# ---------------------------------------------------------------- layout (release, outside CI)
# The stock OpenROAD flow takes pad to a routed layout in $(BUILD)/pnr; the figures are checked
# from the flow's reports, then the routed netlist runs the Icarus checks of dv/lbist/netlist.
PNR_WORK := $(abspath $(BUILD))/pnr

pnr: pnr-lbist
pnr-lbist: $(VENV)/.installed
	@mkdir -p $(PNR_WORK)
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) \
	  DESIGN_CONFIG=$(abspath syn/lbist/pnr_config.mk) WORK_HOME=$(PNR_WORK) NUM_CORES=$(JOBS) finish
	$(PYTHON) syn/pnr/pnr_report.py --work $(PNR_WORK) --design alb_lbist_pad
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -s -p no:cacheprovider dv/lbist/netlist

# MBIST top bench over JTAG, one build per configuration, with the SRAM models and the bound
# checkers; the cases run on it are chosen at run time by the script.

MBIST_TOP_TB := dv/mbist/top/tb_alb_mbist_top.sv dv/mbist/top/alb_tb_mbist_mem.sv \
	dv/mbist/sram/alb_tb_sram.sv $(MBIST_CHECKERS) \
	$(addprefix dv/common/checkers/,alb_tap_checker.sv alb_xing_checker.sv)
MBIST_TOP_DEPS := $(MBIST_RTL) $(MBIST_TOP_TB) $(wildcard dv/mbist/top/*.svh dv/common/jtag/*.svh)

$(BUILD)/mbist_top_mcu/Vtb_alb_mbist_top $(BUILD)/mbist_top_pad/Vtb_alb_mbist_top: \
		$(BUILD)/mbist_top_%/Vtb_alb_mbist_top: $(MBIST_TOP_DEPS)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -Irtl/common -Idv/mbist/top -DALB_CFG_$(shell echo $* | tr a-z A-Z) \
	  -Mdir $(BUILD)/mbist_top_$* -f rtl/mbist/$*.f $(MBIST_TOP_TB) \
	  -Wno-ZERODLY --top-module tb_alb_mbist_top -o Vtb_alb_mbist_top

MBIST_SIMS += $(BUILD)/mbist_top_mcu/Vtb_alb_mbist_top $(BUILD)/mbist_top_pad/Vtb_alb_mbist_top

# The pad top in Icarus, four-state (Icarus takes no bind: the checkers run in Verilator only).
# Icarus reads a nested file list relative to the list, so the sources are taken from the lists.
IVERILOG ?= iverilog
MBIST_TOP_ICARUS_TB := dv/mbist/top/tb_alb_mbist_top.sv dv/mbist/top/alb_tb_mbist_mem.sv \
	dv/mbist/sram/alb_tb_sram.sv
MBIST_PAD_SOURCES := $(filter %.v,$(shell cat rtl/common/common.f rtl/mbist/mbist.f rtl/mbist/pad.f))

$(BUILD)/mbist_top_pad/tb_alb_mbist_top.vvp: $(MBIST_TOP_DEPS)
	@mkdir -p $(BUILD)/mbist_top_pad
	$(IVERILOG) -g2012 -DALB_CFG_PAD -Irtl/common -Irtl/mbist -Idv/common/jtag -Idv/mbist/top \
	  -s tb_alb_mbist_top -o $@ $(MBIST_PAD_SOURCES) $(MBIST_TOP_ICARUS_TB)

MBIST_SIMS += $(BUILD)/mbist_top_pad/tb_alb_mbist_top.vvp

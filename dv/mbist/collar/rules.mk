# Collar unit bench, with the SRAM model, at two of mcu's geometries (with mcu's maxima):
# sram1 is 4096 x 32, mux 8, 2 spare rows, 1 spare IO, read latency 2; sram3 is 256 x 16, mux 4,
# no spares, read latency 1. Verilator with the bound checkers; Icarus (four-state, no bind) too.

IVERILOG ?= iverilog
MBIST_COLLAR_CFGS := sram1 sram3
MBIST_COLLAR_TB := rtl/mbist/alb_mbist_collar.v dv/mbist/sram/alb_tb_sram.sv \
	dv/mbist/collar/tb_alb_mbist_collar.sv
MBIST_COLLAR_DEPS := $(MBIST_COLLAR_TB) rtl/mbist/alb_mbist_defs.vh rtl/common/alb_tap_defs.vh

$(foreach c,$(MBIST_COLLAR_CFGS),$(BUILD)/mbist_collar_$(c)/Vtb_alb_mbist_collar): \
		$(BUILD)/mbist_collar_%/Vtb_alb_mbist_collar: $(MBIST_COLLAR_DEPS) $(MBIST_CHECKERS)
	@mkdir -p $(BUILD)/mbist_collar_$*
	$(VERILATOR) $(SIM_FLAGS) -Irtl/common -Irtl/mbist -DALB_COLLAR_$(shell echo $* | tr a-z A-Z) \
	  -Mdir $(BUILD)/mbist_collar_$* $(MBIST_COLLAR_TB) $(MBIST_CHECKERS) \
	  --top-module tb_alb_mbist_collar -o Vtb_alb_mbist_collar

$(foreach c,$(MBIST_COLLAR_CFGS),$(BUILD)/mbist_collar_$(c)/tb_alb_mbist_collar.vvp): \
		$(BUILD)/mbist_collar_%/tb_alb_mbist_collar.vvp: $(MBIST_COLLAR_DEPS)
	@mkdir -p $(BUILD)/mbist_collar_$*
	$(IVERILOG) -g2012 -DALB_FOUR_STATE -DALB_COLLAR_$(shell echo $* | tr a-z A-Z) -Irtl/common \
	  -Irtl/mbist -s tb_alb_mbist_collar -o $@ $(MBIST_COLLAR_TB)

MBIST_SIMS += $(foreach c,$(MBIST_COLLAR_CFGS),$(BUILD)/mbist_collar_$(c)/Vtb_alb_mbist_collar \
	$(BUILD)/mbist_collar_$(c)/tb_alb_mbist_collar.vvp)

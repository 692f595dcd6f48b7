# SRAM model bench: Verilator (two-state, random initial state) and Icarus (four-state).

IVERILOG ?= iverilog
MBIST_SRAM_TB := dv/mbist/sram/alb_tb_sram.sv dv/mbist/sram/tb_alb_sram.sv

$(BUILD)/mbist_sram/Vtb_alb_sram: $(MBIST_SRAM_TB)
	@mkdir -p $(BUILD)/mbist_sram
	$(VERILATOR) $(SIM_FLAGS) -Mdir $(BUILD)/mbist_sram $(MBIST_SRAM_TB) --top-module tb_alb_sram \
	  -o Vtb_alb_sram

$(BUILD)/mbist_sram/tb_alb_sram.vvp: $(MBIST_SRAM_TB)
	@mkdir -p $(BUILD)/mbist_sram
	$(IVERILOG) -g2012 -DALB_FOUR_STATE -s tb_alb_sram -o $@ $(MBIST_SRAM_TB)

MBIST_SIMS += $(BUILD)/mbist_sram/Vtb_alb_sram $(BUILD)/mbist_sram/tb_alb_sram.vvp

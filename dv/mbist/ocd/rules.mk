# OpenOCD bench of the mcu top: the SRAM models, the bound checkers and the LBIST bench's
# remote_bitbang server (block-independent), on Verilator.

MBIST_OCD_TB := dv/mbist/ocd/tb_alb_mbist_ocd.sv dv/mbist/sram/alb_tb_sram.sv dv/lbist/ocd/alb_rbb.c \
	$(MBIST_CHECKERS)

$(BUILD)/mbist_ocd_mcu/Vtb_alb_mbist_ocd: $(MBIST_RTL) $(MBIST_OCD_TB)
	@mkdir -p $(BUILD)
	$(VERILATOR) $(SIM_FLAGS) -Irtl/common -Mdir $(BUILD)/mbist_ocd_mcu -f rtl/mbist/mcu.f \
	  $(MBIST_OCD_TB) --top-module tb_alb_mbist_ocd -o Vtb_alb_mbist_ocd

MBIST_SIMS += $(BUILD)/mbist_ocd_mcu/Vtb_alb_mbist_ocd

# MBIST synthesis and timing at sky130hd (outside CI): syn/synth.tcl and syn/sta.tcl on each
# configuration at the slow and fast corners, then the report check; included by mbist.mk.

MBIST_CONFIGS := mcu pad
MBIST_SYNTH := $(BUILD)/synth/mbist
MBIST_SYNTH_TARGETS := $(addprefix synth-mbist-,$(MBIST_CONFIGS))

.PHONY: synth-mbist $(MBIST_SYNTH_TARGETS)
synth: synth-mbist
synth-mbist: $(MBIST_SYNTH_TARGETS)

$(MBIST_SYNTH_TARGETS): synth-mbist-%: $(MBIST_RTL) syn/synth.tcl syn/sta.tcl \
  syn/mbist/alb_mbist.sdc syn/sta_check.py
	@mkdir -p $(MBIST_SYNTH)
	ALB_BLOCK=mbist ALB_CFG=$* ALB_LIB=$(LIB_SLOW) ALB_OUT=$(MBIST_SYNTH) \
	  $(YOSYS) -q -l $(MBIST_SYNTH)/$*.yosys.log -c syn/synth.tcl
	for corner in slow fast; do \
	  lib=$(LIB_SLOW); [ $$corner = fast ] && lib=$(LIB_FAST); \
	  ALB_BLOCK=mbist ALB_CFG=$* ALB_LIB=$$lib ALB_NETLIST=$(MBIST_SYNTH)/$*.v \
	    ALB_REPORT=$(MBIST_SYNTH)/$*.$$corner.sta ALB_PLATFORM=$(PLATFORM) \
	    openroad -no_init -exit syn/sta.tcl > $(MBIST_SYNTH)/$*.$$corner.log || exit 1; \
	done
	@grep -E "Chip area" $(MBIST_SYNTH)/$*.stat
	python3 syn/sta_check.py --config mbist-$* --functional \
	  $(foreach c,slow fast,--corner $(c) $(MBIST_SYNTH)/$*.$(c).sta $(MBIST_SYNTH)/$*.$(c).log)

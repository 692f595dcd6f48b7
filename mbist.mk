# Alphecca-MBIST: lint and elab pairs, bench builds (each dv/mbist area's rules.mk) and its tests.

LINT_TOPS += mbist-mcu mbist-pad
FORMAL_RUNS += alb_mbist_abort
MBIST_RTL := $(wildcard rtl/common/*.v rtl/common/*.vh rtl/common/*.f rtl/mbist/*.v rtl/mbist/*.vh \
	rtl/mbist/*.f)
MBIST_SIMS :=

include $(sort $(wildcard dv/mbist/*/rules.mk))
include syn/mbist/synth.mk

.PHONY: sims-mbist test-mbist
test: test-mbist
sims-mbist: $(MBIST_SIMS)

test-mbist: sims-mbist $(VENV)/.installed
	ALB_BUILD=$(abspath $(BUILD)) $(PYTHON) -m pytest -q -p no:cacheprovider dv/mbist

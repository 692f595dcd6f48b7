# OpenROAD flow configuration of alb_lbist_pad on sky130hd, at the slow and fast corners (make pnr).

ALB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = alb_lbist_pad
export DESIGN_NICKNAME = alb_lbist_pad
export PLATFORM = sky130hd

# The RTL itself, in the file lists' order, through the slang front end as in make synth.
ALB_FILE_LISTS := $(ALB_ROOT)/rtl/common/common.f $(ALB_ROOT)/rtl/lbist/lbist.f \
	$(ALB_ROOT)/rtl/lbist/pad.f
export VERILOG_FILES = $(addprefix $(ALB_ROOT)/,$(shell grep -h '^rtl/.*\.v$$' $(ALB_FILE_LISTS)))
export VERILOG_INCLUDE_DIRS = $(ALB_ROOT)/rtl/common $(ALB_ROOT)/rtl/lbist
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(ALB_ROOT)/syn/lbist/alb_lbist.sdc

# Without -noabc adders on sky130hd become slow ripple chains.
export SYNTH_ARGS = -noabc

# Sign-off corners; synthesis maps to the platform's typical library.
PDK_ROOT ?= /opt/pdk
ALB_HD_LIB := $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
export CORNERS = slow fast
export SLOW_LIB_FILES = $(ALB_HD_LIB)/sky130_fd_sc_hd__ss_100C_1v60.lib
export FAST_LIB_FILES = $(ALB_HD_LIB)/sky130_fd_sc_hd__ff_n40C_1v95.lib

export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55
# Hold repaired past 0: detailed routing moves it a little.
export HOLD_SLACK_MARGIN = 0.1

# Per-corner slack, routed nets and cells into reports/6_corners.rpt, read by make pnr.
export POST_FINAL_REPORT_TCL = $(ALB_ROOT)/syn/pnr/corners.tcl

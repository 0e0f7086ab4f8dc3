# BUILD
# SAL_BUILD picks source or receiver, and the netlist comes from make synth.
SAL_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
include $(SAL_SYN_DIR)/macros.mk

SAL_BUILD ?= source

# DESIGN
export PLATFORM = ihp-sg13g2
export DESIGN_NAME = sal_$(SAL_BUILD)_top
export DESIGN_NICKNAME = sal_$(SAL_BUILD)
export SAL_NETLIST ?= $(SAL_SYN_DIR)/../build/syn/$(SAL_BUILD)/$(DESIGN_NAME).v
export SYNTH_NETLIST_FILES = $(SAL_NETLIST)
export VERILOG_FILES = $(SAL_NETLIST)
export SDC_FILE = $(SAL_SYN_DIR)/sal.sdc

# CORNERS AND MACROS
export CORNERS = slow fast
export ADDITIONAL_LEFS = $(SAL_MACRO_LEFS)
export ADDITIONAL_SLOW_LIBS = $(SAL_MACRO_SLOW_LIBS)
export ADDITIONAL_TYP_LIBS = $(SAL_MACRO_TYP_LIBS)
export ADDITIONAL_FAST_LIBS = $(SAL_MACRO_FAST_LIBS)
export ADDITIONAL_GDS = $(SAL_MACRO_GDS)
export SAL_MACRO_CELLS = $(SAL_MACROS)

# FLOORPLAN
# At 55 % the receiver's macro placement leaves a Metal1 channel that the
# power grid cannot repair (PDN-0179), so the receiver takes 50 %.
export CORE_UTILIZATION ?= $(if $(filter receiver,$(SAL_BUILD)),50,55)
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO ?= 20 20
export PDN_TCL = $(SAL_SYN_DIR)/pdn.tcl

# TIMING
# The reset tree is built by placement, so its recovery and removal are timed
# from clock tree synthesis on.
export PRE_CTS_TCL = $(SAL_SYN_DIR)/reset_timing.tcl
export HOLD_SLACK_MARGIN ?= 0.2
export TNS_END_PERCENT ?= 100

# REPORTS
export POST_FINAL_REPORT_TCL = $(SAL_SYN_DIR)/corner_reports.tcl

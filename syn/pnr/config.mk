# OpenROAD flow design of one unit of bcf_top on ASAP7, the unit chosen by PNR_UNIT (make pnr)
PNR_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PNR_ROOT := $(abspath $(PNR_DIR)/../..)

ifeq ($(strip $(PNR_UNIT)),)
$(error PNR_UNIT names no unit)
endif
ifeq ($(wildcard $(PNR_NETLIST)),)
$(error PNR_NETLIST '$(PNR_NETLIST)' is not a file)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/unit.sdc
export ABC_CLOCK_PERIOD_IN_PS := $(shell sed -n 's/^set core_period \([0-9]*\)$$/\1/p' $(SDC_FILE))

# Slow and fast corners. The fakeram and fakeregfile macros come with one Liberty file each and no
# corner, so the same file times them at both corners.
PNR_MACROS := fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46
PNR_MACRO_LIBS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(PNR_MACRO_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(PNR_MACRO_LIBS)
export ADDITIONAL_LIBS = $(PNR_MACRO_LIBS)
export ADDITIONAL_LEFS = $(PNR_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
# The macros have no layout, only their abstracts
export GDS_ALLOW_EMPTY = fake.*

# Floorplans of the units, by DESIGN_NAME
include $(PNR_DIR)/units.mk

# Defaults for a unit of standard cells alone
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.55

# Repair aims a little past zero slack, because the extracted parasitics of the final report differ
# from the estimates that repair works with
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 15

# Worst slacks by corner and unrouted nets, read by the check of make pnr
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_checks.tcl

# The flow's timing and power reports after each stage add about an hour to the run of bcf_ing_buf,
# so only the final stage (do-6_report) writes them. Its metrics hold the cell counts and die area
# that the check reads.
export SKIP_REPORT_METRICS = $(if $(filter do-6_report,$(MAKECMDGOALS)),0,1)

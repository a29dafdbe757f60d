# Layout of every unit of the reduced build (BCF_PNR) by the OpenROAD flow on ASAP7
#   make pnr                            every unit, then the check of their reports
#   make pnr PNR_UNITS="regs link"      some units
PNR_UNITS ?= regs ing_seg link egr_credit ctl ing_sched voq_ctl spray egr_reasm egr_reord ing_buf
# Each run uses PNR_CORES threads and several GB, so one runs at a time unless the machine is free
PNR_JOBS ?= 1
PNR_CORES ?= 4
PNR_SYN := build/syn/pnr
PNR_OUT := build/pnr
PNR_CONFIG := syn/pnr/config.mk
PNR_INPUTS := $(PNR_CONFIG) syn/pnr/units.mk syn/pnr/macro_grid.tcl syn/pnr/clock_pin.tcl syn/pnr/final_checks.tcl $(SYN_SDC)
PNR_UNIT_GROUP = $(or $(firstword $(foreach group,$(SYN_GROUPS),$(if $(filter $(1),$(or $(SYN_UNITS_$(group)),$(group))),$(group)))),$(error no synthesis group holds unit $(1)))

.PHONY: pnr pnr-netlists

# The reduced netlists, from make synth SYN_CONFIG=pnr
pnr-netlists:
	$(MAKE) --no-print-directory SYN_CONFIG=pnr -j $(SYN_JOBS) \
	  $(sort $(foreach unit,$(PNR_UNITS),$(PNR_SYN)/netlist-$(call PNR_UNIT_GROUP,$(unit)).v))

# Each unit's module is taken out of its group's netlist under the plain name of the unit. The 12
# instances of bcf_link differ only in LINK_ID, so only the one of g_link[0] is laid out.
define PNR_UNIT_RULES
$(PNR_OUT)/$(1)/netlist.v: $(PNR_SYN)/netlist-$(call PNR_UNIT_GROUP,$(1)).v
	@mkdir -p $$(@D)
	module=$$$$(sed -n 's/^module \\\(bcf_$(1)\$$$$[^ (]*\).*/\1/p' $$< | grep -F -m 1 -e 'g_link[0].' -e 'bcf_$(1)$$$$bcf_top.u_'); \
	  test -n "$$$$module" || { echo "FAIL: no module of bcf_$(1) in $$<"; exit 1; }; \
	  TMPDIR=/tmp $(YOSYS) -q -p "read_verilog $$<; rename $$$$module bcf_$(1); select -module bcf_$(1); \
	    write_verilog -selected -noattr $$@"

$(PNR_OUT)/$(1)/flow.done: $(PNR_OUT)/$(1)/netlist.v $(PNR_INPUTS)
	@rm -f $$@
	env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) PNR_UNIT=bcf_$(1) PNR_NETLIST=$(CURDIR)/$$< \
	  WORK_HOME=$(CURDIR)/$(PNR_OUT)/$(1) NUM_CORES=$(PNR_CORES) finish > $(PNR_OUT)/$(1)/flow.log 2>&1 \
	  || { tail -n 20 $(PNR_OUT)/$(1)/flow.log; exit 1; }
	touch $$@
endef
$(foreach unit,$(PNR_UNITS),$(eval $(call PNR_UNIT_RULES,$(unit))))

# A unit whose flow stops is still listed, and fails the check. The gate-level checks then run on the
# whole reduced netlist, and each miss fails the target.
pnr: pnr-netlists
	status=0; $(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(PNR_UNITS:%=$(PNR_OUT)/%/flow.done) || status=1; \
	  $(PYTHON) syn/pnr/check.py $(PNR_OUT) $(PNR_UNITS) || status=1; \
	  $(MAKE) --no-print-directory SYN_CONFIG=pnr -j $(SYN_JOBS) $(PNR_SYN)/bcf_top.v || status=1; \
	  $(MAKE) --no-print-directory gate-reset || status=1; \
	  $(MAKE) --no-print-directory gate-test || status=1; \
	  exit $$status

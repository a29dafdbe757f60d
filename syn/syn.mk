# Synthesis and static timing of bcf_top on ASAP7 (Yosys, OpenROAD)
#   make synth                  full size
#   make synth SYN_CONFIG=pnr   the reduced build of make pnr (512 VOQs, 2,048 buffers)
OPENROAD ?= openroad
FLOW_HOME ?= /opt/orfs/flow
SYN_CONFIG ?= full
# Constraints of every unit, shared with make pnr. Mapping aims at their clk period.
SYN_SDC := syn/unit.sdc
SYN_PERIOD := $(shell sed -n 's/^set core_period \([0-9]*\)$$/\1/p' $(SYN_SDC))
# One round of delay-driven mapping and sizing. The stock flow's speed script repeats its mapping five
# times and takes longer than the rest of synthesis on the largest units.
SYN_ABC_SCRIPT ?= syn/abc_map.script

SYN_PLATFORM := $(FLOW_HOME)/platforms/asap7
SYN_OUT := build/syn/$(SYN_CONFIG)
SYN_LIB_DIR := build/syn/lib
SYN_DEFINES := $(if $(filter pnr,$(SYN_CONFIG)),-D BCF_PNR)
SYN_LISTS := rtl/common.f rtl/ing.f rtl/fab.f rtl/egr.f rtl/top.f
SYN_RTL := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f)

# Slow corner, regular threshold voltage
SYN_STD_GZ := $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(SYN_PLATFORM)/lib/NLDM/asap7sc7p5t_$(group)_RVT_SS_nldm_2*.lib.gz))
SYN_STD_LIBS := $(patsubst %.gz,$(SYN_LIB_DIR)/%,$(notdir $(SYN_STD_GZ)))
SYN_DFF_LIB := $(SYN_PLATFORM)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
SYN_MACROS := fakeram7_256x256 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46
SYN_MACRO_LIBS := $(SYN_MACROS:%=$(SYN_PLATFORM)/lib/NLDM/%.lib)

.PHONY: synth synth-netlist

$(SYN_LIB_DIR)/%.lib: $(SYN_PLATFORM)/lib/NLDM/%.lib.gz
	@mkdir -p $(@D)
	gunzip -c $< > $@

# Units are synthesized in groups, each run holding the others as black boxes. Most runs take 2 to 3 GB
# and bcf_egr_credit at full size over 5.6 GB, so the groups run side by side, one per core and per
# 5 GB of the memory free at the start.
ifeq ($(origin SYN_JOBS),undefined)
SYN_JOBS := $(shell awk -v cores=$$(nproc) '/^MemAvailable/ { jobs = int($$2 / 5242880); \
  if (jobs > cores) jobs = cores; print (jobs < 1 ? 1 : jobs) }' /proc/meminfo)
endif
# The longest runs first. bcf_link is the largest unit by instances, so its 12 instances run in four
# groups of three
SYN_GROUPS := egr_credit spray egr_reasm voq_ctl link0 link1 link2 link3 ing_sched egr_reord ing_buf ctl misc
SYN_UNITS_misc := regs ing_seg top
$(foreach group,0 1 2 3,$(eval SYN_UNITS_link$(group) := link))
SYN_LINKS_link0 := 0 1 2
SYN_LINKS_link1 := 3 4 5
SYN_LINKS_link2 := 6 7 8
SYN_LINKS_link3 := 9 10 11

$(SYN_OUT)/netlist-%.v: $(SYN_RTL) syn/synth.tcl $(SYN_ABC_SCRIPT) $(SYN_STD_LIBS)
	@mkdir -p $(@D)
	@test -n "$(SYN_STD_GZ)" || { echo "FAIL: no ASAP7 Liberty files under $(SYN_PLATFORM)"; exit 1; }
	@test -n "$(SYN_PERIOD)" || { echo "FAIL: no core_period in $(SYN_SDC)"; exit 1; }
	SYN_OUT=$(SYN_OUT) SYN_GROUP=$* SYN_UNITS="$(or $(SYN_UNITS_$*),$*)" SYN_LINKS="$(SYN_LINKS_$*)" SYN_DEFINES="$(SYN_DEFINES)" \
	  SYN_LISTS="$(SYN_LISTS)" SYN_PERIOD=$(SYN_PERIOD) SYN_LIBS="$(SYN_STD_LIBS) $(SYN_DFF_LIB)" \
	  SYN_DFF_LIB=$(SYN_DFF_LIB) SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	  SYN_ABC_SCRIPT=$(SYN_ABC_SCRIPT) TMPDIR=/tmp \
	  $(YOSYS) -q -l $(SYN_OUT)/yosys-$*.log -c syn/synth.tcl > /dev/null

$(SYN_OUT)/bcf_top.v: $(SYN_GROUPS:%=$(SYN_OUT)/netlist-%.v)
	cat $^ > $@

synth-netlist:
	$(MAKE) -j $(SYN_JOBS) $(SYN_OUT)/bcf_top.v

# Each unit is timed alone after repair_design, with its ports budgeted. The full top does not fit in
# the machine's memory as one OpenROAD design, and the glue of bcf_top is not timed.
SYN_STA_ENV = SYN_PLATFORM=$(SYN_PLATFORM) SYN_MACROS="$(SYN_MACROS)" SYN_SDC=$(SYN_SDC) \
  SYN_LIBS="$(SYN_STD_LIBS) $(SYN_DFF_LIB) $(SYN_MACRO_LIBS)"

$(SYN_OUT)/sta-%.done: $(SYN_OUT)/netlist-%.v syn/unit_sta.tcl $(SYN_SDC)
	@rm -f $(SYN_OUT)/sta-$*-*.log
	index=0; for module in $$(sed -n 's/^module \\\?\([^ (]*\).*/\1/p' $< | grep -v '^bcf_top$$'); do \
	  index=$$((index + 1)); \
	  echo "module $$module" > $(SYN_OUT)/sta-$*-$$index.log; \
	  $(SYN_STA_ENV) SYN_NETLIST=$< SYN_MODULE="$$module" SYN_REPAIRED=$(SYN_OUT)/repaired-$*-$$index.v \
	    $(OPENROAD) -no_init -no_splash -exit syn/unit_sta.tcl >> $(SYN_OUT)/sta-$*-$$index.log 2>&1 \
	    || { tail -n 20 $(SYN_OUT)/sta-$*-$$index.log; exit 1; }; \
	done
	touch $@

synth: synth-netlist syn/unit_sta.tcl syn/summary.py
	$(MAKE) -j $(SYN_JOBS) $(SYN_GROUPS:%=$(SYN_OUT)/sta-%.done)
	$(PYTHON) syn/summary.py $(SYN_OUT) "$(SYN_GROUPS)" make synth SYN_CONFIG=$(SYN_CONFIG)

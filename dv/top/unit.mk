# bcf_top registers, interrupts, table access and resets
TOP_BUILD := build/top
TOP_LISTS := -f rtl/common.f -f rtl/ing.f -f rtl/fab.f -f rtl/egr.f -f rtl/top.f
TOP_TB := dv/top/tb_top_pkg.sv dv/top/tb_top_apb.sv dv/top/tb_top_link.sv dv/top/tb_top_stream.sv \
	dv/top/tb_top.sv dv/top/tb_top_errors.cpp dv/top/tb_top_header.cpp

# Directed runs of one case each, after power-up and NODE_CFG (test-top-<name> runs +test=<name>
# with dashes for underscores)
TOP_DIRECTED := mode-flush

.PHONY: test-top top-build $(addprefix test-top-,$(TOP_DIRECTED))
TESTS += test-top
# The mode change with a flush, which the RTL does not finish yet
KNOWN_ISSUE_TESTS += $(addprefix test-top-,$(TOP_DIRECTED))
UNIT_TOPS += bcf_regs bcf_top

# The reduced build (512 VOQs, 2,048 buffers) keeps the run short
$(TOP_BUILD)/Vtb_top: $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f) $(TOP_TB) include/bcf_regs.h
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --timescale 1ns/1ps --no-sched-zero-delay -DBCF_PNR $(TOP_LISTS) $(TOP_TB) \
	  --top-module tb_top -CFLAGS -I$(CURDIR)/include \
	  --Mdir $(TOP_BUILD) -o Vtb_top

# The runs share one build and may start together, so the build is taken under a lock and a second
# make finds it done
top-build:
	@mkdir -p build
	flock build/top.lock $(MAKE) --no-print-directory $(TOP_BUILD)/Vtb_top

# Design assertions are counted rather than fatal, so that one run reports every failure
test-top: top-build
	$(TOP_BUILD)/Vtb_top $(RUN_FLAGS) +verilator+seed+11 +verilator+error+limit+2000 $(call cover_file,top)
COVERAGE_RUNS += top

$(addprefix test-top-,$(TOP_DIRECTED)): test-top-%: top-build
	$(TOP_BUILD)/Vtb_top $(RUN_FLAGS) +verilator+seed+11 +verilator+error+limit+2000 +test=$(subst -,_,$*)

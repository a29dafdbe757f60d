# Top-level tests of bcf_top: one small top per concern over the same drivers and monitors, each on
# the reduced build (512 VOQs, 2,048 buffers)
TOP_BUILD := build/top
TOP_LISTS := -f rtl/common.f -f rtl/ing.f -f rtl/fab.f -f rtl/egr.f -f rtl/top.f
TOP_BENCH := dv/top/tb_top_pkg.sv dv/top/tb_top_apb.sv dv/top/tb_top_core.sv dv/top/tb_top_access.sv \
	dv/top/tb_top_link.sv dv/top/tb_top_stream.sv dv/top/tb_top_remote.sv
TOP_CPP := dv/top/tb_top_errors.cpp dv/top/tb_top_header.cpp
TOP_DEPS := $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f) $(TOP_BENCH) $(TOP_CPP) dv/top/tb_top_bench.svh \
	include/bcf_regs.h

# map: the register map, the header and table access. reset: each reset alone under traffic. irq:
# interrupt causes and the pin. mode: mode changes, late credit, restarts of a remote adapter,
# multicast, malformed messages and the other received control message forms, one case per run.
TOP_NAMES := map reset irq mode
TOP_SINGLE := map reset irq

# Cases of the mode top (test-top-<case> runs +test=<case> with dashes for underscores)
TOP_MODE_PASS := mode-flush mode-link-mask mode-classes mode-credit reorder-timeout restart-credit mcast \
	flushed-credit mode-mesh restart-counts flush-job-credit mcast-class-rate malformed-status \
	message-forms
# Known issues: a grant with a reserved bit set is counted as malformed and dropped instead of taken,
# and a grant for a disabled VOQ counts in ING:0201 without raising IRQ_DROP
TOP_MODE_KNOWN := grant-reserved disabled-grant
TOP_MODE_CASES := $(TOP_MODE_PASS) $(TOP_MODE_KNOWN)

# Split functions and lighter optimization keep the C++ compile short, since the runs are short.
# TOP_BUILD_JOBS=1 compiles on one core, for timing a build. The tops have no mutants, so they keep
# Verilator's default of one group of files per build job (--output-groups -1).
TOP_BUILD_JOBS ?=
TOP_VFLAGS = $(VSIM_FLAGS) $(if $(TOP_BUILD_JOBS),--build-jobs $(TOP_BUILD_JOBS)) --timescale 1ns/1ps \
	--no-sched-zero-delay -DBCF_PNR +incdir+dv/top --output-split-cfuncs 2000 --output-groups -1 \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: test-top $(addprefix top-build-,$(TOP_NAMES)) $(addprefix test-top-,$(TOP_SINGLE) $(TOP_MODE_CASES))
TESTS += $(addprefix test-top-,$(TOP_SINGLE) $(TOP_MODE_PASS))
KNOWN_ISSUE_TESTS += $(addprefix test-top-,$(TOP_MODE_KNOWN))
UNIT_TOPS += bcf_regs bcf_top

# Coverage data of the runs that CI counts
COVERAGE_RUNS += $(addprefix top-,$(TOP_SINGLE) $(TOP_MODE_PASS))

# CI builds each top once, and its runs wait for that build
CI_BUILDS += $(addprefix top-build-,$(TOP_NAMES))
$(foreach name,$(TOP_SINGLE),$(eval CI_AFTER_test-top-$(name) := top-build-$(name)))
$(foreach case,$(TOP_MODE_CASES),$(eval CI_AFTER_test-top-$(case) := top-build-mode))

$(TOP_BUILD)/%/Vtb_top: dv/top/tb_top_%.sv $(TOP_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(TOP_LISTS) $(TOP_BENCH) $< $(TOP_CPP) --top-module tb_top_$* \
	  -CFLAGS -I$(CURDIR)/include --Mdir $(@D) -o Vtb_top

# Runs of one top may start together, so its build is taken under a lock and a second make finds it
# done
$(addprefix top-build-,$(TOP_NAMES)): top-build-%:
	@mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/$*.lock $(MAKE) --no-print-directory $(TOP_BUILD)/$*/Vtb_top

# A run passes only when it prints PASS and exits 0. Design assertions are counted rather than
# fatal, so that one run reports every failure.
top_run = set -o pipefail; $(TOP_BUILD)/$(1)/Vtb_top $(RUN_FLAGS) +verilator+seed+11 \
	+verilator+error+limit+2000 $(2) $(call cover_file,top-$(3)) 2>&1 | tee $(TOP_BUILD)/$(3).log && grep -qx PASS $(TOP_BUILD)/$(3).log

$(addprefix test-top-,$(TOP_SINGLE)): test-top-%: top-build-%
	$(call top_run,$*,,$*)

$(addprefix test-top-,$(TOP_MODE_CASES)): test-top-%: top-build-mode
	$(call top_run,mode,+test=$(subst -,_,$*),$*)

# The top-level runs that CI counts, for use by hand and the mutants of bcf_regs and bcf_top
test-top: $(addprefix test-top-,$(TOP_SINGLE) $(TOP_MODE_PASS))

# Bebhionn-CF build and check targets

SHELL := /bin/bash

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

# Every simulation build carries line, branch and user cover points, and every run that make test makes
# writes its own data file (cover_file), which make coverage merges
COVERAGE_FLAGS ?= --coverage-line --coverage-user
COVERAGE_DIR := build/coverage
COVERAGE_RUNS :=
cover_file = +verilator+coverage+file+$(COVERAGE_DIR)/$(1).dat
$(shell mkdir -p $(COVERAGE_DIR))

# Each split file is compiled alone (--output-groups 0) rather than concatenated into one group per
# core, so that a mutant's copy recompiles only the files its line changes.
VSIM_FLAGS ?= --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j 0 -O2 --output-split 20000 \
  --output-groups 0 $(COVERAGE_FLAGS)
RUN_FLAGS ?= +verilator+rand+reset+2
COMMON_F ?= -f rtl/common.f

# File lists for a unit top linted or elaborated alone
UNIT_LISTS := -f rtl/common.f $(foreach list,ing fab egr top,$(if $(wildcard rtl/$(list).f),-f rtl/$(list).f))
# Unit tops that the unit makefiles name, for lint-<top> and elab-<top>
UNIT_TOPS ?=

TESTS :=
KNOWN_ISSUE_TESTS :=
CI_BUILDS :=
MUTANT_UNITS :=

-include $(sort $(wildcard dv/*/unit.mk))
-include dv/tb/tb.mk
-include model/model.mk
include syn/syn.mk
include syn/pnr.mk

.PHONY: all lint elab test coverage checks mutants clean prebuild lint-bcf_pkg lint-top-full lint-top-pnr lint-ram-macros elab-top-full elab-top-pnr

all: lint test elab

# Lint: Verilator -Wall and slang on the package and on both shipped builds of bcf_top, which
# instantiates every module of the file lists. The RAM wrappers are also linted with their macros.
TOP_LISTS := -f rtl/common.f -f rtl/ing.f -f rtl/fab.f -f rtl/egr.f -f rtl/top.f
RAM_MODELS := $(wildcard syn/models/*.sv)

lint: lint-bcf_pkg lint-top-full lint-top-pnr lint-ram-macros

lint-bcf_pkg:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt rtl/bcf_pkg.sv
	$(SLANG) -q rtl/bcf_pkg.sv --ignore-unknown-modules

lint-top-full:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt $(TOP_LISTS) --top-module bcf_top
	$(SLANG) -q $(TOP_LISTS) --top bcf_top

lint-top-pnr:
	$(VERILATOR) --lint-only -Wall -DBCF_PNR rtl/lint.vlt $(TOP_LISTS) --top-module bcf_top
	$(SLANG) -q -DBCF_PNR $(TOP_LISTS) --top bcf_top

lint-ram-macros:
	$(VERILATOR) --lint-only -Wall -GMACRO=1 rtl/lint.vlt -f rtl/common.f $(RAM_MODELS) --top-module bcf_ram_sp
	$(VERILATOR) --lint-only -Wall -GMACRO=1 rtl/lint.vlt -f rtl/common.f $(RAM_MODELS) --top-module bcf_ram_1r1w
	$(SLANG) -q -DBCF_RAM_MACROS $(TOP_LISTS) $(RAM_MODELS) --top bcf_top

# A single unit top, for use by hand
lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt $(UNIT_LISTS) --top-module $*
	$(SLANG) -q $(UNIT_LISTS) --top $*

# Elab: Yosys reads the whole design, and finds no latch, combinational loop, undriven or multiply
# driven net. The full build is read once with its hierarchy kept, which checks every module at full
# size. Loops that cross module boundaries are found in the flat reduced build, which differs from the
# full build only in table depths.
ELAB_CHECK := check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
ELAB_JOBS ?= 2

elab:
	$(MAKE) --no-print-directory -j $(ELAB_JOBS) elab-top-full elab-top-pnr

ELAB_FULL_READ := read_slang -D SYNTHESIS --best-effort-hierarchy $(TOP_LISTS) --top bcf_top
ELAB_PNR_READ := read_slang -D SYNTHESIS -D BCF_PNR $(TOP_LISTS) --top bcf_top

elab-top-full:
	@mkdir -p build/elab
	TMPDIR=/tmp $(YOSYS) -q -l build/elab/top-full.log -p '$(ELAB_FULL_READ); hierarchy -top bcf_top; proc; $(ELAB_CHECK)'

elab-top-pnr:
	@mkdir -p build/elab
	TMPDIR=/tmp $(YOSYS) -q -l build/elab/top-pnr.log -p '$(ELAB_PNR_READ); hierarchy -top bcf_top; proc; flatten; $(ELAB_CHECK)'

# A single unit top, for use by hand
elab-%:
	@mkdir -p build/elab
	TMPDIR=/tmp $(YOSYS) -q -l build/elab/$*.log -p 'read_slang -D SYNTHESIS $(UNIT_LISTS) --top $*; hierarchy -top $*; proc; flatten; $(ELAB_CHECK)'

test: $(TESTS)

# Coverage of the RTL over the runs of make test, which must have run first; a missing data file fails.
# Exclusions and the test plan's cover points are listed in dv/coverage.
coverage:
	$(PYTHON) dv/coverage/report.py $(foreach run,$(COVERAGE_RUNS),$(COVERAGE_DIR)/$(run).dat)

# Shared objects that several checks link, built once before they run side by side
prebuild: $(MODEL_LIB)

# One build of the harness with the Verilated top, which every run on the RTL top shares. Where the
# harness has no model-only build, the runs on the model share it too.
ifndef TB_MODEL_BIN
.PHONY: tb-build-rtl
tb-build-rtl: obj/bcf_tb
CI_HARNESS_RUNS := tb-%
else
CI_HARNESS_RUNS := tb-%-rtl
endif

# List of CI checks, one make target a line, the longest chains first: the proofs, then the builds
# that many runs wait for. The mutant runner comes after the first top build. It takes a test's
# unmutated verdict from that test's own check and starts the test's rows once the check has passed, so
# their copies find the check's objects in ccache. A check written name@other starts after the other
# check and reuses what it built; known issues are written known:name. Runs on the RTL top wait for the
# harness build, and a variant of a test (test-x-name) for that test's build. A unit makefile lists its
# build checks in CI_BUILDS and names the build of a test in CI_AFTER_<test>.
ci_after = $(firstword $(CI_AFTER_$(1)) $(if $(filter $(CI_HARNESS_RUNS),$(1)),tb-build-rtl) \
  $(foreach test,$(TESTS) $(KNOWN_ISSUE_TESTS),$(if $(filter $(test)-%,$(1)),$(test))))
ci_check = $(1)$(if $(call ci_after,$(1)),@$(call ci_after,$(1)))
CI_FIRST := tb-smoke-rtl test-egr_credit test-egr_reasm test-egr_reord
# make coverage misses cover points of the test plan (the README's known issues), so CI runs it as a
# known issue until they are hit
COVERAGE_CHECK := known:coverage
comma := ,
empty :=
space := $(empty) $(empty)
checks:
	@$(if $(strip $(FORMAL_PROOFS)),echo formal)
	@echo tb-build-rtl
	@$(foreach build,$(firstword $(CI_BUILDS)),echo $(build);)
	@$(if $(strip $(MUTANT_UNITS)),echo mutants)
	@$(foreach build,$(wordlist 2,$(words $(CI_BUILDS)),$(CI_BUILDS)),echo $(build);)
	@echo elab
	@echo $(COVERAGE_CHECK)@$(subst $(space),$(comma),$(strip $(TESTS)))
	@$(foreach t,$(filter test-top,$(TESTS)),echo $(t);)
	@$(foreach t,$(filter $(CI_FIRST),$(TESTS)) $(filter-out $(CI_FIRST) test-top,$(TESTS)),echo $(call ci_check,$(t));)
	@echo lint
	@$(foreach t,$(filter-out test-top,$(KNOWN_ISSUE_TESTS)),echo known:$(call ci_check,$(t));)
	@$(foreach p,$(FORMAL_KNOWN_ISSUES),echo known:formal-$(p);)

# Mutants: the committed table in dv/mutants/mutants.tsv, applied to copies
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(MUTANT_UNITS)

mutants-%:
	$(PYTHON) dv/mutants/run_mutants.py $*

clean:
	rm -rf build obj

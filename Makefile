# Bebhionn-CF build and check targets

SHELL := /bin/bash

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3

VSIM_FLAGS ?= --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j 0 -O2 --output-split 20000
RUN_FLAGS ?= +verilator+rand+reset+2
COMMON_F ?= -f rtl/common.f

# Unit tops checked by lint and elab, with the file lists they need
UNIT_LISTS := -f rtl/common.f $(foreach list,ing fab egr top,$(if $(wildcard rtl/$(list).f),-f rtl/$(list).f))
UNIT_TOPS ?=

TESTS :=
KNOWN_ISSUE_TESTS :=
MUTANT_UNITS :=

-include $(sort $(wildcard dv/*/unit.mk))
-include dv/tb/tb.mk
-include model/model.mk
include syn/syn.mk

.PHONY: all lint elab test checks mutants clean prebuild

all: lint test elab

# Lint: Verilator -Wall and slang on every unit top and the package
lint: $(addprefix lint-,$(UNIT_TOPS) bcf_pkg)

lint-bcf_pkg:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt rtl/bcf_pkg.sv
	$(SLANG) -q rtl/bcf_pkg.sv --ignore-unknown-modules

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt $(UNIT_LISTS) --top-module $*
	$(SLANG) -q $(UNIT_LISTS) --top $*

# Elab: Yosys reads each unit top, no latch, loop, undriven or multiply driven net
elab: $(addprefix elab-,$(UNIT_TOPS))

elab-%:
	@mkdir -p build/elab
	TMPDIR=/tmp $(YOSYS) -q -l build/elab/$*.log -p 'read_slang -D SYNTHESIS $(UNIT_LISTS) --top $*; hierarchy -top $*; proc; flatten; check -assert; select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr'

test: $(TESTS)

# Shared objects that several checks link, built once before they run side by side
prebuild: $(MODEL_LIB)

# List of CI checks, one make target a line
checks:
	@echo lint
	@echo elab
	@for t in $(TESTS); do echo $$t; done
	@for t in $(KNOWN_ISSUE_TESTS); do echo known:$$t; done
	@$(if $(strip $(MUTANT_UNITS)),echo mutants)

# Mutants: the committed table in dv/mutants/mutants.tsv, applied to copies
mutants:
	$(PYTHON) dv/mutants/run_mutants.py $(MUTANT_UNITS)

mutants-%:
	$(PYTHON) dv/mutants/run_mutants.py $*

clean:
	rm -rf build obj

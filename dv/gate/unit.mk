# Gate-level checks of the reduced build's synthesized netlist

IVERILOG ?= iverilog
VVP ?= vvp
FLOW_HOME ?= /opt/orfs/flow
GATE_NETLIST ?= build/syn/pnr/bcf_top.v
GATE_BUILD := build/gate
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL_NAMES := asap7sc7p5t_AO_RVT_TT_201020 asap7sc7p5t_INVBUF_RVT_TT_201020 \
	asap7sc7p5t_OA_RVT_TT_201020 asap7sc7p5t_SEQ_RVT_TT_220101 asap7sc7p5t_SIMPLE_RVT_TT_201020 empty
GATE_CELL_MODELS = $(GATE_CELL_NAMES:%=$(GATE_CELL_DIR)/%.v)
GATE_RAM_MODELS = $(SYN_MACROS:%=syn/models/%.sv)
GATE_CELLS := $(GATE_BUILD)/cells.v
GATE_THREADS ?= 4

# Wall time and peak memory of each step, where GNU time is installed
GATE_TIME = $(if $(wildcard /usr/bin/time),/usr/bin/time -f '%e s and %M kB' -o $(GATE_BUILD)/$(1).time)
gate_time_text = $$(cat $(GATE_BUILD)/$(1).time 2>/dev/null | tail -n 1)

.PHONY: gate-reset gate-test

# Every input must be there, or the check fails with its name
define gate_inputs
mkdir -p $(GATE_BUILD); \
for file in $(GATE_NETLIST) $(GATE_CELL_MODELS) $(GATE_RAM_MODELS); do \
  test -s $$file || { echo "$(1): FAIL: $$file is missing (the netlist comes from make synth SYN_CONFIG=pnr)"; exit 1; }; \
done; \
grep -q '^module bcf_top' $(GATE_NETLIST) || { echo "$(1): FAIL: no module bcf_top in $(GATE_NETLIST)"; exit 1; }
endef

# The cell models lose their specify blocks and the gates that only fed them, which are empty at
# zero delay. Each cell instance of the netlist is then replaced by its model's gates and UDPs, which
# Icarus compiles in a fraction of the memory that a few million cell scopes take.
GATE_INLINED := $(GATE_BUILD)/netlist.v
define gate_prepare
$(PYTHON) dv/gate/strip_cells.py $(GATE_CELLS) $(GATE_CELL_MODELS) \
  || { echo "$(1): FAIL: the cell models could not be stripped"; exit 1; }; \
$(call GATE_TIME,inline) $(PYTHON) dv/gate/inline_cells.py $(GATE_CELLS) $(GATE_NETLIST) $(GATE_INLINED) \
  || { echo "$(1): FAIL: the netlist's cells could not be replaced by their models"; exit 1; }
endef

# A width mismatch at a port of bcf_top only warns in Icarus, so it fails here
gate-reset:
	@$(call gate_inputs,gate-reset)
	@$(call gate_prepare,gate-reset)
	@echo "gate-reset: compiling $(GATE_NETLIST), cells inlined in $(call gate_time_text,inline)"
	@$(call GATE_TIME,reset-compile) $(IVERILOG) -g2012 -s tb_gate_reset -o $(GATE_BUILD)/reset.vvp dv/gate/tb_gate_reset.sv \
	  $(GATE_INLINED) $(GATE_CELLS) $(GATE_RAM_MODELS) > $(GATE_BUILD)/reset-compile.log 2>&1 \
	  || { tail -n 20 $(GATE_BUILD)/reset-compile.log; echo "gate-reset: FAIL: Icarus could not compile the netlist, see $(GATE_BUILD)/reset-compile.log"; exit 1; }
	@! grep -i 'port .*expects\|padding\|unknown module\|error' $(GATE_BUILD)/reset-compile.log \
	  || { echo "gate-reset: FAIL: port or module mismatch, see $(GATE_BUILD)/reset-compile.log"; exit 1; }
	@echo "gate-reset: compiled in $(call gate_time_text,reset-compile)"
	@set -o pipefail; $(call GATE_TIME,reset-run) $(VVP) -n $(GATE_BUILD)/reset.vvp 2>&1 | tee $(GATE_BUILD)/reset.log \
	  | grep -v '^gate-reset:' || true
	@grep -q '^gate-reset: PASS' $(GATE_BUILD)/reset.log \
	  && echo "$$(grep -m1 '^gate-reset: PASS' $(GATE_BUILD)/reset.log) (run $(call gate_time_text,reset-run))" \
	  || { echo "$$(grep -m1 '^gate-reset: FAIL' $(GATE_BUILD)/reset.log || echo 'gate-reset: FAIL: the run ended without a verdict') (run $(call gate_time_text,reset-run))"; exit 1; }

# The SV testbench of dv/top around the netlist instead of the RTL. Verilator takes only the netlist,
# the cell and RAM models and the package, so no RTL module enters the build.
GATE_TEST_BENCH = rtl/bcf_pkg.sv $(TOP_BENCH) dv/top/tb_top_gate.sv $(TOP_CPP)
GATE_VFLAGS := --binary --timing --x-assign unique --x-initial unique -Wno-fatal -Wno-SPECIFYIGN \
	-Wno-style -j $(GATE_THREADS) --build-jobs $(GATE_THREADS) --timescale 1ns/1ps \
	--no-sched-zero-delay -DBCF_PNR +incdir+dv/top -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

gate-test:
	@$(call gate_inputs,gate-test)
	@$(call gate_prepare,gate-test)
	@echo "gate-test: building $(GATE_NETLIST) with the top-level testbench, cells inlined in $(call gate_time_text,inline)"
	@rm -rf $(GATE_BUILD)/test
	@$(call GATE_TIME,test-build) $(VERILATOR) $(GATE_VFLAGS) $(GATE_TEST_BENCH) $(GATE_INLINED) $(GATE_CELLS) \
	  $(GATE_RAM_MODELS) --top-module tb_top_gate -CFLAGS -I$(CURDIR)/include --Mdir $(GATE_BUILD)/test \
	  -o Vtb_top_gate > $(GATE_BUILD)/test-build.log 2>&1 \
	  || { grep '^%Error' $(GATE_BUILD)/test-build.log | head -n 20; echo "gate-test: FAIL: Verilator could not build the netlist, see $(GATE_BUILD)/test-build.log (build $(call gate_time_text,test-build))"; exit 1; }
	@! grep -E '^%Warning-(WIDTH[A-Z]*|PINMISSING).*([Pp]ort connection|[Pp]in)' $(GATE_BUILD)/test-build.log \
	  || { echo "gate-test: FAIL: a port of the netlist's bcf_top does not match the testbench"; exit 1; }
	@echo "gate-test: built in $(call gate_time_text,test-build)"
	@set -o pipefail; $(call GATE_TIME,test-run) $(GATE_BUILD)/test/Vtb_top_gate $(RUN_FLAGS) +verilator+seed+11 \
	  +verilator+error+limit+2000 > $(GATE_BUILD)/test.log 2>&1 || true
	@tail -n 5 $(GATE_BUILD)/test.log
	@grep -qx PASS $(GATE_BUILD)/test.log \
	  && echo "gate-test: PASS, the short top-level test on the netlist (run $(call gate_time_text,test-run))" \
	  || { reason=$$(grep -m1 '^FAIL: ' $(GATE_BUILD)/test.log | sed 's/^FAIL: //'); \
	       echo "gate-test: FAIL: $${reason:-the run ended without PASS} (run $(call gate_time_text,test-run))"; exit 1; }

# bcf_egr_reasm focused test, fed through bcf_egr_reord
EGR_REASM_BUILD := build/egr_reasm

.PHONY: test-egr_reasm
TESTS += test-egr_reasm
UNIT_TOPS += bcf_egr_reasm

$(EGR_REASM_BUILD)/Vtb_egr_reasm: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) rtl/egr.f $(wildcard rtl/egr/*.sv) \
  dv/egr_reasm/tb_egr_reasm.sv
	@mkdir -p $(EGR_REASM_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) -f rtl/egr.f dv/egr_reasm/tb_egr_reasm.sv \
	  --top-module tb_egr_reasm --Mdir $(EGR_REASM_BUILD) -o Vtb_egr_reasm

test-egr_reasm: $(EGR_REASM_BUILD)/Vtb_egr_reasm
	$(EGR_REASM_BUILD)/Vtb_egr_reasm $(RUN_FLAGS) +verilator+seed+5 +seed=5 $(call cover_file,egr_reasm)
COVERAGE_RUNS += egr_reasm

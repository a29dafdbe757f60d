# bcf_egr_reord unit test
EGR_REORD_BUILD := build/egr_reord

.PHONY: test-egr_reord
TESTS += test-egr_reord
UNIT_TOPS += bcf_egr_reord

$(EGR_REORD_BUILD)/Vtb_egr_reord: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) rtl/egr.f $(wildcard rtl/egr/*.sv) \
  dv/egr_reord/tb_egr_reord.sv
	@mkdir -p $(EGR_REORD_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) -f rtl/egr.f dv/egr_reord/tb_egr_reord.sv \
	  --top-module tb_egr_reord --Mdir $(EGR_REORD_BUILD) -o Vtb_egr_reord

test-egr_reord: $(EGR_REORD_BUILD)/Vtb_egr_reord
	$(EGR_REORD_BUILD)/Vtb_egr_reord $(RUN_FLAGS) +verilator+seed+11 +seed=11 $(call cover_file,egr_reord)
COVERAGE_RUNS += egr_reord
MUTANT_UNITS += egr_reord

# The link cut alone at seed 1, a known issue: one skip still comes 65 cycles after the oldest waiting
# cell has waited the timeout, one cycle over the bound
.PHONY: test-egr_reord-cut
KNOWN_ISSUE_TESTS += test-egr_reord-cut
test-egr_reord-cut: $(EGR_REORD_BUILD)/Vtb_egr_reord
	$(EGR_REORD_BUILD)/Vtb_egr_reord $(RUN_FLAGS) +verilator+seed+1 +seed=1 +test=cut $(call cover_file,egr_reord-cut)

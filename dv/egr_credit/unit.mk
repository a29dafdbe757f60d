# bcf_egr_credit unit test
EGR_CREDIT_BUILD := build/egr_credit
EGR_CREDIT_RTL := rtl/egr/bcf_egr_credit_pkg.sv rtl/egr/bcf_egr_credit_queue.sv rtl/egr/bcf_egr_credit_bank.sv \
  rtl/egr/bcf_egr_credit_sched.sv rtl/egr/bcf_egr_credit_ledger.sv rtl/egr/bcf_egr_credit_table.sv \
  rtl/egr/bcf_egr_credit.sv

.PHONY: test-egr_credit
TESTS += test-egr_credit
UNIT_TOPS += bcf_egr_credit

$(EGR_CREDIT_BUILD)/Vtb_egr_credit: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(EGR_CREDIT_RTL) \
  dv/egr_credit/tb_egr_credit.sv
	@mkdir -p $(EGR_CREDIT_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) $(EGR_CREDIT_RTL) dv/egr_credit/tb_egr_credit.sv \
	  --top-module tb_egr_credit --Mdir $(EGR_CREDIT_BUILD) -o Vtb_egr_credit

test-egr_credit: $(EGR_CREDIT_BUILD)/Vtb_egr_credit
	$(EGR_CREDIT_BUILD)/Vtb_egr_credit $(RUN_FLAGS) +verilator+seed+13

# Isolation with the port held at its share by a slower egress, a known issue: the reserve changes hands
# once per packet, so a source's cells in one 50,000-cycle window stray by up to a quarter of its eighth
.PHONY: test-egr_credit-held
KNOWN_ISSUE_TESTS += test-egr_credit-held
test-egr_credit-held: $(EGR_CREDIT_BUILD)/Vtb_egr_credit
	$(EGR_CREDIT_BUILD)/Vtb_egr_credit $(RUN_FLAGS) +verilator+seed+13 +test=isolation_held

# A lost grant of a flow at full rate, written off while it runs: a known issue, since no rule on the
# received counts finds it while later grants are still in flight
.PHONY: test-egr_credit-fullrate
KNOWN_ISSUE_TESTS += test-egr_credit-fullrate
test-egr_credit-fullrate: $(EGR_CREDIT_BUILD)/Vtb_egr_credit
	$(EGR_CREDIT_BUILD)/Vtb_egr_credit $(RUN_FLAGS) +verilator+seed+13 +test=full_rate_loss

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
	$(EGR_CREDIT_BUILD)/Vtb_egr_credit $(RUN_FLAGS) +verilator+seed+13 $(call cover_file,egr_credit)
COVERAGE_RUNS += egr_credit

# The mutant runs leave out the isolation and strict idle runs and stop at 1,200,000 cycles, so that a
# mutant that hangs the scheduler is caught by the cycle watchdog within minutes
.PHONY: test-egr_credit-mutant
test-egr_credit-mutant: $(EGR_CREDIT_BUILD)/Vtb_egr_credit
	$(EGR_CREDIT_BUILD)/Vtb_egr_credit $(RUN_FLAGS) +verilator+seed+13 +quick +max_cycles=1200000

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

# A port share equal to the reserve (73 cells), a known issue: no class of the port is offered to the
# scheduler, so no flow is refused, none becomes the waiting flow and the reserve is never used
.PHONY: test-egr_credit-share
KNOWN_ISSUE_TESTS += test-egr_credit-share
test-egr_credit-share: $(EGR_CREDIT_BUILD)/Vtb_egr_credit
	$(EGR_CREDIT_BUILD)/Vtb_egr_credit $(RUN_FLAGS) +verilator+seed+13 +test=share_reserve

# A restarted peer's statuses taken while its flows are cleared, a known issue: some of its normal
# flows are left with packets queued and are not granted again
.PHONY: test-egr_credit-restart-order
KNOWN_ISSUE_TESTS += test-egr_credit-restart-order
test-egr_credit-restart-order: $(EGR_CREDIT_BUILD)/Vtb_egr_credit
	$(EGR_CREDIT_BUILD)/Vtb_egr_credit $(RUN_FLAGS) +verilator+seed+13 +test=restart_order

MUTANT_UNITS += egr_credit

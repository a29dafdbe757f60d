# bcf_ing_sched unit test
ING_SCHED_BUILD := build/ing_sched
ING_SCHED_RTL := rtl/ing/bcf_ing_pick.sv rtl/ing/bcf_ing_issue.sv rtl/ing/bcf_ing_pack.sv \
  rtl/ing/bcf_ing_mcast_bucket.sv rtl/ing/bcf_ing_mcast.sv rtl/ing/bcf_ing_sched.sv

.PHONY: test-ing_sched
TESTS += test-ing_sched
UNIT_TOPS += bcf_ing_sched

$(ING_SCHED_BUILD)/Vtb_ing_sched: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(ING_SCHED_RTL) \
  dv/ing_sched/tb_ing_sched.sv
	@mkdir -p $(ING_SCHED_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --timescale 1ns/100ps $(COMMON_F) $(ING_SCHED_RTL) \
	  dv/ing_sched/tb_ing_sched.sv --top-module tb_ing_sched --Mdir $(ING_SCHED_BUILD) -o Vtb_ing_sched

test-ing_sched: $(ING_SCHED_BUILD)/Vtb_ing_sched
	$(ING_SCHED_BUILD)/Vtb_ing_sched $(RUN_FLAGS) +verilator+seed+7 +verilator+quiet $(call cover_file,ing_sched)
COVERAGE_RUNS += ing_sched
MUTANT_UNITS += ing_sched

# A peer restart while we hold allowances toward it and while a long pick toward it waits on spray
.PHONY: test-ing_sched-restart
TESTS += test-ing_sched-restart
test-ing_sched-restart: $(ING_SCHED_BUILD)/Vtb_ing_sched
	$(ING_SCHED_BUILD)/Vtb_ing_sched $(RUN_FLAGS) +verilator+seed+7 +verilator+quiet +test=restart \
	  $(call cover_file,ing_sched-restart)
COVERAGE_RUNS += ing_sched-restart

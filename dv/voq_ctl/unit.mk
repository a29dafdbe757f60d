# bcf_voq_ctl unit test
VOQ_CTL_BUILD := build/voq_ctl
VOQ_CTL_RTL := rtl/ing/bcf_voq_pkg.sv rtl/ing/bcf_voq_retry.sv rtl/ing/bcf_voq_bank.sv rtl/ing/bcf_voq_merge.sv \
  rtl/ing/bcf_voq_walk.sv rtl/ing/bcf_voq_restart.sv rtl/ing/bcf_voq_ctl.sv

.PHONY: test-voq_ctl
TESTS += test-voq_ctl
UNIT_TOPS += bcf_voq_ctl

$(VOQ_CTL_BUILD)/Vtb_voq_ctl: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(VOQ_CTL_RTL) dv/voq_ctl/tb_voq_ctl.sv
	@mkdir -p $(VOQ_CTL_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) $(VOQ_CTL_RTL) dv/voq_ctl/tb_voq_ctl.sv \
	  --top-module tb_voq_ctl --Mdir $(VOQ_CTL_BUILD) -o Vtb_voq_ctl

test-voq_ctl: $(VOQ_CTL_BUILD)/Vtb_voq_ctl
	$(VOQ_CTL_BUILD)/Vtb_voq_ctl $(RUN_FLAGS) +verilator+seed+11 +seed=11 $(call cover_file,voq_ctl)
COVERAGE_RUNS += voq_ctl

# A peer's restart alone, where grants toward the other peers must not wait long enough to reach
# bcf_ctl's receive age limit, and no grant toward the restarting peer may be taken before it is done
.PHONY: test-voq_ctl-restart-grants
TESTS += test-voq_ctl-restart-grants
test-voq_ctl-restart-grants: $(VOQ_CTL_BUILD)/Vtb_voq_ctl
	$(VOQ_CTL_BUILD)/Vtb_voq_ctl $(RUN_FLAGS) +verilator+seed+11 +seed=11 +restart_grants
MUTANT_UNITS += voq_ctl

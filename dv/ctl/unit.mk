# bcf_ctl focused test and outgoing message rate
CTL_BUILD := build/ctl
CTL_RTL := rtl/fab/bcf_ctl_tx.sv rtl/fab/bcf_ctl_rx.sv rtl/fab/bcf_ctl.sv

.PHONY: test-ctl
TESTS += test-ctl
UNIT_TOPS += bcf_ctl

$(CTL_BUILD)/Vtb_ctl: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/fab/bcf_ctl*.sv) dv/ctl/tb_ctl.sv \
  dv/ctl/tb_ctl_dut.svh
	@mkdir -p $(CTL_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) +incdir+dv/ctl $(COMMON_F) $(CTL_RTL) \
	  dv/ctl/tb_ctl.sv --top-module tb_ctl --Mdir $(CTL_BUILD) -o Vtb_ctl

$(CTL_BUILD)/rate/Vtb_ctl_rate: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/fab/bcf_ctl*.sv) \
  dv/ctl/tb_ctl_rate.sv dv/ctl/tb_ctl_dut.svh
	@mkdir -p $(CTL_BUILD)/rate
	$(VERILATOR) $(VSIM_FLAGS) +incdir+dv/ctl $(COMMON_F) $(CTL_RTL) \
	  dv/ctl/tb_ctl_rate.sv --top-module tb_ctl_rate --Mdir $(CTL_BUILD)/rate -o Vtb_ctl_rate

# One grant and one other message offered nearly every cycle (0.95 each) to 63 nodes. The directed
# receive cases also run alone, away from the random traffic.
CTL_CASES := four_classes restart_lanes unanswered late_announce quiet_end announce_end restart_cell bad_status \
  reserved_bits

test-ctl: $(CTL_BUILD)/Vtb_ctl $(CTL_BUILD)/rate/Vtb_ctl_rate
	$(CTL_BUILD)/Vtb_ctl $(RUN_FLAGS) +verilator+seed+7 $(call cover_file,ctl)
	$(foreach case,$(CTL_CASES),$(CTL_BUILD)/Vtb_ctl $(RUN_FLAGS) +verilator+seed+7 +case=$(case) \
	  $(call cover_file,ctl-$(case)) &&) true
	$(CTL_BUILD)/rate/Vtb_ctl_rate $(RUN_FLAGS) +verilator+seed+7 +grant_rate=950 +other_rate=950 \
	  $(call cover_file,ctl-rate)
COVERAGE_RUNS += ctl ctl-rate $(addprefix ctl-,$(CTL_CASES))

# The small-packet mix of 2.2 messages per cycle (0.95 grants, 1.25 statuses and vectors) both ways
.PHONY: test-ctl-rate
TESTS += test-ctl-rate
test-ctl-rate: $(CTL_BUILD)/rate/Vtb_ctl_rate
	$(CTL_BUILD)/rate/Vtb_ctl_rate $(RUN_FLAGS) +verilator+seed+7 +grant_rate=950 +other_rate=1250 \
	  $(call cover_file,ctl-rate-small)
COVERAGE_RUNS += ctl-rate-small
MUTANT_UNITS += ctl

# bcf_ctl focused test
CTL_BUILD := build/ctl

.PHONY: test-ctl
TESTS += test-ctl
UNIT_TOPS += bcf_ctl

$(CTL_BUILD)/Vtb_ctl: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/fab/bcf_ctl*.sv) dv/ctl/tb_ctl.sv
	@mkdir -p $(CTL_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) rtl/fab/bcf_ctl_tx.sv rtl/fab/bcf_ctl_rx.sv rtl/fab/bcf_ctl.sv \
	  dv/ctl/tb_ctl.sv --top-module tb_ctl --Mdir $(CTL_BUILD) -o Vtb_ctl

test-ctl: $(CTL_BUILD)/Vtb_ctl
	$(CTL_BUILD)/Vtb_ctl $(RUN_FLAGS) +verilator+seed+7
MUTANT_UNITS += ctl

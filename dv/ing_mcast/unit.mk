# bcf_ing_mcast unit test
ING_MCAST_BUILD := build/ing_mcast
ING_MCAST_RTL := rtl/ing/bcf_ing_mcast_bucket.sv rtl/ing/bcf_ing_mcast.sv

.PHONY: test-ing_mcast
TESTS += test-ing_mcast
UNIT_TOPS += bcf_ing_mcast

$(ING_MCAST_BUILD)/Vtb_ing_mcast: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(ING_MCAST_RTL) \
  dv/ing_mcast/tb_ing_mcast.sv
	@mkdir -p $(ING_MCAST_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) --timescale 1ns/100ps $(COMMON_F) $(ING_MCAST_RTL) \
	  dv/ing_mcast/tb_ing_mcast.sv --top-module tb_ing_mcast --Mdir $(ING_MCAST_BUILD) -o Vtb_ing_mcast

test-ing_mcast: $(ING_MCAST_BUILD)/Vtb_ing_mcast
	$(ING_MCAST_BUILD)/Vtb_ing_mcast $(RUN_FLAGS) +verilator+seed+5 +seed=5 $(call cover_file,ing_mcast)
COVERAGE_RUNS += ing_mcast

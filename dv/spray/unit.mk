# bcf_spray focused test
SPRAY_BUILD := build/spray

.PHONY: test-spray
TESTS += test-spray
UNIT_TOPS += bcf_spray

$(SPRAY_BUILD)/Vtb_spray: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/fab/bcf_spray*.sv) dv/spray/tb_spray.sv dv/link/zlib_crc32.cpp
	@mkdir -p $(SPRAY_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) rtl/fab/bcf_spray_turn.sv rtl/fab/bcf_spray_pick.sv rtl/fab/bcf_spray.sv \
	  dv/spray/tb_spray.sv dv/link/zlib_crc32.cpp -LDFLAGS -lz \
	  --top-module tb_spray --Mdir $(SPRAY_BUILD) -o Vtb_spray

test-spray: $(SPRAY_BUILD)/Vtb_spray
	$(SPRAY_BUILD)/Vtb_spray $(RUN_FLAGS) +verilator+seed+3 $(call cover_file,spray)
COVERAGE_RUNS += spray
MUTANT_UNITS += spray

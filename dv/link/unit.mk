# bcf_link unit test
LINK_BUILD := build/link

.PHONY: test-link
TESTS += test-link
UNIT_TOPS += bcf_link

$(LINK_BUILD)/Vtb_link: rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(wildcard rtl/fab/bcf_link*.sv) dv/link/tb_link.sv dv/link/zlib_crc32.cpp
	@mkdir -p $(LINK_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) rtl/fab/bcf_link_rxq.sv rtl/fab/bcf_link_rx.sv rtl/fab/bcf_link_tx.sv \
	  rtl/fab/bcf_link.sv dv/link/tb_link.sv dv/link/zlib_crc32.cpp -LDFLAGS -lz \
	  --top-module tb_link --Mdir $(LINK_BUILD) -o Vtb_link

test-link: $(LINK_BUILD)/Vtb_link
	$(LINK_BUILD)/Vtb_link $(RUN_FLAGS) +verilator+seed+5 $(call cover_file,link)
COVERAGE_RUNS += link
MUTANT_UNITS += link

# Common wrapper tests: bcf_fifo against a queue, bcf_crc32_cell and the CRC functions against zlib,
# RAM wrappers tiled from the macro models against the behavioral wrappers
VERILATOR ?= verilator
VSIM_FLAGS ?= --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -j 0 $(COVERAGE_FLAGS)
RUN_FLAGS ?= +verilator+rand+reset+2
COMMON_F ?= -f rtl/common.f

COMMON_BUILD := build/common
COMMON_RTL := $(shell sed 's/\r//' rtl/common.f 2>/dev/null)

.PHONY: test-common
TESTS += test-common
UNIT_TOPS += bcf_ram_1r1w bcf_ram_sp bcf_sync2 bcf_rst_sync bcf_fifo bcf_rr_arb bcf_crc32_cell

$(COMMON_BUILD)/fifo/Vbcf_fifo_tb: rtl/common.f $(COMMON_RTL) dv/common/bcf_fifo_bench.sv dv/common/bcf_fifo_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) dv/common/bcf_fifo_bench.sv dv/common/bcf_fifo_tb.sv \
	  --top-module bcf_fifo_tb --Mdir $(@D) -o Vbcf_fifo_tb

$(COMMON_BUILD)/crc/Vbcf_crc32_cell_tb: rtl/common.f $(COMMON_RTL) dv/common/bcf_crc32_cell_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) dv/common/bcf_crc32_cell_tb.sv \
	  --top-module bcf_crc32_cell_tb --Mdir $(@D) -o Vbcf_crc32_cell_tb

RAM_MACRO_MODELS := $(wildcard syn/models/*.sv)

$(COMMON_BUILD)/ram/Vbcf_ram_tb: rtl/common.f $(COMMON_RTL) $(RAM_MACRO_MODELS) dv/common/bcf_ram_bench.sv dv/common/bcf_ram_tb.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) $(RAM_MACRO_MODELS) dv/common/bcf_ram_bench.sv dv/common/bcf_ram_tb.sv \
	  --top-module bcf_ram_tb --Mdir $(@D) -o Vbcf_ram_tb

test-common: $(COMMON_BUILD)/fifo/Vbcf_fifo_tb $(COMMON_BUILD)/ram/Vbcf_ram_tb $(COMMON_BUILD)/crc/Vbcf_crc32_cell_tb dv/tests/cases/crc_vectors.hex
	$(COMMON_BUILD)/fifo/Vbcf_fifo_tb $(RUN_FLAGS) +verilator+seed+3 $(call cover_file,common-fifo)
	$(COMMON_BUILD)/crc/Vbcf_crc32_cell_tb $(RUN_FLAGS) +verilator+seed+5 $(call cover_file,common-crc)
	$(COMMON_BUILD)/ram/Vbcf_ram_tb $(RUN_FLAGS) +verilator+seed+9 $(call cover_file,common-ram)
COVERAGE_RUNS += common-fifo common-crc common-ram

# bcf_ing_buf unit test, driven through bcf_ing_seg, at the layout and at the full size
ING_BUF_BUILD := build/ing_buf
ING_BUF_RTL := rtl/ing/bcf_ing_pkg.sv rtl/ing/bcf_ing_seg.sv rtl/ing/bcf_ing_ptr.sv \
  rtl/ing/bcf_ing_row_queue.sv rtl/ing/bcf_ing_slots.sv rtl/ing/bcf_ing_deq.sv \
  rtl/ing/bcf_ing_flush.sv rtl/ing/bcf_ing_adm.sv rtl/ing/bcf_ing_buf.sv
ING_BUF_DEPS := rtl/bcf_pkg.sv $(wildcard rtl/common/*.sv) $(ING_BUF_RTL) dv/ing_buf/tb_ing_buf.sv

.PHONY: test-ing_buf
TESTS += test-ing_buf
UNIT_TOPS += bcf_ing_seg bcf_ing_buf

$(ING_BUF_BUILD)/pnr/Vtb_ing_buf: $(ING_BUF_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VSIM_FLAGS) $(COMMON_F) $(ING_BUF_RTL) dv/ing_buf/tb_ing_buf.sv \
	  --top-module tb_ing_buf --Mdir $(@D) -o Vtb_ing_buf

$(ING_BUF_BUILD)/full/Vtb_ing_buf: $(ING_BUF_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VSIM_FLAGS) +define+TB_FULL $(COMMON_F) $(ING_BUF_RTL) dv/ing_buf/tb_ing_buf.sv \
	  --top-module tb_ing_buf --Mdir $(@D) -o Vtb_ing_buf

# Verilator's own $finish line is dropped so that PASS or FAIL stays the last line
test-ing_buf: $(ING_BUF_BUILD)/pnr/Vtb_ing_buf $(ING_BUF_BUILD)/full/Vtb_ing_buf
	set -o pipefail; $(ING_BUF_BUILD)/full/Vtb_ing_buf $(RUN_FLAGS) +verilator+seed+11 +verilator+quiet \
	  $(call cover_file,ing_buf-full) | grep -v 'Verilog \$$finish$$'
	set -o pipefail; $(ING_BUF_BUILD)/pnr/Vtb_ing_buf $(RUN_FLAGS) +verilator+seed+7 +verilator+quiet \
	  $(call cover_file,ing_buf-pnr) | grep -v 'Verilog \$$finish$$'
COVERAGE_RUNS += ing_buf-full ing_buf-pnr
MUTANT_UNITS += ing_buf ing_seg

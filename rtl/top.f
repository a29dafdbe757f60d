rtl/top/bcf_regs_apb.sv
rtl/top/bcf_regs.sv
rtl/top/bcf_top.sv

rtl/ing/bcf_voq_pkg.sv
rtl/ing/bcf_voq_bank.sv
rtl/ing/bcf_voq_merge.sv
rtl/ing/bcf_voq_ctl.sv

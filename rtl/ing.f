rtl/ing/bcf_voq_pkg.sv
rtl/ing/bcf_voq_bank.sv
rtl/ing/bcf_voq_merge.sv
rtl/ing/bcf_voq_ctl.sv
rtl/ing/bcf_ing_pick.sv
rtl/ing/bcf_ing_issue.sv
rtl/ing/bcf_ing_pack.sv
rtl/ing/bcf_ing_sched.sv

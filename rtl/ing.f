rtl/ing/bcf_ing_pkg.sv
rtl/ing/bcf_ing_seg.sv
rtl/ing/bcf_ing_ptr.sv
rtl/ing/bcf_ing_row_queue.sv
rtl/ing/bcf_ing_slots.sv
rtl/ing/bcf_ing_deq.sv
rtl/ing/bcf_ing_flush.sv
rtl/ing/bcf_ing_adm.sv
rtl/ing/bcf_ing_buf.sv
rtl/ing/bcf_ing_pick.sv
rtl/ing/bcf_ing_issue.sv
rtl/ing/bcf_ing_pack.sv
rtl/ing/bcf_ing_mcast_bucket.sv
rtl/ing/bcf_ing_mcast.sv
rtl/ing/bcf_ing_sched.sv
rtl/ing/bcf_voq_pkg.sv
rtl/ing/bcf_voq_retry.sv
rtl/ing/bcf_voq_bank.sv
rtl/ing/bcf_voq_merge.sv
rtl/ing/bcf_voq_walk.sv
rtl/ing/bcf_voq_restart.sv
rtl/ing/bcf_voq_ctl.sv

rtl/egr/bcf_egr_pkg.sv
rtl/egr/bcf_egr_store.sv
rtl/egr/bcf_egr_segparse.sv
rtl/egr/bcf_egr_arbiter.sv
rtl/egr/bcf_egr_oldest.sv
rtl/egr/bcf_egr_window.sv
rtl/egr/bcf_egr_release.sv
rtl/egr/bcf_egr_reord.sv
rtl/egr/bcf_egr_ring.sv
rtl/egr/bcf_egr_flow.sv
rtl/egr/bcf_egr_queues.sv
rtl/egr/bcf_egr_walk.sv
rtl/egr/bcf_egr_beat.sv
rtl/egr/bcf_egr_reasm.sv
rtl/egr/bcf_egr_credit_pkg.sv
rtl/egr/bcf_egr_credit_ledger.sv
rtl/egr/bcf_egr_credit_queue.sv
rtl/egr/bcf_egr_credit_bank.sv
rtl/egr/bcf_egr_credit_sched.sv
rtl/egr/bcf_egr_credit_table.sv
rtl/egr/bcf_egr_credit.sv

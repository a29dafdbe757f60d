# Credit latency of bcf_egr_credit_sched while other rows are busy in the banks (a known issue)
# Bounded: 18 cycles after reset, four flows of one port asking, 4 KB credit, every gate open,
# rows of the other flows busy at will.
[options]
mode bmc
timeout 900
depth 18

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -G BUSY=1 bcf_pkg.sv bcf_rr_arb.sv bcf_egr_credit_pkg.sv bcf_egr_credit_sched.sv bcf_egr_credit_sched_proof.sv --top bcf_egr_credit_sched_proof
prep -top bcf_egr_credit_sched_proof

[files]
rtl/bcf_pkg.sv
rtl/common/bcf_rr_arb.sv
rtl/egr/bcf_egr_credit_pkg.sv
rtl/egr/bcf_egr_credit_sched.sv
dv/formal/bcf_egr_credit_sched_proof.sv

# Credit latency of bcf_egr_credit_sched: a flow that asks is granted within BOUND cycles
# Bounded: 18 cycles after reset, four flows of one port asking, 4 KB credit, every gate open,
# no row busy in the banks.
# On bitwuzla, which finishes where yices runs past the timeout on a loaded machine. The timeout leaves
# room for the load of a full CI run.
[options]
mode bmc
timeout 3000
depth 18

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS bcf_pkg.sv bcf_rr_arb.sv bcf_egr_credit_pkg.sv bcf_egr_credit_sched.sv bcf_egr_credit_sched_proof.sv --top bcf_egr_credit_sched_proof
prep -top bcf_egr_credit_sched_proof

[files]
rtl/bcf_pkg.sv
rtl/common/bcf_rr_arb.sv
rtl/egr/bcf_egr_credit_pkg.sv
rtl/egr/bcf_egr_credit_sched.sv
dv/formal/bcf_egr_credit_sched_proof.sv

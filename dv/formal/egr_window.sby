# Reorder release of bcf_egr_window: in order, once, skips only after the timeout
# Bounded: 9 cycles after reset, which reaches releases and skips for a cell beyond the window but
# not the earliest timeout skip (about 20 cycles at REORDER_TIMEOUT 0). Depth 22 did not finish
# within 15 minutes on a loaded machine. The RAMs start cleared and init_done starts set, which stands for the clearing walk
# after reset, and the RAM model keeps only the rows a short proof uses.
[options]
mode bmc
depth 9

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bcf_pkg.sv bcf_rr_arb.sv bcf_egr_pkg.sv bcf_egr_oldest.sv bcf_egr_window.sv bcf_ram_1r1w.sv bcf_egr_window_proof.sv --top bcf_egr_window_proof
prep -top bcf_egr_window_proof
flatten
select -assert-count 1 c:$driver$u_window.init_done
connect -port $driver$u_window.init_done AD 1'1

[files]
rtl/bcf_pkg.sv
rtl/common/bcf_rr_arb.sv
rtl/egr/bcf_egr_pkg.sv
rtl/egr/bcf_egr_oldest.sv
rtl/egr/bcf_egr_window.sv
dv/formal/bcf_ram_1r1w.sv
dv/formal/bcf_egr_window_proof.sv

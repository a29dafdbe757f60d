# Skips only after the timeout in bcf_egr_window, with every other property of egr_window.sby, at a
# depth that reaches the first timeout skip (step 18, shown by egr_window_cover.sby). Cells arrive in
# the first 8 cycles and in the first two rows of the window only, with no stale numbers and none one
# window ahead. Without these limits this depth does not finish within 15 minutes.
[options]
mode bmc
depth 19

[engines]
smtbmc bitwuzla

[script]
read_slang -G BEYOND=0 -G ARRIVAL_CYCLES=8 -D SYNTHESIS bcf_pkg.sv bcf_egr_pkg.sv bcf_egr_arbiter.sv bcf_egr_oldest.sv bcf_egr_window.sv bcf_ram_1r1w.sv bcf_egr_window_proof.sv --top bcf_egr_window_proof
prep -top bcf_egr_window_proof
flatten
select -assert-count 1 c:$driver$u_window.init_done
connect -port $driver$u_window.init_done AD 1'1

[files]
rtl/bcf_pkg.sv
rtl/egr/bcf_egr_pkg.sv
rtl/egr/bcf_egr_arbiter.sv
rtl/egr/bcf_egr_oldest.sv
rtl/egr/bcf_egr_window.sv
dv/formal/bcf_ram_1r1w.sv
dv/formal/bcf_egr_window_proof.sv

# A timeout skip of bcf_egr_window is reached within the depth of egr_window_timeout.sby, under the same
# assumptions
[options]
mode cover
depth 19

[engines]
smtbmc yices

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

# Reorder release of bcf_egr_window: in order, once, skips only after the timeout or for a cell beyond
# the window. Bounded at depth 9, which reaches releases and skips for a cell beyond the window but no
# timeout skip, since the first one comes at step 18 (egr_window_timeout.sby goes deeper without cells
# beyond the window). The RAMs start cleared and init_done starts set, which stands for the clearing
# walk after reset, and the RAM model keeps only the rows a short proof uses.
[options]
mode bmc
depth 9

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS bcf_pkg.sv bcf_egr_pkg.sv bcf_egr_arbiter.sv bcf_egr_oldest.sv bcf_egr_window.sv bcf_ram_1r1w.sv bcf_egr_window_proof.sv --top bcf_egr_window_proof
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

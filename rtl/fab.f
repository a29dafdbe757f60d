rtl/fab/bcf_ctl_tx.sv
rtl/fab/bcf_ctl_rx.sv
rtl/fab/bcf_ctl.sv

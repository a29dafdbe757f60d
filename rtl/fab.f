rtl/fab/bcf_link_rxq.sv
rtl/fab/bcf_link_rx.sv
rtl/fab/bcf_link_tx.sv
rtl/fab/bcf_link.sv
rtl/fab/bcf_spray_turn.sv
rtl/fab/bcf_spray_pick.sv
rtl/fab/bcf_spray.sv
rtl/fab/bcf_ctl_tx.sv
rtl/fab/bcf_ctl_rx.sv
rtl/fab/bcf_ctl.sv

rtl/bcf_pkg.sv
rtl/common/bcf_crc_pkg.sv
rtl/common/bcf_ram_pkg.sv
rtl/common/bcf_ram_1r1w.sv
rtl/common/bcf_ram_sp.sv
rtl/common/bcf_sync2.sv
rtl/common/bcf_rst_sync.sv
rtl/common/bcf_fifo.sv
rtl/common/bcf_rr_arb.sv
rtl/common/bcf_event_queue.sv
rtl/common/bcf_crc32_cell.sv

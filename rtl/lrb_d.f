rtl/lrb_pkg.sv
rtl/lrb_assemble_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_ram_1p.sv
rtl/lrb_fifo.sv
rtl/lrb_rr_arb.sv
rtl/lrb_rst_sync.sv
rtl/lrb_link_rx.sv
rtl/lrb_page_write.sv
rtl/lrb_page_free.sv
rtl/lrb_page_read.sv
rtl/lrb_page_buf.sv
rtl/lrb_assemble_table.sv
rtl/lrb_assemble_park.sv
rtl/lrb_assemble_oldest.sv
rtl/lrb_assemble_seq.sv
rtl/lrb_assemble.sv
rtl/lrb_timeout.sv
rtl/lrb_record_major.sv
rtl/lrb_record_cmd.sv
rtl/lrb_record_mon.sv
rtl/lrb_record.sv
rtl/lrb_cost_table.sv
rtl/lrb_dispatch.sv
rtl/lrb_decide.sv
rtl/lrb_throttle.sv
rtl/lrb_csr_counters.sv
rtl/lrb_flush.sv
rtl/lrb_csr.sv
rtl/lrb_top.sv

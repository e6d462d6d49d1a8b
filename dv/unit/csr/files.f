rtl/lrb_pkg.sv
rtl/lrb_rst_sync.sv
rtl/lrb_flush.sv
rtl/lrb_csr_chip.sv
rtl/lrb_csr_counters.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_fifo.sv
rtl/lrb_errlog.sv
rtl/lrb_node_count.sv
rtl/lrb_node_counters.sv
rtl/lrb_csr_apb.sv
rtl/lrb_csr.sv
dv/unit/csr/lrb_csr_tb.sv
dv/unit/csr/lrb_csr_tb_formal.sv
dv/unit/csr/lrb_csr_log_tb.sv
dv/unit/csr/lrb_csr_log_tb_formal.sv

rtl/lrb_pkg.sv
rtl/lrb_rst_sync.sv
rtl/lrb_flush.sv
rtl/lrb_csr_counters.sv
rtl/lrb_csr.sv
dv/unit/csr/lrb_csr_tb.sv
dv/unit/csr/lrb_csr_tb_formal.sv

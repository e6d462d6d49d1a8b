rtl/lrb_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_fifo.sv
rtl/lrb_rr_arb.sv
rtl/lrb_page_free.sv
rtl/lrb_page_read.sv
rtl/lrb_page_write.sv
rtl/lrb_page_buf.sv
dv/unit/page_buf/page_buf_tb_pkg.sv
dv/unit/page_buf/page_buf_bench.sv
dv/unit/page_buf/lrb_page_buf_tb.sv

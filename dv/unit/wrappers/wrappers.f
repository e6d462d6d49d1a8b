rtl/lrb_ram_1r1w.sv
rtl/lrb_ram_1p.sv
rtl/lrb_fifo.sv
rtl/lrb_rr_arb.sv
rtl/lrb_rst_sync.sv
dv/unit/wrappers/tb_ram_1r1w.sv
dv/unit/wrappers/tb_ram_1p.sv
dv/unit/wrappers/tb_fifo.sv
dv/unit/wrappers/tb_rr_arb.sv
dv/unit/wrappers/tb_rst_sync.sv
dv/unit/wrappers/lrb_wrappers_tb.sv

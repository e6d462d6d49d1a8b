rtl/lrb_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_link_own.sv
rtl/lrb_link_rx.sv
dv/unit/link_rx/link_rx_tb_pkg.sv
dv/unit/link_rx/link_rx_bench.sv
dv/unit/link_rx/lrb_link_rx_tb.sv

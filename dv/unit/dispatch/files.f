rtl/lrb_pkg.sv
rtl/lrb_cost_table.sv
rtl/lrb_dispatch_scan.sv
rtl/lrb_dispatch.sv
dv/unit/dispatch/lrb_dispatch_tb.sv
dv/unit/dispatch/lrb_dispatch_tb_formal.sv
dv/unit/dispatch/lrb_dispatch_tb_five.sv

rtl/lrb_pkg.sv
rtl/lrb_cost_table.sv
rtl/lrb_dispatch_scan.sv
rtl/lrb_dispatch.sv

rtl/lrb_pkg.sv
rtl/lrb_link_own.sv
dv/unit/own/lrb_link_own_tb.sv
dv/unit/own/lrb_link_own_tb_formal.sv

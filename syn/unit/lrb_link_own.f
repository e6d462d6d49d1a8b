rtl/lrb_pkg.sv
rtl/lrb_link_own.sv

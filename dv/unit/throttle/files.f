rtl/lrb_pkg.sv
rtl/lrb_throttle.sv
dv/unit/throttle/lrb_throttle_tb.sv
dv/unit/throttle/lrb_throttle_tb_formal.sv

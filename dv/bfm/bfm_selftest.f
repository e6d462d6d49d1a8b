rtl/lrb_pkg.sv
-f dv/bfm/lrb_bfm.f
dv/bfm/lrb_bfm_selftest_tb.sv

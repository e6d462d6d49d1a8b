-f rtl/lrb_r.f
-f dv/bfm/lrb_bfm.f
+incdir+dv/tb
dv/tb/lrb_tb_log_pkg.sv
dv/tb/lrb_tb_pkg.sv
dv/tb/lrb_tb_req_pkg.sv
dv/perf/lrb_perf_pkg.sv
dv/perf/lrb_perf_bench.sv
dv/perf/lrb_perf_r_tb.sv

-f rtl/lrb_d.f
-f dv/bfm/lrb_bfm.f
dv/perf/lrb_perf_pkg.sv
dv/perf/lrb_perf_bench.sv
dv/perf/lrb_perf_tb.sv
dv/perf/lrb_perf_reduced_tb.sv

+define+LRB_TB_REDUCED
-f rtl/lrb_r.f
dv/bfm/lrb_frag_pkg.sv
dv/bfm/lrb_link_bfm.sv
dv/bfm/lrb_apb_bfm.sv
dv/bfm/lrb_axis_sink.sv
dv/bfm/lrb_node_farm.sv
+incdir+dv/tb
dv/tb/lrb_tb_log_pkg.sv
dv/tb/lrb_tb_pkg.sv
dv/tb/lrb_tb_req_pkg.sv
dv/tb/lrb_tb_top.sv
dv/coverage/lrb_cov_top.sv

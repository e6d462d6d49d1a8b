+define+LRB_SYS_CHIPS=16
+define+LRB_SYS_MODEL
-f rtl/lrb_d.f
dv/bfm/lrb_frag_pkg.sv
dv/bfm/lrb_link_bfm.sv
dv/bfm/lrb_apb_bfm.sv
dv/bfm/lrb_axis_sink.sv
dv/bfm/lrb_node_farm.sv
+incdir+dv/sys
dv/tb/lrb_tb_log_pkg.sv
dv/tb/lrb_tb_pkg.sv
dv/sys/lrb_sys_pkg.sv
dv/sys/lrb_sys_chip.sv
dv/sys/lrb_sys_top.sv

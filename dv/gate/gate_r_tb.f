rtl/lrb_pkg.sv
dv/bfm/lrb_frag_pkg.sv
dv/bfm/lrb_link_bfm.sv
dv/bfm/lrb_apb_bfm.sv
dv/bfm/lrb_axis_sink.sv
dv/gate/lrb_gate_r_tb.sv

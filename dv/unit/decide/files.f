rtl/lrb_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_fifo.sv
rtl/lrb_cost_table.sv
rtl/lrb_dispatch_scan.sv
rtl/lrb_dispatch.sv
rtl/lrb_decide_handles.sv
rtl/lrb_decide_queue.sv
rtl/lrb_decide_sweep.sv
rtl/lrb_decide.sv
dv/unit/decide/lrb_decide_tb.sv
dv/unit/decide/lrb_decide_tb_formal.sv
dv/unit/decide/lrb_decide_tb_reduced.sv
dv/unit/decide/lrb_decide_sweep_tb.sv
dv/unit/decide/lrb_decide_sweep_tb_small.sv
dv/unit/decide/lrb_decide_sweep_tb_pass.sv
dv/unit/decide/lrb_decide_sweep_tb_reduced.sv
dv/unit/decide/lrb_decide_sweep_tb_full.sv

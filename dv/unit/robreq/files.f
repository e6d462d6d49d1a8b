rtl/lrb_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_ram_1p.sv
rtl/lrb_fifo.sv
rtl/lrb_robreq_queue.sv
rtl/lrb_robreq_regs.sv
rtl/lrb_robreq_map.sv
rtl/lrb_robreq_merge.sv
rtl/lrb_robreq_walk.sv
rtl/lrb_robreq.sv
dv/unit/robreq/lrb_robreq_tb.sv

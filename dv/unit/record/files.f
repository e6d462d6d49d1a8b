rtl/lrb_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_fifo.sv
rtl/lrb_record_major.sv
rtl/lrb_record_cmd.sv
rtl/lrb_record_mon.sv
rtl/lrb_record.sv
dv/unit/record/lrb_record_tb.sv
dv/unit/record/lrb_record_tb_formal.sv
dv/unit/record/lrb_record_tb_reduced.sv

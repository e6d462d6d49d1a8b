+incdir+dv/unit/assemble
rtl/lrb_pkg.sv
rtl/lrb_assemble_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_fifo.sv
rtl/lrb_rr_arb.sv
rtl/lrb_assemble_table.sv
rtl/lrb_assemble_oldest.sv
rtl/lrb_assemble_park.sv
rtl/lrb_assemble_seq_cmp.sv
rtl/lrb_assemble_vote.sv
rtl/lrb_assemble_seq.sv
rtl/lrb_assemble_queue.sv
rtl/lrb_assemble_issue.sv
rtl/lrb_assemble_rules.sv
rtl/lrb_assemble.sv
rtl/lrb_timeout.sv
dv/unit/assemble/lrb_assemble_tb.sv
dv/unit/assemble/lrb_assemble_tb_full.sv
dv/unit/assemble/lrb_assemble_tb_reduced.sv
dv/unit/assemble/lrb_assemble_tb_formal.sv
dv/unit/assemble/lrb_assemble_arith_tb.sv

rtl/lrb_pkg.sv
rtl/lrb_assemble_pkg.sv
rtl/lrb_ram_1r1w.sv
rtl/lrb_ram_1p.sv
rtl/lrb_fifo.sv
rtl/lrb_rr_arb.sv
rtl/lrb_rst_sync.sv
rtl/lrb_link_own.sv
rtl/lrb_link_rx.sv
rtl/lrb_page_write.sv
rtl/lrb_page_free.sv
rtl/lrb_page_read.sv
rtl/lrb_page_buf.sv
rtl/lrb_assemble_table.sv
rtl/lrb_assemble_park.sv
rtl/lrb_assemble_oldest.sv
rtl/lrb_assemble_seq_cmp.sv
rtl/lrb_assemble_vote.sv
rtl/lrb_assemble_seq.sv
rtl/lrb_assemble_queue.sv
rtl/lrb_assemble_issue.sv
rtl/lrb_assemble_rules.sv
rtl/lrb_assemble.sv
rtl/lrb_timeout.sv
rtl/lrb_record_major.sv
rtl/lrb_record_cmd.sv
rtl/lrb_record_mon.sv
rtl/lrb_record.sv
rtl/lrb_cost_table.sv
rtl/lrb_dispatch_scan.sv
rtl/lrb_dispatch.sv
rtl/lrb_decide_handles.sv
rtl/lrb_decide_queue.sv
rtl/lrb_decide_sweep.sv
rtl/lrb_decide.sv
rtl/lrb_skid.sv
rtl/lrb_throttle.sv
rtl/lrb_csr_counters.sv
rtl/lrb_errlog.sv
rtl/lrb_node_count.sv
rtl/lrb_node_counters.sv
rtl/lrb_flush.sv
rtl/lrb_csr_chip.sv
rtl/lrb_csr_apb.sv
rtl/lrb_csr.sv
rtl/lrb_robreq_queue.sv
rtl/lrb_robreq_regs.sv
rtl/lrb_robreq_map.sv
rtl/lrb_robreq_merge.sv
rtl/lrb_robreq_walk.sv
rtl/lrb_robreq.sv
rtl/lrb_top.sv

// ============================================================================
// lrb_tb_hold_tests.svh
// Dispatch and decisions under a held record stream
// ============================================================================

// ============================================================================
// top_hold_dispatch
// ============================================================================

// The record sink stops for thousands of cycles at a time, so records and
// notices are picked long before their first beats. Four silent nodes of
// weight 15 take a new pick for every credit a miss returns until their
// third miss, and two live nodes have one credit each, so the picks held in
// the record builder can leave no other node eligible at a retry.
task automatic test_hold_dispatch();
  event_opts_t opts;
  logic [L1ID_W-1:0] l1id;
  longint unsigned start;
  int unsigned handled;
  int unsigned notices;
  int unsigned forced;
  int unsigned early_forced;
  longint unsigned late_before;
  bit hold_active;
  longint unsigned hold_longest_stall;
  opts = fixed_opts(6, 2, 1);
  l1id = 32'h0B00_0000;
  reset_block();

  // Reassign mode, overdue after two units, one reassignment, dead after
  // three misses
  apb_write(REG_DEC_CTRL, (32'd3 << 16) | (32'd1 << 12) | 32'd2);
  u_farm.latency_mean = 3000;
  u_farm.latency_dist = LAT_FIXED;
  for (int n = 0; n < 4; n++) u_farm.mode[n] = NODE_SILENT;
  u_dec_sink.ready_pct = 100;

  // The silent nodes take the first records
  enable_nodes(4, 3, 0, 15);
  for (int i = 0; i < 12; i++) send_typed_event(l1id++, 8'h31, opts);
  wait_records(12);
  enable_nodes(2, 1, 4);

  // Record sink held, with short bursts. The three loops are joined rather
  // than left running, because Verilator hands a process started by
  // join_none its own copy of the task's automatic variables.
  hold_active = 1'b1;
  hold_longest_stall = 0;
  start = cycle;
  fork
    while (hold_active) begin
      u_rec_sink.ready_pct = 0;
      repeat ($urandom_range(5000, 1500)) @(posedge clk);
      u_rec_sink.ready_pct = 100;
      repeat ($urandom_range(120, 10)) @(posedge clk);
    end
    begin
      longint unsigned stall_run;
      stall_run = 0;
      while (hold_active) begin
        @(posedge clk);
        if (rec_tvalid === 1'b1 && rec_tready !== 1'b1) stall_run++;
        else stall_run = 0;
        if (stall_run > hold_longest_stall) hold_longest_stall = stall_run;
      end
    end

    // Events keep coming until 32 overdue events have been moved or forced
    begin
      do begin
        wait_queue_below(2);
        send_typed_event(l1id++, 8'h32, opts);
        repeat ($urandom_range(900, 300)) @(posedge clk);
        handled = count_overdue(1'b0) + count_overdue(1'b1);
      end while (cycle - start < 7 * DEC_UNIT && handled < 32);
      hold_active = 1'b0;
    end
  join
  u_rec_sink.ready_pct = 100;

  // More credit, so the backlog drains
  enable_nodes(2, 16, 4);

  wait_entries_free(8 * DEC_UNIT);
  drain();

  notices = count_overdue(1'b0);
  forced = count_overdue(1'b1);
  early_forced = 0;
  foreach (model.overdue_log[i]) begin
    if (model.overdue_log[i].forced && model.overdue_log[i].gen < 1) early_forced++;
  end
  $display("tb: %0d notices, %0d forced accepts (%0d before the last reassignment)", notices,
           forced, early_forced);
  $display("tb: longest record stream stall %0d cycles", hold_longest_stall);
  tb_check(hold_longest_stall >= 1000, $sformatf(
           "longest record stream stall %0d cycles, expected at least 1,000", hold_longest_stall));
  tb_check(notices > 0, "no reassignment notice");
  tb_check(early_forced > 0, "no forced accept with reassignments left");
  for (int n = 0; n < 4; n++) begin
    tb_check(!model.node_alive[n], $sformatf("silent node %0d is still alive", n));
  end

  // Node 6 alone takes two events stamped a coarse unit apart, so their
  // forced accepts come a unit apart. The first returns the credit that
  // picks a waiting record, and the second declares the node dead while
  // that record is held at its first beat.
  apb_write(REG_CTRL, 32'd1 << CTRL_MODE);
  apb_write(REG_DEC_CTRL, (32'd2 << 16) | (32'd1 << 12) | 32'd2);
  apb_write(REG_NODE_CFG + 16'(4 * 4), 32'h0);
  apb_write(REG_NODE_CFG + 16'(4 * 5), 32'h0);
  u_farm.mode[6] = NODE_SILENT;
  enable_nodes(1, 2, 6, 15);
  late_before = model.late_dead_records;
  send_typed_event(l1id++, 8'h33, opts);
  wait_records(model.emitted + 1);
  repeat (DEC_UNIT + 1000) @(posedge clk);
  send_typed_event(l1id++, 8'h33, opts);
  wait_records(model.emitted + 1);
  u_rec_sink.ready_pct = 0;
  send_typed_event(l1id++, 8'h34, opts);
  start = cycle;
  while (model.node_alive[6] && cycle - start < 6 * DEC_UNIT) @(posedge clk);
  repeat (200) @(posedge clk);
  u_rec_sink.ready_pct = 100;
  wait_entries_free(6 * DEC_UNIT);
  drain();
  $display("tb: node 6 %s after %0d cycles with the record sink stopped",
           model.node_alive[6] ? "alive" : "dead", cycle - start);
  tb_check(!model.node_alive[6], "node 6 is still alive");
  tb_check(model.late_dead_records > late_before,
           "the held record did not reach node 6 after its death");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_hold_test(string name);
  return name inside {"top_hold_dispatch"};
endfunction

task automatic run_hold_test(string name);
  case (name)
    "top_hold_dispatch": test_hold_dispatch();
    default:             $fatal(1, "tb: no hold test named %s", name);
  endcase
endtask

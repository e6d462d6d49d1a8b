// ============================================================================
// lrb_tb_sweep_tests.svh
// Decision sweep pass time over the full table
// ============================================================================

// ============================================================================
// Pass time
// ============================================================================

localparam longint unsigned SWEEP_PASS_LIMIT = 16320;

// Cycles of the sweep's pass_start pulse, taken only once every handle has
// been issued, so that each pass covers the whole table
longint unsigned sweep_starts        [$];
bit              sweep_timing = 1'b0;

always @(posedge clk) begin
  if (sweep_timing && u_dut.u_decide.pass_start === 1'b1 &&
      u_dut.u_decide.fresh_q == (HANDLE_W + 1)'(CFG.handles)) begin
    sweep_starts.push_back(cycle);
  end
end

task automatic check_sweep_passes(string what, int unsigned wanted);
  longint unsigned longest;
  longest = 0;
  tb_check(sweep_starts.size() > wanted, $sformatf(
           "%s: %0d passes over %0d handles timed, %0d wanted",
           what,
           (sweep_starts.size() > 0) ? sweep_starts.size() - 1 : 0,
           CFG.handles,
           wanted
           ));
  for (int i = 1; i < sweep_starts.size(); i++) begin
    longint unsigned pass;
    pass = sweep_starts[i] - sweep_starts[i-1];
    tb_check(pass <= SWEEP_PASS_LIMIT, $sformatf(
             "%s: pass %0d took %0d cycles, above %0d", what, i, pass, SWEEP_PASS_LIMIT));
    if (pass > longest) longest = pass;
  end
  $display("tb: %s: %0d passes over %0d handles, longest %0d cycles (%0.2f us)", what,
           (sweep_starts.size() > 0) ? sweep_starts.size() - 1 : 0, CFG.handles, longest,
           real'(longest) / 480.0);
endtask

// Small events at full rate on two links, one word of data each
task automatic send_small_events(int unsigned count, logic [L1ID_W-1:0] l1id,
                                 logic [TTYPE_W-1:0] ttype);
  event_opts_t opts;
  opts = fixed_opts(1, 0, 1);
  for (int unsigned i = 0; i < count; i++) begin
    wait_queue_below(4);
    send_typed_event(l1id + i, ttype, opts, LINKS'(2'b11));
  end
endtask

// ============================================================================
// top_sweep_all_overdue
// ============================================================================

// The table full with every node silent and at its credit limit, then every
// entry overdue at once. No node can take an event and each forced accept
// kills its node, so all 16,384 entries are forced while the sweep is timed.
task automatic test_sweep_all_overdue();
  logic [31:0] value;
  longint unsigned start;
  int unsigned alive;
  reset_block();
  set_links(LINKS'(2'b11));
  farm_silent();

  // Reassign mode, overdue after 40 units while the table fills, dead at the
  // first miss
  apb_write(REG_DEC_CTRL, (32'd1 << 16) | (32'd2 << 12) | 32'd40);
  enable_nodes(NODES, CFG.handles / NODES);
  send_small_events(CFG.handles, 32'h0510_0000, 8'h51);
  wait_records(CFG.handles, 40 * CFG.handles);
  apb_read(REG_DEC_USED, value);
  tb_check(value == CFG.handles, $sformatf(
           "%0d decision entries in use, expected %0d", value, CFG.handles));
  repeat (DEC_UNIT) @(posedge clk);

  // Every entry overdue from here
  sweep_starts.delete();
  sweep_timing = 1'b1;
  start = cycle;
  apb_write(REG_DEC_CTRL, (32'd1 << 16) | (32'd2 << 12) | 32'd1);
  wait_entries_free(16 * CFG.handles);
  sweep_timing = 1'b0;
  $display("tb: %0d entries forced in %0d cycles", count_overdue(1'b1), cycle - start);
  drain();
  check_sweep_passes("every entry overdue", 2);
  tb_check(count_overdue(1'b1) == CFG.handles, $sformatf(
           "%0d forced accepts, expected %0d", count_overdue(1'b1), CFG.handles));
  tb_check(count_overdue(1'b0) == 0, $sformatf(
           "%0d reassignments with no node eligible", count_overdue(1'b0)));
  alive = 0;
  for (int n = 0; n < NODES; n++) if (model.node_alive[n]) alive++;
  tb_check(alive == 0, $sformatf("%0d nodes alive after their forced accepts", alive));
  check_quiet_registers(1'b1);
endtask

// ============================================================================
// top_sweep_dead_eight_held
// ============================================================================

// Eight silent nodes of 64 credits take the first 512 events and die; the
// other nodes answer the rest, so every handle is issued. The 512 events
// fall overdue together while the record stream is held for two passes, and
// all move once it is released.
task automatic test_sweep_dead_eight_held();
  longint unsigned start;
  int unsigned credit;
  credit = CFG.handles / NODES;
  reset_block();
  set_links(LINKS'(2'b11));
  for (int n = 0; n < NODES; n++) u_farm.mode[n] = (n < 8) ? NODE_SILENT : NODE_ANSWER;
  u_farm.latency_mean = 2000;
  u_farm.latency_dist = LAT_FIXED;

  // Reassign mode, overdue after 40 units while the table fills, dead after
  // four misses
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd2 << 12) | 32'd40);
  enable_nodes(8, credit, 0);
  send_small_events(8 * credit, 32'h0520_0000, 8'h52);
  wait_records(8 * credit, 40 * 8 * credit);
  repeat (2 * DEC_UNIT) @(posedge clk);
  enable_nodes(NODES - 8, credit, 8);
  send_small_events(CFG.handles - 8 * credit, 32'h0520_0000 + 8 * credit, 8'h53);
  wait_records(CFG.handles, 40 * CFG.handles);
  repeat (8000) @(posedge clk);
  tb_check(model.entries_in_use() == 8 * credit, $sformatf(
           "%0d decision entries in use, expected the %0d of the silent nodes",
           model.entries_in_use(),
           8 * credit
           ));

  // Overdue after two units: only the silent nodes' events, with the
  // record stream held for two passes
  sweep_starts.delete();
  sweep_timing = 1'b1;
  u_rec_sink.ready_pct = 0;
  apb_write(REG_DEC_CTRL, (32'd4 << 16) | (32'd2 << 12) | 32'd2);
  repeat (2 * SWEEP_PASS_LIMIT + 200) @(posedge clk);
  tb_check(count_overdue(1'b0) <= 2, $sformatf(
           "%0d reassignments with the record stream held", count_overdue(1'b0)));
  check_sweep_passes("eight dead nodes, record stream held", 2);
  sweep_starts.delete();
  start = cycle;
  u_rec_sink.ready_pct = 100;
  while (count_overdue(
      1'b0
  ) < 8 * credit && cycle - start < 16 * SWEEP_PASS_LIMIT) begin
    @(posedge clk);
  end
  sweep_timing = 1'b0;
  $display("tb: %0d events of the dead nodes moved in %0d cycles after the release", count_overdue(
           1'b0), cycle - start);
  check_sweep_passes("eight dead nodes, record stream released", 0);
  wait_entries_free(8 * DEC_UNIT);
  drain();
  tb_check(count_overdue(1'b0) == 8 * credit, $sformatf(
           "%0d reassignments, expected %0d", count_overdue(1'b0), 8 * credit));
  tb_check(count_overdue(1'b1) == 0, $sformatf(
           "%0d forced accepts with credits free elsewhere", count_overdue(1'b1)));
  for (int n = 0; n < NODES; n++) begin
    tb_check(model.node_alive[n] == (n >= 8), $sformatf(
             "node %0d alive %0b after the reassignments", n, model.node_alive[n]));
  end
  check_quiet_registers(1'b1);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_sweep_test(string name);
  return name inside {"top_sweep_all_overdue", "top_sweep_dead_eight_held"};
endfunction

task automatic run_sweep_test(string name);
  case (name)
    "top_sweep_all_overdue":     test_sweep_all_overdue();
    "top_sweep_dead_eight_held": test_sweep_dead_eight_held();
    default:                     $fatal(1, "tb: no sweep test named %s", name);
  endcase
endtask

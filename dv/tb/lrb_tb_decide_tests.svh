// ============================================================================
// lrb_tb_decide_tests.svh
// Decision table under full load and flush
// ============================================================================

// ============================================================================
// top_sweep_force_all_overdue
// ============================================================================

// As top_sweep_all_overdue, in force-accept mode. Every node is silent and
// dies at its first miss, and a forced accept needs no candidates, so the
// retries take every third table cycle while the sweep is timed.
task automatic test_sweep_force_all_overdue();
  logic [31:0] value;
  longint unsigned start;
  int unsigned alive;
  reset_block();
  set_links(LINKS'(2'b11));
  farm_silent();

  // Force-accept mode, overdue after 40 units while the table fills, dead
  // at the first miss
  apb_write(REG_CTRL, 32'd1 << CTRL_MODE);
  apb_write(REG_DEC_CTRL, (32'd1 << 16) | (32'd2 << 12) | 32'd40);
  enable_nodes(NODES, CFG.handles / NODES);
  send_small_events(CFG.handles, 32'h0530_0000, 8'h54);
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
  check_sweep_passes("every entry overdue, force-accept mode", 2);
  tb_check(count_overdue(1'b1) == CFG.handles, $sformatf(
           "%0d forced accepts, expected %0d", count_overdue(1'b1), CFG.handles));
  tb_check(count_overdue(1'b0) == 0, $sformatf(
           "%0d reassignments in force-accept mode", count_overdue(1'b0)));
  alive = 0;
  for (int n = 0; n < NODES; n++) if (model.node_alive[n]) alive++;
  tb_check(alive == 0, $sformatf("%0d nodes alive after their forced accepts", alive));
  check_quiet_registers(1'b1);
endtask

// ============================================================================
// top_fwd_handle_reuse
// ============================================================================

// Events beyond twice the table, so that every handle of the first round
// is freed while records still wait
localparam int unsigned REUSE_EXTRA = 1024;

// Node latency above the time to fill the table (about 14 cycles a record),
// so the table fills before the first answer and every freed handle goes
// to a waiting record, whatever order the free list keeps
localparam int unsigned REUSE_LATENCY = 300_000;

// Short events on two links at full rate into a table kept full. Every
// handle is issued at least twice, as seen in the handle field of the
// record headers, and every decision is checked by the model.
task automatic test_fwd_handle_reuse(string name);
  int unsigned events_n;
  int unsigned issues[];
  int unsigned fewest;
  int unsigned fewest_handle;
  int unsigned in_use;
  int unsigned full_seen;
  bit full_now;
  events_n = 2 * CFG.handles + REUSE_EXTRA;
  void'($value$plusargs("events=%d", events_n));
  load_setup(1'b0);
  set_links(LINKS'(2'b11));
  u_farm.latency_dist = LAT_FIXED;
  u_farm.latency_min  = 0;
  u_farm.latency_mean = REUSE_LATENCY;

  // Traffic, with the table filling counted as it happens
  full_seen = 0;
  full_now  = 1'b0;
  fork
    send_small_events(events_n, 32'h0C00_0000, 8'h5C);
    while (model.emitted < events_n) begin
      repeat (16) @(posedge clk);
      in_use = model.entries_in_use();
      if (in_use > fwd_in_use_max) fwd_in_use_max = in_use;
      if (in_use == CFG.handles && !full_now) full_seen++;
      full_now = in_use == CFG.handles;
    end
  join
  wait_records(events_n, 200000);
  drain(2 * REUSE_LATENCY);
  fwd_watch = 1'b0;
  fwd_figures(name);
  fwd_check_decisions(events_n);
  fwd_check_acceptance();
  tb_check(fwd_in_use_max == CFG.handles, $sformatf(
           "at most %0d decision entries in use, the test needs the full table of %0d",
           fwd_in_use_max,
           CFG.handles
           ));

  // Issues per handle from the record headers
  issues = new[CFG.handles];
  foreach (issues[h]) issues[h] = 0;
  foreach (model.records[i]) begin
    if (model.records[i].handle < CFG.handles) issues[model.records[i].handle]++;
  end
  fewest = issues[0];
  fewest_handle = 0;
  foreach (issues[h]) begin
    if (issues[h] < fewest) begin
      fewest = issues[h];
      fewest_handle = h;
    end
  end
  $display("tb: table full %0d times, every handle issued at least %0d times (handle %0d)",
           full_seen, fewest, fewest_handle);
  $display("LRB-FIGURE %s.fewest_issues %0d", name, fewest);
  tb_check(fewest >= 2, $sformatf(
           "handle %0d issued %0d times in %0d records, at least 2 expected",
           fewest_handle,
           fewest,
           model.records.size()
           ));
  check_quiet_registers();
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_decide_test(string name);
  return name inside {"top_sweep_force_all_overdue", "top_fwd_handle_reuse"};
endfunction

task automatic run_decide_test(string name);
  case (name)
    "top_sweep_force_all_overdue": test_sweep_force_all_overdue();
    "top_fwd_handle_reuse":        test_fwd_handle_reuse(name);
    default:                       $fatal(1, "tb: no decision test named %s", name);
  endcase
endtask

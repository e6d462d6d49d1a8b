// ============================================================================
// lrb_tb_regbound_tests.svh
// Register wait states at their worst case
// ============================================================================

// ============================================================================
// Bounds
// ============================================================================

// Bounds in wait states, n + 4 for a counter read
localparam int unsigned WAIT_WRITE = 0;
localparam int unsigned WAIT_READ = 1;
localparam int unsigned WAIT_WINDOW_REG = 2;
localparam int unsigned WAIT_MAP_WRITE = 3;
localparam int unsigned WAIT_MAP_READ = 4;
localparam int unsigned WAIT_SERVER_READ = 4;
localparam int unsigned WAIT_SERVER_WRITE = 6;
localparam int unsigned WAIT_CLEAR_EXTRA = 4;
localparam int unsigned WAIT_NODE_READ = NODES + 4;
localparam int unsigned NODE_READ_AFTER_ACTIVE = 3 * NODES + 8;

int unsigned worst_wait[string];

// One transfer through the APB BFM, its wait states checked against a bound
task automatic bounded_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              input int unsigned bound, input string what,
                              output logic [31:0] rdata, output int unsigned waits);
  bit err;
  u_apb.transfer(write, addr, wdata, 4'hF, rdata, err);
  waits = u_apb.access_cycles - 1;
  tb_check(!err, $sformatf("%s (0x%04h) completed with PSLVERR", what, addr));
  tb_check(waits <= bound, $sformatf(
           "%s (0x%04h) took %0d wait states, bound %0d", what, addr, waits, bound));
  if (!worst_wait.exists(what) || waits > worst_wait[what]) worst_wait[what] = waits;
endtask

task automatic bounded_write(logic [15:0] addr, logic [31:0] data, int unsigned bound, string what);
  logic [31:0] unused;
  int unsigned waits;
  bounded_access(1'b1, addr, data, bound, what, unused, waits);
endtask

task automatic bounded_read(input logic [15:0] addr, input int unsigned bound, input string what,
                            output logic [31:0] data);
  int unsigned waits;
  bounded_access(1'b0, addr, '0, bound, what, data, waits);
endtask

function automatic void report_waits();
  foreach (worst_wait[what]) $display("tb: wait states: %-28s worst %0d", what, worst_wait[what]);
endfunction

// ============================================================================
// top_regbound_node_read
// ============================================================================

// Decision of an unknown handle, counted in DISC_UNKNOWN of its node
task automatic unknown_for_node(int unsigned node, int unsigned serial);
  dec_word_t word;
  word = '0;
  word.l1id = 32'hB0DE_0000 + serial;
  word.handle = HANDLE_W'(CFG.handles - 1);
  word.node = NODE_W'(node);
  u_farm.send_decision(word);
endtask

task automatic wait_decisions_in();
  while (u_farm.pending_count() > 0 || dec_in_tvalid === 1'b1) @(posedge clk);
endtask

// Counter read whose value must lie between the model's count at its setup
// and at its end
task automatic node_read_in_range(input int unsigned node, input int unsigned counter,
                                  input int unsigned bound, input string what,
                                  output int unsigned waits);
  logic [31:0] value;
  longint unsigned count_before;
  count_before = model.log.node_counter(node, counter);
  bounded_access(1'b0, node_counter_addr(node, counter), '0, bound, what, value, waits);
  tb_check(value >= count_before && value <= model.log.node_counter(node, counter), $sformatf(
           "%s: node %0d %s reads %0d, model %0d to %0d",
           what,
           node,
           node_counter_name(
               counter
           ),
           value,
           count_before,
           model.log.node_counter(
               node, counter
           )
           ));
endtask

// Every node gets one increment while the clearing pass runs, which the pass
// defers. A read is then started while the same nodes are counted again one
// per cycle, so each increment finds its node's deferred bit and keeps the
// RAM slot. The read start is moved over a range of offsets against the
// second burst, because the path from the decision input to the counters is
// not part of the bound.
task automatic test_regbound_node_read();
  int unsigned offsets;
  int unsigned target;
  int unsigned best;
  int unsigned best_offset;
  offsets = 24;
  void'($value$plusargs("offsets=%d", offsets));
  reset_block();
  u_apb.ready_limit = 20000;
  target = NODES - 1;
  best = 0;
  best_offset = 0;
  for (int unsigned offset = 0; offset < offsets; offset++) begin
    int unsigned waits;
    apb_write(REG_CTRL, 32'h1);
    for (int unsigned n = 0; n < NODES; n++) unknown_for_node(n, 2 * n);
    wait_datapath_out();
    wait_decisions_in();
    repeat (NODES + 64) @(posedge clk);

    for (int unsigned n = 0; n < NODES; n++) begin
      if (n != target) unknown_for_node(n, 2 * n + 1);
    end
    repeat (offset) @(posedge clk);
    node_read_in_range(target, NC_UNKNOWN, WAIT_NODE_READ, "node counter read", waits);
    $display("tb: node counter read at offset %0d: %0d wait states", offset, waits);
    if (waits > best) begin
      best = waits;
      best_offset = offset;
    end
    wait_decisions_in();
    repeat (64) @(posedge clk);
  end
  $display("tb: node counter read: worst %0d wait states at offset %0d, bound %0d", best,
           best_offset, WAIT_NODE_READ);

  // The burst must have held the read for most nodes, or the case was missed
  tb_check(best >= NODES - 16, $sformatf(
           "worst node counter read %0d wait states, the traffic did not reach the worst case", best
           ));
  report_waits();
endtask

// ============================================================================
// top_regbound_clear
// ============================================================================

// Read set up in the first active cycle after a pin reset or a flush. Each
// node is counted twice in a row, so the pass defers the first increment and
// the second finds it and takes the slot, and the pass takes two cycles per
// node.
task automatic read_after_release(string what, longint unsigned active);
  int unsigned waits;
  longint unsigned done;
  for (int unsigned n = 0; n < NODES; n++) begin
    unknown_for_node(n, 2 * n);
    unknown_for_node(n, 2 * n + 1);
  end
  node_read_in_range(NODES / 2, NC_UNKNOWN, NODE_READ_AFTER_ACTIVE + 8, what, waits);
  done = cycle;
  $display("tb: %s: %0d wait states, ended %0d cycles after the datapath became active", what,
           waits, done - active);
  tb_check(done - active <= NODE_READ_AFTER_ACTIVE, $sformatf(
           "%s ended %0d cycles after the datapath became active, bound %0d",
           what,
           done - active,
           NODE_READ_AFTER_ACTIVE
           ));
  tb_check(done - active > 2 * NODES - 32, $sformatf(
           "%s ended %0d cycles after the datapath became active, the pass was not stretched",
           what,
           done - active
           ));
  wait_decisions_in();
  repeat (64) @(posedge clk);
endtask

task automatic test_regbound_clear();
  u_apb.ready_limit = 20000;
  reset_block();

  // Pin reset, a node counter read in the first active cycle
  rst_n <= 1'b0;
  repeat (20) @(posedge clk);
  rst_n <= 1'b1;
  @(dp_released);
  read_after_release("node read after the pin reset", dp_release_cycle);

  // Flush, the same read in the first active cycle
  apb_write(REG_CTRL, 32'h1);
  @(flush_released);
  read_after_release("node read after a flush", flush_release_cycle);

`ifdef LRB_ROIB_R
  // TABLE_DATA at the start of the clear pass, for both tables
  begin
    logic [31:0] value;
    for (int unsigned table_sel = 0; table_sel < 2; table_sel++) begin
      rst_n <= 1'b0;
      repeat (20) @(posedge clk);
      rst_n <= 1'b1;
      @(dp_released);
      bounded_write(REG_TABLE_ADDR, 32'(table_sel) << TABLE_SEL_BIT, WAIT_WINDOW_REG,
                    "TABLE_ADDR in the clear pass");
      if (table_sel == 0) begin
        bounded_read(REG_TABLE_DATA, CLEAR_CYCLES + WAIT_CLEAR_EXTRA, "map read in the clear pass",
                     value);
        bounded_write(REG_TABLE_ADDR, 32'h0, WAIT_WINDOW_REG, "TABLE_ADDR");
        bounded_read(REG_TABLE_DATA, WAIT_MAP_READ, "map read", value);
      end else begin
        bounded_write(REG_TABLE_DATA, 32'h5, CLEAR_CYCLES + WAIT_CLEAR_EXTRA,
                      "server write in the clear pass");
        bounded_write(REG_TABLE_ADDR, 32'h1 << TABLE_SEL_BIT, WAIT_WINDOW_REG, "TABLE_ADDR");
        bounded_read(REG_TABLE_DATA, WAIT_SERVER_READ, "server read", value);
      end
    end
  end
`endif
  report_waits();
endtask

// ============================================================================
// top_regbound_held
// ============================================================================

// Every register group accessed with the record, monitor and decision
// streams held and decisions waiting at the input
task automatic test_regbound_held();
  event_opts_t opts;
  logic [31:0] value;
  logic [L1ID_W-1:0] l1id;
  u_apb.ready_limit = 20000;
  reset_block();
  enable_nodes(16, 3);
  u_farm.latency_mean  = 50;
  u_mon_sink.ready_pct = 0;
  u_dec_sink.ready_pct = 0;
  u_rec_sink.ready_pct = 0;
  apb_write(REG_MON_SEL, 32'h0002_0000);
  opts = fixed_opts(8, 1, 1);
  l1id = 32'h0C00_0000;
  for (int i = 0; i < 24; i++) begin
    wait_queue_below(4);
    send_event(l1id + i, opts);
  end
  repeat (20000) @(posedge clk);
  for (int n = 0; n < 32; n++) unknown_for_node(n, n);

  for (int pass = 0; pass < 4; pass++) begin
    bounded_read(REG_STATUS, WAIT_READ, "STATUS", value);
    bounded_read(REG_EPOCH, WAIT_READ, "EPOCH read", value);
    bounded_write(REG_EPOCH, value, WAIT_WRITE, "EPOCH write");
    bounded_read(REG_NODE_CFG + 16'(4 * pass), WAIT_READ, "NODE_CFG read", value);
    bounded_write(REG_NODE_CFG + 16'(4 * pass), value, WAIT_WRITE, "NODE_CFG write");
    bounded_write(REG_NODE_REVIVE, 32'(200 + pass), WAIT_WRITE, "NODE_REVIVE");
    bounded_read(REG_NODE_STAT + 16'(4 * pass), WAIT_READ, "NODE_STAT", value);
    bounded_read(REG_SLOTS_USED, WAIT_READ, "SLOTS_USED", value);
    bounded_read(REG_FREE_PAGES, WAIT_READ, "FREE_PAGES", value);
    bounded_read(REG_DEC_USED, WAIT_READ, "DEC_USED", value);
    bounded_read(REG_LINK_CNT + 16'(64 * pass), WAIT_READ, "link counter", value);
    bounded_read(REG_BLOCK_CNT + 16'(4 * pass), WAIT_READ, "block counter", value);
    bounded_read(REG_LOG_STATUS, WAIT_READ, "LOG_STATUS", value);
    bounded_read(REG_LOG_INFO, WAIT_READ, "LOG_INFO", value);
    bounded_write(REG_LOG_POP, 32'h0, WAIT_WRITE, "LOG_POP");
    bounded_read(REG_TIME, WAIT_READ, "TIME", value);
    // RECORDS counts a record at its pick, which the model sees only when
    // the record leaves, so only its wait states are checked here
    begin
      int unsigned waits;
      bounded_access(1'b0, node_counter_addr(pass, NC_RECORDS), '0, WAIT_NODE_READ,
                     "node counter read", value, waits);
      node_read_in_range(pass, NC_UNKNOWN, WAIT_NODE_READ, "node counter read", waits);
    end
    repeat (500) @(posedge clk);
  end
  tb_check(model.emitted < 24, $sformatf("all %0d records left with the streams held", model.emitted
           ));

  // CTRL.FLUSH completes at once, though the flush waits for the record in
  // progress, and the streams are then released
  bounded_write(REG_CTRL, 32'h1, WAIT_WRITE, "CTRL.FLUSH");
  bounded_read(REG_CTRL, WAIT_READ, "CTRL read", value);
  repeat (2000) @(posedge clk);
  bounded_read(REG_STATUS, WAIT_READ, "STATUS", value);
  u_rec_sink.ready_pct = 100;
  u_mon_sink.ready_pct = 100;
  u_dec_sink.ready_pct = 100;
  wait_datapath_out();
  drain();
  report_waits();
endtask

`ifdef LRB_ROIB_R
// ============================================================================
// top_regbound_tables
// ============================================================================

// Both tables written and read back with the request stream held for
// 100,000 cycles and records in flight, then every request checked
task automatic test_regbound_tables();
  longint unsigned hold_start;
  longint unsigned requests_before;
  int unsigned written[$];
  logic [31:0] value;
  u_apb.ready_limit = 20000;
  reset_block();
  enable_nodes(16, 3);
  u_farm.latency_mean = 200;
  req_sinks(100, 100, 100, 100);
  req_setup(2048, 12, default_map(2048));
  roi_traffic(32'h0D00_0000, 8, 8);
  drain_requests();

  // Hold the request stream and let records fill the builder
  u_req_sink.ready_pct = 0;
  hold_start = cycle;
  roi_traffic(32'h0D00_0100, 24, 24, 0);
  repeat (20000) @(posedge clk);
  requests_before = req_model.requests_seen;
  tb_check(req_tvalid === 1'b1, "no request presented while the stream is held");
  tb_check(req_model.pending.size() > 1, $sformatf(
           "%0d records owed requests with the stream held", req_model.pending.size()));

  // The spans written are those of the first and the last piece of each
  // record owed requests. The first piece of the record being split has been
  // read and its last one not, so an event split across the write would
  // show. Each span of 12 moves to an unused server, the last one is split
  // in two.
  for (int unsigned round = 0; round < 6; round++) begin
    int unsigned first;
    first = 12 * $urandom_range(169);
    if (round < 2 * req_model.pending.size()) begin
      req_event ev;
      int unsigned server;
      ev = req_model.pending[round/2];
      if (ev.cands.size() > 0 && ev.cands[0].size() > 0) begin
        server = ev.cands[0][(round%2==0)?0 : ev.cands[0].size()-1].data[47:40];
        if (12 * server + 11 < ROB_LIMIT) first = 12 * server;
      end
    end
    bounded_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'(first), WAIT_WINDOW_REG,
                  "TABLE_ADDR");
    for (int unsigned r = 0; r < 12; r++) begin
      req_servers[first+r] = (round == 5 && r >= 6) ? 250 : 200 + round;
      bounded_write(REG_TABLE_DATA, 32'(req_servers[first+r]), WAIT_SERVER_WRITE,
                    "server table write");
    end
    written.push_back(first);
    repeat ($urandom_range(2000, 200)) @(posedge clk);
  end

  // Map entries in use by the records in flight
  for (int unsigned i = 0; i < 8; i++) begin
    int unsigned index;
    index = recent_index();
    req_map[index] = draw_map_entry(index, default_map(2048));
    bounded_write(REG_TABLE_ADDR, 32'(index), WAIT_WINDOW_REG, "TABLE_ADDR");
    bounded_write(REG_TABLE_DATA, req_map[index], WAIT_MAP_WRITE, "map write");
    bounded_write(REG_TABLE_ADDR, 32'(index), WAIT_WINDOW_REG, "TABLE_ADDR");
    bounded_read(REG_TABLE_DATA, WAIT_MAP_READ, "map read", value);
    tb_check(value == req_map[index], $sformatf(
             "map entry %0d reads 0x%08h, written 0x%08h", index, value, req_map[index]));
  end

  // Server entries read back, the newest value of each
  foreach (written[w]) begin
    bounded_write(REG_TABLE_ADDR, (32'h1 << TABLE_SEL_BIT) | 32'(written[w]), WAIT_WINDOW_REG,
                  "TABLE_ADDR");
    for (int unsigned r = 0; r < 12; r++) begin
      bounded_read(REG_TABLE_DATA, WAIT_SERVER_READ, "server table read", value);
      tb_check(value == req_servers[written[w]+r], $sformatf(
               "server entry %0d reads %0d, written %0d",
               written[w] + r,
               value,
               req_servers[written[w]+r]
               ));
    end
  end
  bounded_read(REG_REQ_STATUS, WAIT_WINDOW_REG, "REQ_STATUS", value);
  bounded_read(REG_ROB_SPACE, WAIT_WINDOW_REG, "ROB_SPACE", value);

  while (cycle - hold_start < 100000) @(posedge clk);
  tb_check(
      req_model.requests_seen == requests_before, $sformatf(
      "%0d requests accepted while the stream was held", req_model.requests_seen - requests_before
      ));
  $display("tb: stream held %0d cycles, %0d records out, %0d owed requests", cycle - hold_start,
           model.emitted, req_model.pending.size());

  // Release, then more records over the new table
  u_req_sink.ready_pct = 70;
  roi_traffic(32'h0D00_0200, 24, 8);
  drain_requests();
  tb_check(req_model.pending.size() == 0, $sformatf(
           "%0d records still owed requests", req_model.pending.size()));
  $display("tb: server table versions: %0d, floor raised %0d times", req_model.server_snap.size(),
           req_model.floor_raises);
  tb_check(req_model.floor_raises > 0, "no event was seen to use a newer server table version");
  req_summary("tables under a held stream");
  report_waits();
  check_quiet_registers();
endtask
`endif

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_regbound_test(string name);
  return name inside {"top_regbound_node_read", "top_regbound_clear", "top_regbound_held",
                      "top_regbound_tables"};
endfunction

task automatic run_regbound_test(string name);
  case (name)
    "top_regbound_node_read": test_regbound_node_read();
    "top_regbound_clear":     test_regbound_clear();
    "top_regbound_held":      test_regbound_held();
`ifdef LRB_ROIB_R
    "top_regbound_tables":    test_regbound_tables();
`endif
    default:                  $fatal(1, "tb: no test named %s", name);
  endcase
endtask

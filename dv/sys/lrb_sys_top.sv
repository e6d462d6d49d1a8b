// ============================================================================
// lrb_sys_top.sv
// Several chips on shared links, split by L1ID
// ============================================================================

`ifndef LRB_SYS_CHIPS
`define LRB_SYS_CHIPS 3
`endif

module lrb_sys_top;

  import lrb_pkg::*;
  import lrb_frag_pkg::*;
  import lrb_sys_pkg::*;

  // Every chip is the reduced build, so the runs stay short
  localparam cfg_t CFG = CFG_REDUCED;
  localparam int unsigned CHIPS = `LRB_SYS_CHIPS;
  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned NODES = CFG.nodes;
  localparam int unsigned MAX_WAIT = 1000;

  // ==========================================================================
  // Clock and resets
  // ==========================================================================

  logic clk = 1'b0;
  longint unsigned cycle = 0;
  always #1 clk = ~clk;

  logic link_rst_n = 1'b0;
  logic [CHIPS-1:0] chip_rst_n = '0;

  lrb_sys_board board;

  // Per-chip reference model hooks, left empty unless a model is attached
  lrb_sys_hook g_hooks[CHIPS];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (board != null) board.now = cycle;
  end

  // ==========================================================================
  // Shared links
  // ==========================================================================

  logic [LINKS-1:0][WORD_W-1:0] link_data;
  logic [LINKS-1:0]             link_ctrl;
  logic [LINKS-1:0]             link_valid;
  logic [LINKS-1:0]             link_xoff;
  logic [CHIPS-1:0][ LINKS-1:0] chip_xoff;
  logic [CHIPS-1:0]             chip_busy;
  logic                         busy;

  // A chip not yet in the system is left out of the OR
  logic [CHIPS-1:0]             attached = '1;

  always_comb begin
    link_xoff = '0;
    busy = 1'b0;
    for (int c = 0; c < CHIPS; c++) begin
      if (attached[c]) begin
        link_xoff |= chip_xoff[c];
        busy |= chip_busy[c];
      end
    end
  end

  lrb_sys_job job_q[LINKS][$];
  bit link_active[LINKS];

  for (genvar k = 0; k < LINKS; k++) begin : g_link
    lrb_link_bfm #(
        .LINK(k)
    ) u_bfm (
        .clk_i  (clk),
        .rst_ni (link_rst_n),
        .data_o (link_data[k]),
        .ctrl_o (link_ctrl[k]),
        .valid_o(link_valid[k]),
        .xoff_i (link_xoff[k])
    );

    initial begin
      link_active[k] = 1'b0;
      forever begin
        lrb_sys_job job;
        while (job_q[k].size() == 0) @(posedge clk);
        job = job_q[k][0];
        link_active[k] = 1'b1;
        case (job.kind)
          SJ_SEND:       u_bfm.send(job.words);
          SJ_AT:         while (cycle < job.arg) u_bfm.gap(1);
          SJ_GAP:        u_bfm.gap(int'(job.arg));
          SJ_BAD_HEADER: u_bfm.send_bad_header(job.words, int'(job.arg), job.mask);
          SJ_TRUNCATED:  u_bfm.send_truncated(job.words, int'(job.arg));
          SJ_OVERSIZE:   u_bfm.send_oversize(job.words, int'(job.arg));
          SJ_NO_END:     u_bfm.send_no_end(job.words);
          SJ_GARBAGE:    u_bfm.send_garbage(int'(job.arg));
          SJ_DUPLICATE:  u_bfm.send_duplicate(job.words);
          SJ_SILENT:     u_bfm.go_silent(int'(job.arg));
          default:       $fatal(1, "sys: link job kind %0d", job.kind);
        endcase
        void'(job_q[k].pop_front());

        // Drop valid here when nothing follows. Left to the model, a job
        // queued in the next cycle keeps the end word valid for a second
        // cycle, which the receiver counts as garbage.
        if (job_q[k].size() == 0) u_bfm.gap(1);
        link_active[k] = 1'b0;
      end
    end

    always @(posedge clk) begin
      if (board != null && link_valid[k] === 1'b1) board.wire_word(k, link_data[k], link_ctrl[k]);
    end
  end

  // ==========================================================================
  // Chips
  // ==========================================================================

  logic [CHIP_COUNT_W-1:0] strap_count[CHIPS];
  logic [CHIP_INDEX_W-1:0] strap_index[CHIPS];
  lrb_sys_apb_req apb_q[CHIPS][$];
  int unsigned rec_ready_pct[CHIPS];
  int unsigned dec_ready_pct[CHIPS];
  int unsigned node_latency[CHIPS];
  int unsigned chip_pending[CHIPS];
  longint unsigned chip_xoff_cycles[CHIPS];
  longint unsigned chip_link_cycles[CHIPS];
  bit measuring = 1'b0;

  initial begin
    for (int c = 0; c < CHIPS; c++) begin
      strap_count[c]   = CHIP_COUNT_W'(CHIPS);
      strap_index[c]   = CHIP_INDEX_W'(c);
      rec_ready_pct[c] = 100;
      dec_ready_pct[c] = 100;
      node_latency[c]  = 200;
    end
  end

  for (genvar c = 0; c < CHIPS; c++) begin : g_chip
    lrb_sys_chip #(
        .CFG  (CFG),
        .INDEX(c)
    ) u_chip (
        .clk_i       (clk),
        .rst_ni      (chip_rst_n[c]),
        .chip_count_i(strap_count[c]),
        .chip_index_i(strap_index[c]),
        .link_data_i (link_data),
        .link_ctrl_i (link_ctrl),
        .link_valid_i(link_valid),
        .link_xoff_o (chip_xoff[c]),
        .busy_o      (chip_busy[c])
    );

    initial begin
      wait (board != null);
      u_chip.board = board;
    end

    always @(posedge clk) begin
      u_chip.u_rec_sink.ready_pct = rec_ready_pct[c];
      u_chip.u_dec_sink.ready_pct = dec_ready_pct[c];
      u_chip.u_farm.latency_mean  = node_latency[c];
      u_chip.measuring            = measuring;
      chip_pending[c]             = u_chip.u_farm.pending_count() + (u_chip.in_packet ? 1 : 0);
      chip_xoff_cycles[c]         = u_chip.xoff_link_cycles;
      chip_link_cycles[c]         = u_chip.link_cycles;
      u_chip.hook                 = g_hooks[c];
      while (apb_q[c].size() > 0) u_chip.apb_q.push_back(apb_q[c].pop_front());
    end
  end

`ifdef LRB_SYS_MODEL
  `include "lrb_sys_model_hook.svh"
`endif

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic apb_access(input int unsigned c, input bit write, input logic [15:0] addr,
                            input logic [31:0] data, input logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    lrb_sys_apb_req req;
    req = new();
    req.write = write;
    req.addr = addr;
    req.wdata = data;
    req.strb = strb;
    req.done = 1'b0;
    apb_q[c].push_back(req);
    while (!req.done) @(posedge clk);
    rdata = req.rdata;
    err   = req.err;
  endtask

  task automatic write_reg(input int unsigned c, input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb_access(c, 1'b1, addr, data, 4'hF, unused, err);
    board.check(!err, $sformatf("chip %0d: PSLVERR on write of 0x%08h to 0x%04h", c, data, addr));
  endtask

  task automatic read_reg(input int unsigned c, input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb_access(c, 1'b0, addr, '0, 4'h0, data, err);
    board.check(!err, $sformatf("chip %0d: PSLVERR on read of 0x%04h", c, addr));
  endtask

  // ==========================================================================
  // Bring-up and change of N
  // ==========================================================================

  int unsigned count_now = CHIPS;
  int unsigned nodes_per_chip = 8;
  int unsigned node_credit = 8;
  int unsigned timeout_cycles = 72000;

  // Straps of a chip in reset, which its model reads at once
  function automatic void set_chip_straps(int unsigned c, int unsigned count, int unsigned index);
    strap_count[c] = CHIP_COUNT_W'(count);
    strap_index[c] = CHIP_INDEX_W'(index);
`ifdef LRB_SYS_MODEL
    if (chip_model(c) != null) chip_model(c).set_straps(count, index);
`endif
  endfunction

  task automatic check_held(int unsigned c, int unsigned count);
    logic [31:0] status;
    read_reg(c, SYS_REG_STATUS, status);
    if (count > 1) begin
      board.check(status[SYS_STATUS_HELD] && chip_xoff[c] == '1 && chip_busy[c], $sformatf(
                  "chip %0d: not held after reset at N = %0d (STATUS 0x%08h, XOFF 0x%0h, BUSY %0b)",
                  c,
                  count,
                  status,
                  chip_xoff[c],
                  chip_busy[c]
                  ));
    end else begin
      board.check(!status[SYS_STATUS_HELD], $sformatf(
                  "chip %0d: held at N = 1 (STATUS 0x%08h)", c, status));
    end
  endtask

  task automatic check_chip_reg(int unsigned c, int unsigned count, int unsigned index);
    logic [31:0] value;
    read_reg(c, SYS_REG_CHIP, value);
    board.check(chip_reg_count(value, 0) == count && chip_reg_index(value, 0
                ) == index && chip_reg_count(value, 1) == count && chip_reg_index(value, 1
                ) == index, $sformatf(
                "chip %0d: CHIP reads 0x%08h, expected N %0d k %0d written and in effect",
                c,
                value,
                count,
                index
                ));
  endtask

  task automatic configure(int unsigned c);
    for (int n = 0; n < nodes_per_chip && n < NODES; n++) begin
      write_reg(c, SYS_REG_NODE_CFG + 16'(4 * n), (32'd1 << 16) | (32'd1 << 8) | 32'(node_credit));
    end
    write_reg(c, SYS_REG_TIMEOUT, 32'(timeout_cycles));
  endtask

  task automatic run_chip(int unsigned c);
    write_reg(c, SYS_REG_CTRL, 32'd1 << SYS_CTRL_RUN);
  endtask

  task automatic wait_links_open(string what);
    int unsigned waited;
    waited = 0;
    while (link_xoff != '0 && waited < MAX_WAIT) begin
      @(posedge clk);
      waited++;
    end
    board.check(link_xoff == '0, $sformatf(
                "XOFF 0x%0h still raised %0d cycles after %s", link_xoff, MAX_WAIT, what));
  endtask

  // Straps set, every chip reset, configured, then started
  task automatic bring_up();
    chip_rst_n <= '0;
    link_rst_n <= 1'b0;
    repeat (20) @(posedge clk);
    link_rst_n <= 1'b1;
    for (int c = 0; c < CHIPS; c++) if (attached[c]) chip_rst_n[c] <= 1'b1;
    repeat (20) @(posedge clk);
    for (int c = 0; c < CHIPS; c++) if (attached[c]) check_held(c, strap_count[c]);
    for (int c = 0; c < CHIPS; c++) if (attached[c]) configure(c);
    for (int c = 0; c < CHIPS; c++)
      if (attached[c]) check_chip_reg(c, strap_count[c], strap_index[c]);
    for (int c = 0; c < CHIPS; c++) if (attached[c] && strap_count[c] > 1) run_chip(c);
    wait_links_open("RUN on every chip");
    board.set_count(count_now, cycle);
  endtask

  // CHIP, then FLUSH, then flush-done, then RUN, each on every chip
  task automatic change_count(int unsigned count, bit [15:0] chip_mask);
    longint unsigned first_flush;
    bit done[CHIPS];
    int unsigned old_count;
    old_count = count_now;
    for (int c = 0; c < CHIPS; c++)
      if (chip_mask[c]) write_reg(c, SYS_REG_CHIP, chip_reg(count, c));
    first_flush = cycle;
    for (int c = 0; c < CHIPS; c++) begin
      if (chip_mask[c]) write_reg(c, SYS_REG_CTRL, 32'd1 << SYS_CTRL_FLUSH);
      repeat ($urandom_range(40, 5)) @(posedge clk);
    end
    foreach (done[c]) done[c] = !chip_mask[c];
    for (int waited = 0; waited < 200_000; waited += 8) begin
      bit all;
      all = 1'b1;
      for (int c = 0; c < CHIPS; c++) begin
        logic [31:0] status;
        if (done[c]) continue;
        read_reg(c, SYS_REG_STATUS, status);
        if (status[SYS_STATUS_FLUSH_DONE]) begin
          done[c] = 1'b1;
          $display("sys: chip %0d flush done at cycle %0d", c, cycle);
        end else all = 1'b0;
      end
      if (all) break;
      repeat (8) @(posedge clk);
    end
    foreach (done[c]) board.check(done[c], $sformatf("chip %0d: flush never done", c));
    for (int c = 0; c < CHIPS; c++) begin
      if (chip_mask[c])
        board.check(chip_xoff[c] == '1, $sformatf(
                    "chip %0d: links released before RUN at N = %0d", c, count));
    end
    for (int c = 0; c < CHIPS; c++) if (chip_mask[c]) check_chip_reg(c, count, c);
    for (int c = 0; c < CHIPS; c++) if (chip_mask[c]) run_chip(c);
    wait_links_open("RUN after the change");
    count_now = count;
    board.set_count(count, cycle);
    board.add_barrier(first_flush, cycle, old_count, count, '1);
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  // Job without words; an empty queue literal as an argument is refused by
  // the coverage build
  link_word_t no_words[$];

  function automatic void push_job(int k, sys_job_e kind, link_word_t words[$] = no_words,
                                   longint unsigned arg = 0, logic [WORD_W-1:0] mask = '0);
    lrb_sys_job job;
    job = new();
    job.kind = kind;
    job.words = words;
    job.arg = arg;
    job.mask = mask;
    job_q[k].push_back(job);
  endfunction

  function automatic lrb_frag make_frag(int k, logic [L1ID_W-1:0] l1id, logic [BCID_W-1:0] bcid,
                                        logic [TTYPE_W-1:0] ttype, int data_words,
                                        int status_words);
    lrb_frag frag;
    frag = new(k, l1id);
    frag.bcid = bcid;
    frag.ttype = ttype;
    frag.evtype = $urandom;
    frag.data_first = 1'($urandom);
    frag.fill(data_words, status_words);
    return frag;
  endfunction

  typedef struct {
    int min_data;
    int max_data;
    int max_status;
    int skew;
  } traffic_t;

  function automatic traffic_t default_traffic();
    traffic_t t;
    t.min_data   = 0;
    t.max_data   = 24;
    t.max_status = 3;
    t.skew       = 4;
    return t;
  endfunction

  // One event on every link of mask, no earlier than cycle `at`
  function automatic void send_event(logic [L1ID_W-1:0] l1id, traffic_t t, longint unsigned at = 0,
                                     logic [LINKS-1:0] mask = '1);
    logic [ BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    bcid  = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      if (!mask[k]) continue;
      frag = make_frag(k, l1id, bcid, ttype, $urandom_range(t.max_data, t.min_data),
                       $urandom_range(t.max_status));
      if (at > 0) push_job(k, SJ_AT, no_words, at + $urandom_range(t.skew));
      else if (t.skew > 0) push_job(k, SJ_GAP, no_words, $urandom_range(t.skew));
      push_job(k, SJ_SEND, frag.build());
    end
  endfunction

  function automatic bit links_busy();
    for (int k = 0; k < LINKS; k++) if (job_q[k].size() > 0 || link_active[k]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic wait_queue_below(int unsigned depth);
    bit deep;
    do begin
      deep = 1'b0;
      for (int k = 0; k < LINKS; k++) if (job_q[k].size() > depth) deep = 1'b1;
      if (deep) @(posedge clk);
    end while (deep);
  endtask

  // Links idle, every event out, every decision through
  task automatic drain(longint unsigned limit = 400_000);
    longint unsigned start;
    bit quiet;
    while (links_busy()) @(posedge clk);
    start = cycle;
    do begin
      repeat (16) @(posedge clk);
      quiet = board.all_recorded();
      for (int c = 0; c < CHIPS; c++) if (chip_pending[c] != 0) quiet = 1'b0;
    end while (!quiet && cycle - start < limit);
    board.check(quiet, $sformatf("not quiet %0d cycles after the last link word", limit));
    repeat (200) @(posedge clk);
  endtask

  // ==========================================================================
  // System checks
  // ==========================================================================

  task automatic check_foreign(int unsigned c);
    for (int k = 0; k < LINKS; k++) begin
      logic [31:0] value;
      read_reg(c, SYS_REG_LINK_CNT + 16'(64 * k + 4 * SYS_LC_FOREIGN), value);
      board.check(value == 32'(board.foreign[c][k]), $sformatf(
                  "chip %0d link %0d: FOREIGN reads %0d, %0d fragments of other chips sent",
                  c,
                  k,
                  value,
                  board.foreign[c][k]
                  ));
    end
  endtask

  task automatic check_records_counter(int unsigned c);
    logic [31:0] value;
    read_reg(c, SYS_REG_BLOCK_CNT + 16'(4 * SYS_BC_RECORDS), value);
    board.check(value == 32'(board.chip_records[c]), $sformatf(
                "chip %0d: RECORDS reads %0d, %0d records seen", c, value, board.chip_records[c]));
  endtask

  // One record per L1ID from its owner, and one decision per record
  task automatic system_checks(bit foreign_exact = 1'b1);
    int unsigned missing;
    int unsigned excused;
    board.check_one_record_each(missing, excused);
    board.check_decisions();
    board.check(
        board.fates_pending() == 0, $sformatf(
        "%0d fragments expected to be dropped or placed elsewhere never came", board.fates_pending()
        ));
    $display("sys: %0d L1IDs on the links, %0d fragments, %0d without a record, %0d near a barrier",
             board.first_start.size(), board.wire_frags, missing, excused);
    $display("sys: %0d records without a decision, each cut off by its chip's flush or reset",
             board.decisions_excused);
    for (int c = 0; c < CHIPS; c++) begin
      if (!attached[c]) continue;
      $display("sys: chip %0d sent %0d records and %0d decisions", c, board.chip_records[c],
               board.chip_decisions[c]);
      if (foreign_exact) check_foreign(c);
    end
`ifdef LRB_SYS_MODEL
    check_model_registers();
`endif
  endtask

  task automatic finish_test(string name);
    for (int c = 0; c < CHIPS; c++) begin
      if (g_hooks[c] != null) begin
        int unsigned hook_errors;
        hook_errors = g_hooks[c].final_checks();
        board.check(hook_errors == 0, $sformatf("chip %0d: model reports %0d errors", c, hook_errors
                    ));
      end
    end
    $display("sys: %0d chips, %0d cycles, %0d checks", CHIPS, cycle, board.checks);
    if (board.errors == 0) $display("LRB-TEST PASS %s checks=%0d", name, board.checks);
    else $display("LRB-TEST FAIL %s errors=%0d checks=%0d", name, board.errors, board.checks);
    $finish;
  endtask


  // ==========================================================================
  // Tests
  // ==========================================================================

  string test_name;
  longint unsigned max_cycles = 4_000_000;

  `include "lrb_sys_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) begin
      if (!$value$plusargs("LRB_TEST=%s", test_name)) test_name = "sys_basic";
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    board = new(LINKS, CHIPS, CHIPS);
`ifdef LRB_SYS_MODEL
    attach_models(test_name);
`endif
    $display("sys: test %s, %0d chips of the reduced build, %0d links, %0d slots, %0d pages",
             test_name, CHIPS, LINKS, CFG.slots, CFG.pages);
    run_test(test_name);
    finish_test(test_name);
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cycle >= max_cycles) begin
        $fatal(1, "sys: watchdog, test %s still running after %0d cycles", test_name, cycle);
      end
    end
  end

endmodule

// ============================================================================
// lrb_csr_log_tb.sv
// Error log and per-node counter testbench
// ============================================================================

module lrb_csr_log_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
);

  localparam int LINKS = CFG.links;
  localparam int NODES = CFG.nodes;
  localparam int Sources = MAX_LINKS + 4;
  localparam int LogDepth = 256;
  localparam int NodeCounters = 9;
  localparam int Watchdog = 3_000_000;

  localparam int A_LOG_STATUS = 'h2800;
  localparam int A_LOG_LOST = 'h2804;
  localparam int A_TIME = 'h2808;
  localparam int A_LOG_L1ID = 'h2810;
  localparam int A_LOG_TIME = 'h2814;
  localparam int A_LOG_INFO = 'h2818;
  localparam int A_LOG_POP = 'h281C;

  function automatic int node_addr(int n, int c);
    return 'h4000 + 64 * n + 4 * c;
  endfunction

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "lrb_csr_log_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  logic                                       psel_i = 1'b0;
  logic                                       penable_i = 1'b0;
  logic                                       pwrite_i = 1'b0;
  logic          [APB_ADDR_W-1:0]             paddr_i = '0;
  logic          [APB_DATA_W-1:0]             pwdata_i = '0;
  logic          [           3:0]             pstrb_i = '0;
  logic          [APB_DATA_W-1:0]             prdata_o;
  logic                                       pready_o;
  logic                                       pslverr_o;
  rx_cfg_t                                    rx_cfg_o;
  logic          [     LINKS-1:0][WORD_W-1:0] src_id_o;
  logic          [     LINKS-1:0]             link_en_o;
  logic          [   STAMP_W-1:0]             timeout_o;
  marks_t                                     marks_o;
  reserve_t                                   reserve_o;
  dec_cfg_t                                   dec_cfg_o;
  node_cfg_t     [     NODES-1:0]             node_cfg_o;
  logic                                       revive_valid_o;
  logic          [    NODE_W-1:0]             revive_node_o;
  mon_sel_t                                   mon_sel_o;
  logic                                       robreq_win_valid_o;
  win_req_t                                   robreq_win_o;
  logic                                       robreq_win_rsp_valid_i = 1'b0;
  logic                                       quiesce_o;
  logic                                       dp_rst_req_o;
  logic                                       dp_active;
  logic                                       dp_rst_n;
  chip_t                                      chip_eff_o;
  logic                                       held_o;
  node_stat_t    [     NODES-1:0]             node_stat_i = '0;
  rx_evt_t       [     LINKS-1:0]             rx_evt_i = '0;
  asm_evt_t      [     LINKS-1:0]             asm_evt_i = '0;
  rec_link_evt_t [     LINKS-1:0]             rec_link_evt_i = '0;
  rx_rpt_t       [     LINKS-1:0]             rx_rpt_i = '0;
  asm_rpt_t                                   asm_rpt_i = '0;
  rec_rpt_t                                   rec_rpt_i = '0;
  dec_rpt_t                                   dec_rpt_i = '0;
  node_dead_t                                 node_dead_i = '0;
  logic                                       credit_ret_valid_i = 1'b0;
  logic          [    NODE_W-1:0]             credit_ret_node_i = '0;
  logic                                       credit_ret_miss_i = 1'b0;

  lrb_csr #(
      .CFG(CFG)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .dp_rst_ni             (dp_rst_n),
      .chip_strap_i          (CHIP_SINGLE),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (3'b0),
      .prdata_o              (prdata_o),
      .pready_o              (pready_o),
      .pslverr_o             (pslverr_o),
      .rx_cfg_o              (rx_cfg_o),
      .src_id_o              (src_id_o),
      .link_en_o             (link_en_o),
      .timeout_o             (timeout_o),
      .marks_o               (marks_o),
      .reserve_o             (reserve_o),
      .dec_cfg_o             (dec_cfg_o),
      .node_cfg_o            (node_cfg_o),
      .revive_valid_o        (revive_valid_o),
      .revive_node_o         (revive_node_o),
      .mon_sel_o             (mon_sel_o),
      .chip_eff_o            (chip_eff_o),
      .held_o                (held_o),
      .robreq_win_valid_o    (robreq_win_valid_o),
      .robreq_win_o          (robreq_win_o),
      .robreq_win_rsp_valid_i(robreq_win_rsp_valid_i),
      .robreq_win_rsp_i      ('0),
      .quiesce_o             (quiesce_o),
      .rec_quiet_i           (1'b1),
      .dec_quiet_i           (1'b1),
      .dp_rst_req_o          (dp_rst_req_o),
      .dp_active_i           (dp_active),
      .free_pages_i          ('0),
      .slots_used_i          ('0),
      .dec_used_i            ('0),
      .busy_i                (1'b0),
      .node_stat_i           (node_stat_i),
      .rx_evt_i              (rx_evt_i),
      .asm_evt_i             (asm_evt_i),
      .rec_evt_i             ('0),
      .rec_link_evt_i        (rec_link_evt_i),
      .dec_evt_i             ('0),
      .rx_rpt_i              (rx_rpt_i),
      .asm_rpt_i             (asm_rpt_i),
      .rec_rpt_i             (rec_rpt_i),
      .dec_rpt_i             (dec_rpt_i),
      .node_dead_i           (node_dead_i),
      .credit_ret_valid_i    (credit_ret_valid_i),
      .credit_ret_node_i     (credit_ret_node_i),
      .credit_ret_miss_i     (credit_ret_miss_i)
  );

  // ==========================================================================
  // Stub datapath and window
  // ==========================================================================

  logic dp_hold = 1'b0;

  lrb_rst_sync u_dp_rst (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .soft_rst_i(dp_rst_req_o || dp_hold),
      .rst_no    (dp_rst_n)
  );

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dp_active <= 1'b0;
    end else begin
      dp_active <= 1'b1;
    end
  end

  always @(posedge clk) begin
    #1 robreq_win_rsp_valid_i = robreq_win_valid_o;
  end

  // ==========================================================================
  // Random numbers and checks
  // ==========================================================================

  int unsigned rng_state = 32'h2545_F491;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int permille);
    return int'(rnd() % 1000) < permille;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  int checks = 0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("lrb_csr_log_tb: cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $fatal(1, "lrb_csr_log_tb: too many errors");
      end
    end
  endfunction

  // ==========================================================================
  // Report stimulus
  // ==========================================================================

  // Rates in permille per cycle and source
  int rate_link = 0;
  int rate_asm = 0;
  int rate_rec = 0;
  int rate_dec = 0;
  int rate_dead = 0;
  int rate_miss = 0;
  bit hot_nodes = 1'b0;
  int hot_node = 0;
  // Flood: every group gets an update in every cycle, for one node or spread
  bit flood = 1'b0;
  bit flood_spread = 1'b0;

  function automatic logic [NODE_W-1:0] draw_node();
    if (flood) return flood_spread ? NODE_W'(pick(0, NODES - 1)) : NODE_W'(hot_node);
    if (hot_nodes && chance(700)) return NODE_W'(hot_node + pick(0, 1));
    // A few decisions name a node beyond the node count
    if (chance(20)) return NODE_W'(rnd());
    return NODE_W'(pick(0, NODES - 1));
  endfunction

  task automatic clear_reports();
    rx_rpt_i           = '0;
    asm_rpt_i          = '0;
    rec_rpt_i          = '0;
    dec_rpt_i          = '0;
    node_dead_i        = '0;
    credit_ret_valid_i = 1'b0;
    credit_ret_miss_i  = 1'b0;
  endtask

  // Units report nothing while the datapath is in reset
  task automatic draw_reports();
    clear_reports();
    if (!dp_active) return;
    for (int k = 0; k < LINKS; k++) begin
      rx_rpt_i[k].l1id = rnd();
      if (chance(rate_link)) begin
        rx_rpt_i[k].evt = rx_evt_t'(pick(1, 7));
      end
    end
    asm_rpt_i.l1id  = rnd();
    asm_rpt_i.link  = LINK_W'(pick(0, LINKS - 1));
    asm_rpt_i.check = rx_check_t'(rnd());
    asm_rpt_i.evt   = asm_evt_t'(rnd());
    asm_rpt_i.valid = chance(rate_asm);
    if (chance(500)) begin
      asm_rpt_i.check = rx_check_t'(rnd() & rnd() & rnd());
      asm_rpt_i.evt   = asm_evt_t'(rnd() & rnd());
    end
    if (asm_rpt_i.evt.dofl) begin
      asm_rpt_i.page_refused = chance(500);
    end else begin
      asm_rpt_i.page_refused = 1'b0;
    end
    rec_rpt_i.l1id     = rnd();
    rec_rpt_i.node     = draw_node();
    rec_rpt_i.tout     = chance(300);
    rec_rpt_i.missing  = chance(200) ? '0 : MAX_LINKS'(rnd());
    rec_rpt_i.bcmm     = chance(500) ? '0 : MAX_LINKS'(rnd());
    rec_rpt_i.valid    = chance(rate_rec);
    dec_rpt_i.l1id     = rnd();
    dec_rpt_i.node     = draw_node();
    dec_rpt_i.new_node = NODE_W'(rnd());
    if (chance(rate_dec)) begin
      // Mostly one result, as the write stage makes, sometimes several
      dec_rpt_i.evt = chance(900) ? dec_evt_t'(8'h1 << pick(0, 6)) : dec_evt_t'(rnd());
    end
    node_dead_i.node   = draw_node();
    node_dead_i.valid  = chance(rate_dead);
    credit_ret_node_i  = draw_node();
    credit_ret_valid_i = chance(rate_miss);
    credit_ret_miss_i  = chance(700);
    if (flood) begin
      rec_rpt_i.valid    = 1'b1;
      dec_rpt_i.evt      = dec_evt_t'(8'h1 << pick(0, 6));
      credit_ret_valid_i = 1'b1;
      credit_ret_miss_i  = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    #1 draw_reports();
  end

  task automatic set_rates(int link, int asm_rate, int rec, int dec, int dead, int miss);
    rate_link = link;
    rate_asm  = asm_rate;
    rate_rec  = rec;
    rate_dec  = dec;
    rate_dead = dead;
    rate_miss = miss;
  endtask

  // ==========================================================================
  // Error log model
  // ==========================================================================

  typedef struct {
    logic [7:0]  code;
    logic [3:0]  link;
    logic [31:0] l1id;
    logic [31:0] stamp;
    logic [15:0] detail;
  } log_entry_t;

  log_entry_t        in_stage           [Sources] [$];
  log_entry_t        hold               [Sources] [$];
  int                turn = 0;
  bit                entry_valid = 1'b0;
  log_entry_t        entry_reg;
  log_entry_t        log_fifo           [      $];
  longint            lost = 0;
  longint            lost_history       [      3];
  logic       [31:0] model_time = '0;
  int                pops_done = 0;
  int                entries_seen = 0;
  int                reports_lost = 0;
  int                full_losses = 0;
  longint            longest_wait = 0;

  function automatic log_entry_t make(int code, int link, logic [31:0] l1id, logic [15:0] detail);
    log_entry_t e;
    e.code   = 8'(code);
    e.link   = 4'(link);
    e.l1id   = l1id;
    e.stamp  = model_time;
    e.detail = detail;
    return e;
  endfunction

  function automatic int lowest(logic [15:0] bits);
    for (int k = 0; k < 16; k++) begin
      if (bits[k]) return k;
    end
    return 0;
  endfunction

  // Entries of one cycle's reports, by source, codes ascending
  function automatic void sample_reports();
    logic [8:0] chk;
    for (int s = 0; s < Sources; s++) begin
      in_stage[s].delete();
    end
    for (int k = 0; k < LINKS; k++) begin
      if (rx_rpt_i[k].evt.garbage) in_stage[k].push_back(make('h01, k, rx_rpt_i[k].l1id, 0));
      if (rx_rpt_i[k].evt.short_drop) in_stage[k].push_back(make('h02, k, rx_rpt_i[k].l1id, 0));
      if (rx_rpt_i[k].evt.fifo_ovf) in_stage[k].push_back(make('h03, k, rx_rpt_i[k].l1id, 0));
    end
    if (asm_rpt_i.valid) begin
      chk = {
        asm_rpt_i.check.fifo_ovf,
        asm_rpt_i.check.oversize,
        asm_rpt_i.check.garbage,
        asm_rpt_i.check.truncated,
        asm_rpt_i.check.count_err,
        asm_rpt_i.check.src_id_err,
        asm_rpt_i.check.version_err,
        asm_rpt_i.check.size_err,
        asm_rpt_i.check.marker_err
      };
      for (int b = 0; b < 9; b++) begin
        if (chk[b]) in_stage[16].push_back(make('h10 + b, asm_rpt_i.link, asm_rpt_i.l1id, 0));
      end
      if (asm_rpt_i.page_refused) begin
        in_stage[16].push_back(make('h19, asm_rpt_i.link, asm_rpt_i.l1id, 0));
      end
      if (asm_rpt_i.evt.evmm) in_stage[16].push_back(make('h1A, asm_rpt_i.link, asm_rpt_i.l1id, 0));
      if (asm_rpt_i.evt.dup) in_stage[16].push_back(make('h1B, asm_rpt_i.link, asm_rpt_i.l1id, 0));
      if (asm_rpt_i.evt.late) in_stage[16].push_back(make('h1C, asm_rpt_i.link, asm_rpt_i.l1id, 0));
      if (asm_rpt_i.evt.window_drop) begin
        in_stage[16].push_back(make('h1D, asm_rpt_i.link, asm_rpt_i.l1id, 0));
      end
      if (asm_rpt_i.evt.dofl && !asm_rpt_i.check.oversize && !asm_rpt_i.check.fifo_ovf &&
          !asm_rpt_i.page_refused) begin
        in_stage[16].push_back(make('h1E, asm_rpt_i.link, asm_rpt_i.l1id, 0));
      end
    end
    if (rec_rpt_i.valid) begin
      if (rec_rpt_i.tout) begin
        in_stage[17].push_back(make(
                               'h20, lowest(rec_rpt_i.missing), rec_rpt_i.l1id, rec_rpt_i.missing));
      end
      if (rec_rpt_i.bcmm != 0) begin
        in_stage[17].push_back(make('h21, lowest(rec_rpt_i.bcmm), rec_rpt_i.l1id, rec_rpt_i.bcmm));
      end
    end
    begin
      logic [5:0] d;
      d = {
        dec_rpt_i.evt.reassigned,
        dec_rpt_i.evt.forced,
        dec_rpt_i.evt.wrong_node,
        dec_rpt_i.evt.duplicate,
        dec_rpt_i.evt.stale,
        dec_rpt_i.evt.unknown
      };
      for (int b = 0; b < 6; b++) begin
        if (d[b]) begin
          in_stage[18].push_back(make(
                                 'h30 + b,
                                 0,
                                 dec_rpt_i.l1id,
                                 (b == 5) ? {dec_rpt_i.new_node, dec_rpt_i.node} :
                                      16'(dec_rpt_i.node)
                                 ));
        end
      end
    end
    if (node_dead_i.valid) in_stage[19].push_back(make('h38, 0, '0, 16'(node_dead_i.node)));
  endfunction

  function automatic void reset_log_model();
    for (int s = 0; s < Sources; s++) begin
      in_stage[s].delete();
      hold[s].delete();
    end
    turn        = 0;
    entry_valid = 1'b0;
    log_fifo.delete();
    lost         = 0;
    model_time   = '0;
    lost_history = '{0, 0, 0};
  endfunction

  // One clock edge of the log, from the state of the cycle that ends at it
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_log_model();
    end else begin
      int grant;
      int held_before;
      bit pop;
      bit full;
      grant = -1;
      for (int s = turn; s < Sources && grant < 0; s++) begin
        if (hold[s].size() > 0) grant = s;
      end
      for (int s = 0; s < turn && grant < 0; s++) begin
        if (hold[s].size() > 0) grant = s;
      end

      // Pop, then the push of the entry written this cycle
      pop  = psel_i && penable_i && pwrite_i && pready_o && (int'(paddr_i) == A_LOG_POP);
      full = (log_fifo.size() == LogDepth);
      if (pop && log_fifo.size() > 0) begin
        void'(log_fifo.pop_front());
        pops_done++;
      end
      if (entry_valid) begin
        entries_seen++;
        if (full) begin
          lost++;
          full_losses++;
        end else begin
          log_fifo.push_back(entry_reg);
        end
        // Written in this cycle, so counted from the next one
        if (model_time + 1 - entry_reg.stamp > longest_wait) begin
          longest_wait = model_time + 1 - entry_reg.stamp;
        end
        check(model_time + 1 - entry_reg.stamp <= 85, $sformatf(
              "entry of time %0d counted %0d cycles after its report",
              entry_reg.stamp,
              model_time + 1 - entry_reg.stamp
              ));
      end

      entry_valid = (grant >= 0);
      held_before = (grant >= 0) ? hold[grant].size() : 0;
      if (grant >= 0) begin
        entry_reg = hold[grant][0];
        void'(hold[grant].pop_front());
      end

      for (int s = 0; s < Sources; s++) begin
        if (in_stage[s].size() > 0) begin
          if (hold[s].size() == 0) begin
            hold[s] = in_stage[s];
          end else begin
            lost += in_stage[s].size();
            reports_lost++;
          end
        end
      end

      if (grant >= 0) begin
        turn = (held_before > 1) ? grant : (grant + 1) % Sources;
      end

      sample_reports();
      model_time++;
    end
    lost_history[2] = lost_history[1];
    lost_history[1] = lost_history[0];
    lost_history[0] = lost;
  end

  // Model state in the cycle after the current edge
  function automatic int model_count();
    return log_fifo.size();
  endfunction

  // ==========================================================================
  // Per-node counter model
  // ==========================================================================

  logic [31:0] node_count   [NODES][NodeCounters];
  logic [31:0] count_at_start;

  function automatic void clear_node_model();
    for (int n = 0; n < NODES; n++) begin
      for (int c = 0; c < NodeCounters; c++) begin
        node_count[n][c] = '0;
      end
    end
  endfunction

  // Events are counted in the cycle they are presented while the datapath is
  // active. The datapath reset clears every counter.
  always @(posedge clk) begin
    if (!rst_n || !dp_active) begin
      clear_node_model();
    end else begin
      logic [6:0] d;
      if (rec_rpt_i.valid && int'(rec_rpt_i.node) < NODES) begin
        node_count[rec_rpt_i.node][0]++;
      end
      d = {
        dec_rpt_i.evt.forced,
        dec_rpt_i.evt.reassigned,
        dec_rpt_i.evt.wrong_node,
        dec_rpt_i.evt.duplicate,
        dec_rpt_i.evt.stale,
        dec_rpt_i.evt.unknown,
        dec_rpt_i.evt.forwarded
      };
      if (int'(dec_rpt_i.node) < NODES) begin
        for (int b = 0; b < 7; b++) begin
          if (d[b]) node_count[dec_rpt_i.node][1+b]++;
        end
      end
      if (credit_ret_valid_i && credit_ret_miss_i && int'(credit_ret_node_i) < NODES) begin
        node_count[credit_ret_node_i][8]++;
      end
    end
  end

  // ==========================================================================
  // APB
  // ==========================================================================

  // Model values during the first access cycle, which is when the register
  // file samples the log for a read
  int                sampled_count;
  longint            sampled_lost;
  log_entry_t        sampled_head;
  bit                sampled_empty;
  logic       [31:0] sampled_node;

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit err, output int waits);
    waits = 0;
    #1;
    psel_i    = 1'b1;
    penable_i = 1'b0;
    pwrite_i  = write;
    paddr_i   = APB_ADDR_W'(addr);
    pwdata_i  = wdata;
    pstrb_i   = (write && addr != A_LOG_POP) ? 4'hF : 4'(rnd());
    @(posedge clk);
    #1 penable_i = 1'b1;
    sampled_count = model_count();
    // A loss shows in LOG_LOST from the third cycle after it
    sampled_lost  = lost_history[2];
    sampled_empty = (log_fifo.size() == 0);
    if (!sampled_empty) sampled_head = log_fifo[0];
    // Events of the setup cycle are in the model now
    if (addr >= 'h4000 && addr < 'h4000 + 64 * NODES && (addr % 64) < 4 * NodeCounters) begin
      sampled_node = node_count[(addr-'h4000)/64][(addr%64)/4];
    end
    @(posedge clk);
    while (!pready_o) begin
      waits++;
      @(posedge clk);
    end
    rdata = prdata_o;
    err   = pslverr_o;
    #1;
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
    paddr_i   = APB_ADDR_W'(rnd());
  endtask

  task automatic read(input int addr, output logic [31:0] rdata, output int waits);
    bit err;
    apb(1'b0, addr, rnd(), rdata, err, waits);
    check(!err, $sformatf("read of %h failed", addr));
  endtask

  // Read the oldest entry field by field, then pop it, each read checked
  // against the model in its own sampling cycle
  task automatic read_and_pop();
    logic [31:0] data;
    bit          err;
    int          waits;
    read(A_LOG_STATUS, data, waits);
    check(data == 32'(sampled_count), $sformatf("LOG_STATUS %0d, expected %0d", data, sampled_count
          ));
    if (chance(300)) begin
      read(A_LOG_LOST, data, waits);
      check(data == 32'(sampled_lost), $sformatf("LOG_LOST %0d, expected %0d", data, sampled_lost));
    end
    read(A_LOG_L1ID, data, waits);
    check(data == (sampled_empty ? '0 : sampled_head.l1id), $sformatf(
          "LOG_L1ID %h, expected %h", data, sampled_empty ? '0 : sampled_head.l1id));
    read(A_LOG_TIME, data, waits);
    check(data == (sampled_empty ? '0 : sampled_head.stamp), $sformatf(
          "LOG_TIME %0d, expected %0d", data, sampled_empty ? '0 : sampled_head.stamp));
    read(A_LOG_INFO, data, waits);
    if (sampled_empty) begin
      check(data == '0, "LOG_INFO of an empty log");
    end else begin
      check(data == {sampled_head.detail, 4'b0, sampled_head.link, sampled_head.code}, $sformatf(
            "LOG_INFO %h, expected code %h link %0d detail %h",
            data,
            sampled_head.code,
            sampled_head.link,
            sampled_head.detail
            ));
    end
    apb(1'b1, A_LOG_POP, rnd(), data, err, waits);
    check(!err && waits == 0, "LOG_POP write");
  endtask

  task automatic quiet(int cycles);
    set_rates(0, 0, 0, 0, 0, 0);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit log_busy();
    for (int s = 0; s < Sources; s++) begin
      if (hold[s].size() > 0 || in_stage[s].size() > 0) return 1'b1;
    end
    return entry_valid;
  endfunction

  // Stop reports and wait until every held entry is written
  task automatic settle();
    quiet(2);
    while (log_busy()) @(posedge clk);
    repeat (6) @(posedge clk);
  endtask

  // With reports stopped: lost count, then every entry in order
  task automatic drain_and_compare();
    logic [31:0] data;
    int waits;
    int guard = 0;
    settle();
    read(A_LOG_LOST, data, waits);
    check(data == 32'(lost), $sformatf("LOG_LOST %0d, expected %0d", data, lost));
    while (log_fifo.size() > 0) begin
      read_and_pop();
      guard++;
      if (guard > LogDepth + 4) begin
        check(1'b0, "log never drained");
        break;
      end
    end
    read_and_pop();
    check(log_fifo.size() == 0, "model log empty");
  endtask

  // ==========================================================================
  // Error log scenarios
  // ==========================================================================

  // Each kind of report alone, with the latency to LOG_STATUS
  task automatic test_log_fields();
    logic [31:0] data;
    int waits;
    for (int i = 0; i < 300; i++) begin
      int which = pick(0, 4);
      quiet(2);
      case (which)
        0: set_rates(1000, 0, 0, 0, 0, 0);
        1: set_rates(0, 1000, 0, 0, 0, 0);
        2: set_rates(0, 0, 1000, 0, 0, 0);
        3: set_rates(0, 0, 0, 1000, 0, 0);
        default: set_rates(0, 0, 0, 0, 1000, 0);
      endcase
      @(posedge clk);
      settle();
      while (log_fifo.size() > 0) begin
        read_and_pop();
      end
    end

    // A single report meets an idle log: counted from the fourth cycle on.
    // The read samples the log in its first access cycle, one cycle after
    // its setup.
    for (int lag = 1; lag <= 6; lag++) begin
      quiet(4);
      fork
        begin
          // Presented in the cycle after this edge, cleared by the next draw.
          // Every field that makes an entry is set here, because the draw
          // of this cycle can leave page_refused set, which adds a DOFL entry.
          @(posedge clk);
          #2;
          asm_rpt_i.valid        = 1'b1;
          asm_rpt_i.check        = '0;
          asm_rpt_i.evt          = '0;
          asm_rpt_i.evt.late     = 1'b1;
          asm_rpt_i.page_refused = 1'b0;
        end
        begin
          // Setup in the report's cycle plus lag - 1, sampling at plus lag
          repeat (lag) @(posedge clk);
          read(A_LOG_STATUS, data, waits);
          check(data == ((lag >= 4) ? 32'd1 : 32'd0), $sformatf(
                "LOG_STATUS %0d cycles after a report reads %0d", lag, data));
          check(
              data == 32'(sampled_count), $sformatf(
              "LOG_STATUS %0d cycles after a report reads %0d, model %0d", lag, data, sampled_count
              ));
        end
      join
      quiet(4);
      drain_and_compare();
    end
  endtask

  // Dense reports from every source, with and without pops
  task automatic test_log_random();
    for (int round = 0; round < 12; round++) begin
      int length = pick(200, 1500);
      case (round % 4)
        0: set_rates(pick(1, 20), pick(0, 300), pick(0, 300), pick(0, 300), pick(0, 20), 0);
        1: set_rates(pick(50, 400), pick(300, 1000), pick(200, 1000), pick(200, 1000), 100, 0);
        2: set_rates(0, 1000, 0, 1000, 0, 0);
        default: set_rates(pick(0, 5), pick(0, 50), pick(0, 50), pick(0, 50), pick(0, 5), 0);
      endcase
      fork
        begin
          repeat (length) @(posedge clk);
        end
        begin
          if (round % 3 != 1) begin
            repeat (length / 12) begin
              read_and_pop();
              repeat (pick(0, 6)) @(posedge clk);
            end
          end
        end
      join
      drain_and_compare();
    end
    check(reports_lost > 0, "no report was lost in a hold stage");
    check(full_losses > 0, "the log was never full");
  endtask

  // Pin reset and flush in the middle of traffic, a pop in the first cycle
  // after each
  task automatic test_log_reset();
    logic [31:0] data;
    bit          err;
    int          waits;
    for (int i = 0; i < 6; i++) begin
      set_rates(100, 500, 300, 300, 20, 0);
      repeat (pick(100, 600)) @(posedge clk);
      if (i % 2 == 0) begin
        #1 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
        // Setup in the first cycle after reset
        apb(1'b1, A_LOG_POP, rnd(), data, err, waits);
        check(!err, "pop in the first cycle after the pin reset");
        read(A_LOG_STATUS, data, waits);
        check(data == 32'(sampled_count), "LOG_STATUS after the pin reset");
        read(A_TIME, data, waits);
        check(data < 32, $sformatf("TIME %0d soon after the pin reset", data));
        while (!dp_active) @(posedge clk);
      end else begin
        int kept;
        apb(1'b1, 'h0008, 32'h1, data, err, waits);
        while (dp_active) @(posedge clk);
        kept = log_fifo.size();
        while (!dp_active) @(posedge clk);
        check(log_fifo.size() >= kept, "entries lost by a flush");
        read_and_pop();
      end
      drain_and_compare();
    end
  endtask

  // ==========================================================================
  // Per-node counter scenarios
  // ==========================================================================

  task automatic read_node(int n, int c, output logic [31:0] data, output int waits);
    bit err;
    apb(1'b0, node_addr(n, c), rnd(), data, err, waits);
    check(!err, $sformatf("node %0d counter %0d read failed", n, c));
  endtask

  task automatic check_node(int n, int c);
    logic [31:0] data;
    int          waits;
    read_node(n, c, data, waits);
    check(data == node_count[n][c], $sformatf(
          "node %0d counter %0d reads %0d, expected %0d", n, c, data, node_count[n][c]));
  endtask

  task automatic check_all_nodes();
    quiet(8);
    for (int n = 0; n < NODES; n++) begin
      for (int c = 0; c < NodeCounters; c++) begin
        check_node(n, c);
      end
    end
  endtask

  // Garbage in the counter RAM, as after power-up or a run
  task automatic scramble_node_ram();
    for (int n = 0; n < NODES; n++) begin
      u_dut.u_node_counters.u_records.u_ram.g_flops.mem_q[n] = rnd();
      u_dut.u_node_counters.u_misses.u_ram.g_flops.mem_q[n]  = rnd();
      for (int c = 0; c < 7; c++) begin
        u_dut.u_node_counters.u_decisions.u_ram.g_flops.mem_q[n][32*c+:32] = rnd();
      end
    end
  endtask

  // Updates to one node in consecutive cycles and several in one cycle
  task automatic test_node_basic();
    logic [31:0] data;
    int          waits;
    hot_nodes = 1'b1;
    for (int round = 0; round < 8; round++) begin
      hot_node = pick(0, NODES - 2);
      set_rates(0, 0, 1000, 1000, 0, 1000);
      repeat (pick(20, 200)) @(posedge clk);
      set_rates(0, 0, pick(0, 1000), pick(0, 1000), 0, pick(0, 1000));
      repeat (pick(20, 200)) @(posedge clk);
      quiet(8);
      for (int n = hot_node; n < hot_node + 2; n++) begin
        for (int c = 0; c < NodeCounters; c++) begin
          check_node(n, c);
        end
      end
    end
    hot_nodes = 1'b0;

    // Idle reads take exactly four wait states
    read_node(0, 0, data, waits);
    check(waits == 4, $sformatf("idle node counter read took %0d wait states", waits));
    check_all_nodes();
  endtask

  // Clearing pass after the pin reset and after a flush, with updates during
  // it and reads that wait for it
  task automatic test_node_pass();
    logic [31:0] data;
    bit          err;
    int          waits;
    for (int i = 0; i < 4; i++) begin
      hot_nodes = (i % 2 == 1);
      hot_node  = pick(0, NODES - 2);
      scramble_node_ram();
      if (i < 2) begin
        #1 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
      end else begin
        apb(1'b1, 'h0008, 32'h1, data, err, waits);
        check(!err, "flush request");
        while (dp_active) @(posedge clk);
      end
      // Updates during the pass, and a read from the first cycle on
      set_rates(0, 0, 300, 500, 0, 300);
      read_node(pick(0, NODES - 1), pick(0, NodeCounters - 1), data, waits);
      check(waits >= NODES, $sformatf("read during the pass took only %0d wait states", waits));
      repeat (pick(0, 300)) @(posedge clk);
      check_all_nodes();
      hot_nodes = 1'b0;
    end
  endtask

  // Counters wrap at 32 bits
  task automatic test_node_wrap();
    int n = pick(0, NODES - 1);
    logic [31:0] data;
    int waits;
    // A read waits for the clearing pass, which would overwrite the values
    quiet(4);
    read_node(n, 0, data, waits);
    u_dut.u_node_counters.u_records.u_ram.g_flops.mem_q[n] = 32'hFFFF_FFFE;
    u_dut.u_node_counters.u_misses.u_ram.g_flops.mem_q[n] = 32'hFFFF_FFFF;
    u_dut.u_node_counters.u_decisions.u_ram.g_flops.mem_q[n][32*6+:32] = 32'hFFFF_FFFD;
    node_count[n][0] = 32'hFFFF_FFFE;
    node_count[n][8] = 32'hFFFF_FFFF;
    node_count[n][7] = 32'hFFFF_FFFD;
    hot_nodes = 1'b1;
    hot_node = (n == NODES - 1) ? n - 1 : n;
    set_rates(0, 0, 300, 500, 0, 300);
    repeat (200) @(posedge clk);
    hot_nodes = 1'b0;
    quiet(8);
    for (int c = 0; c < NodeCounters; c++) begin
      check_node(n, c);
    end
    check(node_count[n][0] < 32'h100 && node_count[n][8] < 32'h100, "wrap model");
  endtask

  // Reads during updates see a value between the counts at their start and
  // at their end
  task automatic test_node_random();
    logic [31:0] data;
    int          waits;
    for (int round = 0; round < 6; round++) begin
      hot_nodes = (round % 2 == 0);
      hot_node  = pick(0, NODES - 2);
      set_rates(0, 0, pick(0, 1000), pick(0, 1000), 0, pick(0, 1000));
      for (int i = 0; i < 150; i++) begin
        int n = hot_nodes ? hot_node + pick(0, 1) : pick(0, NODES - 1);
        int c = pick(0, NodeCounters - 1);
        read_node(n, c, data, waits);
        check(data >= sampled_node && data <= node_count[n][c], $sformatf(
              "node %0d counter %0d read %0d outside %0d to %0d",
              n,
              c,
              data,
              sampled_node,
              node_count[n][c]
              ));
      end
      check_all_nodes();
    end
    hot_nodes = 1'b0;
  endtask

  // Reads while every group takes an update in every cycle, from one node and
  // spread over all nodes, also from the first cycle after a pin reset. Each
  // read must finish within its bound and return a value between the counts
  // at its setup phase and at its end.
  localparam int ReadWaitIdle = 4;
  localparam int ReadWaitMax = ReadWaitIdle + NODES;
  localparam int PassWaitMax = 2 * NODES + 4 + ReadWaitMax;

  int flood_reads = 0;
  int flood_wait_max = 0;

  task automatic flood_read(int n, int c, int bound);
    logic [31:0] data;
    int          waits;
    read_node(n, c, data, waits);
    flood_reads++;
    flood_wait_max = (waits > flood_wait_max) ? waits : flood_wait_max;
    check(waits <= bound, $sformatf(
          "node %0d counter %0d read under a flood took %0d wait states, bound %0d",
          n,
          c,
          waits,
          bound
          ));
    check(data >= sampled_node && data <= node_count[n][c], $sformatf(
          "node %0d counter %0d read %0d under a flood, outside %0d to %0d",
          n,
          c,
          data,
          sampled_node,
          node_count[n][c]
          ));
  endtask

  task automatic test_node_flood();
    logic [31:0] data;
    bit          err;
    int          waits;
    for (int round = 0; round < 4; round++) begin
      flood_spread = (round % 2 == 1);
      hot_node = pick(0, NODES - 1);
      if (round >= 2) begin
        flood = 1'b0;
        scramble_node_ram();
        #1 rst_n = 1'b0;
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
        while (!dp_active) @(posedge clk);
      end
      flood = 1'b1;
      // The first read after a reset also waits for the pass
      if (round != 1) begin
        flood_read(pick(0, NODES - 1), pick(0, NodeCounters - 1), PassWaitMax);
      end
      for (int i = 0; i < 120; i++) begin
        int n = (chance(500) && !flood_spread) ? hot_node : pick(0, NODES - 1);
        flood_read(n, pick(0, NodeCounters - 1), ReadWaitMax);
      end
      flood = 1'b0;
      quiet(8);
      for (int c = 0; c < NodeCounters; c++) begin
        check_node(hot_node, c);
      end
    end
    check(flood_reads > 0, "no reads under a flood");
    $display("lrb_csr_log_tb: %0d reads under a flood, longest %0d wait states", flood_reads,
             flood_wait_max);
    check_all_nodes();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  function automatic void split(input string list, ref string parts[$]);
    string part = "";
    parts.delete();
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        parts.push_back(part);
        part = "";
      end else begin
        part = {part, string'(list[i])};
      end
    end
    parts.push_back(part);
  endfunction

  task automatic pin_reset();
    set_rates(0, 0, 0, 0, 0, 0);
    scramble_node_ram();
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    while (!dp_active) @(posedge clk);
  endtask

  initial begin
    string name;
    string test;
    string scenarios[$];
    int unsigned seed;

    if (!$value$plusargs("LRB_TEST=%s", name)) name = "csr_log";
    if (!$value$plusargs("test=%s", test)) test = name;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = seed * 32'h9E37_79B9 + 1;
    end else begin
      rng_state = $urandom() | 1;
    end

    scramble_node_ram();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    while (!dp_active) @(posedge clk);

    split(test, scenarios);
    foreach (scenarios[i]) begin
      if (i > 0) begin
        pin_reset();
      end
      $display("lrb_csr_log_tb: scenario %s", scenarios[i]);
      case (scenarios[i])
        "log_fields": test_log_fields();
        "log_random": test_log_random();
        "log_reset": test_log_reset();
        "node_basic": test_node_basic();
        "node_pass": test_node_pass();
        "node_wrap": test_node_wrap();
        "node_random": test_node_random();
        "node_flood": test_node_flood();
        default: $fatal(1, "lrb_csr_log_tb: unknown scenario %s", scenarios[i]);
      endcase
    end

    if (errors == 0) begin
      $display(
          "lrb_csr_log_tb: %0d entries written, %0d popped, %0d reports lost, %0d lost to a full log",
          entries_seen, pops_done, reports_lost, full_losses);
      $display("lrb_csr_log_tb: longest wait from report to LOG_STATUS %0d cycles", longest_wait);
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, checks, errors);
    end
    $finish;
  end

endmodule

// =============================================================================
// lrb_decide_tb.sv
// Reference model and tests for lrb_decide
// =============================================================================

module lrb_decide_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG   = CFG_FULL,
    parameter bit   STAGE = 1'b0
);

  localparam int unsigned Handles = CFG.handles;
  localparam int unsigned WatchdogCycles = 200000;

  // Bounds the specification leaves to the design, generous on purpose
  localparam int unsigned FreeLatency = 10;
  localparam int unsigned OutLatency = 12;
  localparam int unsigned UsedLatency = 6;

  typedef enum int {
    RES_FORWARD,
    RES_UNKNOWN,
    RES_DUPLICATE,
    RES_STALE,
    RES_WRONG_NODE
  } result_e;

  typedef struct {
    bit        valid;
    bit [31:0] l1id;
    bit [7:0]  node;
    bit [2:0]  gen;
    bit [1:0]  epoch;
  } model_entry_t;

  typedef struct {
    int        handle;
    bit [31:0] l1id;
    bit [7:0]  node;
    bit [1:0]  epoch;
  } issued_t;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;

  dec_cfg_t                cfg;
  logic                    alloc_valid = 1'b0;
  logic                    alloc_ready;
  alloc_req_t              alloc_req;
  alloc_rsp_t              alloc_rsp;
  logic                    in_valid = 1'b0;
  logic                    in_ready;
  logic       [      63:0] in_data;
  logic                    out_valid;
  logic                    out_ready = 1'b0;
  logic       [      63:0] out_data;
  logic                    ret_valid;
  logic       [NODE_W-1:0] ret_node;
  logic                    ret_miss;
  logic                    reassign_req;
  logic                    move_valid;
  logic       [NODE_W-1:0] move_node;
  logic                    notice_valid;
  logic                    notice_ready = 1'b1;
  notice_t                 notice;
  logic                    quiesce = 1'b0;
  logic                    quiet;
  logic       [HANDLE_W:0] used;
  dec_evt_t                evt;
  dec_rpt_t                rpt;

  // Unit side of the decision input. With STAGE set, the two-entry stage of
  // the top sits in front, held by quiesce as the top holds it.
  logic                    take_valid;
  logic                    take_ready;
  logic       [      63:0] take_data;

  if (STAGE) begin : g_stage
    lrb_skid #(
        .data_t(logic [63:0])
    ) u_stage (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .hold_i     (quiesce),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(take_valid),
        .out_ready_i(take_ready),
        .out_data_o (take_data)
    );
  end else begin : g_direct
    assign take_valid = in_valid;
    assign in_ready   = take_ready;
    assign take_data  = in_data;
  end

  // Judged only behind the stage, whose TREADY the bounds are about
  lrb_decide_accept_mon u_accept (
      .clk_i      (clk),
      .rst_ni     (rst_n && STAGE),
      .quiesce_i  (quiesce),
      .in_valid_i (in_valid),
      .in_ready_i (in_ready),
      .alloc_i    (alloc_valid && alloc_ready),
      .retry_i    (u_dut.retry_issue),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready)
  );

  lrb_decide #(
      .CFG(CFG)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cfg_i                  (cfg),
      .alloc_valid_i          (alloc_valid),
      .alloc_ready_o          (alloc_ready),
      .alloc_req_i            (alloc_req),
      .alloc_rsp_o            (alloc_rsp),
      .dec_in_tvalid_i        (take_valid),
      .dec_in_tready_o        (take_ready),
      .dec_in_tdata_i         (take_data),
      .dec_out_tvalid_o       (out_valid),
      .dec_out_tready_i       (out_ready),
      .dec_out_tdata_o        (out_data),
      .credit_ret_valid_o     (ret_valid),
      .credit_ret_node_o      (ret_node),
      .credit_ret_miss_o      (ret_miss),
      .reassign_req_o         (reassign_req),
      .reassign_ready_i       (1'b0),
      .reassign_best_valid_i  (1'b0),
      .reassign_best_i        (8'd0),
      .reassign_second_valid_i(1'b0),
      .reassign_second_i      (8'd0),
      .move_valid_o           (move_valid),
      .move_node_o            (move_node),
      .notice_valid_o         (notice_valid),
      .notice_ready_i         (notice_ready),
      .notice_o               (notice),
      .quiesce_i              (quiesce),
      .quiet_o                (quiet),
      .used_o                 (used),
      .evt_o                  (evt),
      .rpt_o                  (rpt)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  int    checks = 0;
  int    errors = 0;
  string name;
  string test;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("lrb_decide_tb %s cycle %0d: %s", test, cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > int'(WatchdogCycles)) begin
      $fatal(1, "lrb_decide_tb %s: watchdog expired at cycle %0d", test, cycle);
    end
  end

  // Decision word layout of the specification, built without the package
  function automatic bit [63:0] word(bit [31:0] l1id, int handle, bit [7:0] node, bit [2:0] gen,
                                     bit [3:0] decision, bit [1:0] epoch, bit forced);
    bit [63:0] value;
    value[31:0]  = l1id;
    value[45:32] = 14'(handle);
    value[53:46] = node;
    value[56:54] = gen;
    value[60:57] = decision;
    value[62:61] = epoch;
    value[63]    = forced;
    return value;
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  model_entry_t        model                     [Handles];
  int                  m_fresh = 0;
  int                  m_free                    [      $];
  int                  m_free_cycle              [      $];
  int                  m_used = 0;
  bit           [63:0] exp_out                   [      $];
  int                  exp_out_cycle             [      $];
  int                  exp_ret                   [      $];
  result_e             exp_res                   [      $];
  int                  forward_cycles            [      $];
  int                  count                     [      5];
  int                  accepted = 0;
  int                  first_accept = -1;
  int                  last_accept = -1;
  int                  last_output = -1;
  int                  outputs = 0;
  int                  out_wait = 0;
  int                  release_cycle = -1;
  bit                  quiet_armed = 1'b0;
  bit                  quiesce_seen = 1'b0;
  int                  first_alloc_cycle = -1;
  int                  first_decision_cycle = -1;
  int                  allocs = 0;
  issued_t             live                      [      $];
  bit           [63:0] sent                      [      $];
  bit           [63:0] taken_words               [      $];
  int                  port_accepts = 0;
  int                  unit_takes = 0;
  int                  reports = 0;

  function automatic void model_reset();
    for (int h = 0; h < int'(Handles); h++) begin
      model[h].valid = 1'b0;
    end
    m_fresh = 0;
    m_free.delete();
    m_free_cycle.delete();
    m_used = 0;
    exp_out.delete();
    exp_out_cycle.delete();
    exp_ret.delete();
    exp_res.delete();
    forward_cycles.delete();
    out_wait = 0;
    quiet_armed = 1'b0;
    live.delete();
    sent.delete();
    taken_words.delete();
  endfunction

  function automatic int next_handle();
    if (m_fresh < int'(Handles)) begin
      return m_fresh;
    end
    return (m_free.size() > 0) ? m_free[0] : -1;
  endfunction

  task automatic model_alloc();
    int      handle;
    issued_t issued;
    handle = next_handle();
    check(handle >= 0, "allocation accepted with no free entry");
    if (handle < 0) begin
      return;
    end
    check(int'(alloc_rsp.handle) == handle, $sformatf(
          "allocated handle %0d, expected %0d", alloc_rsp.handle, handle));
    check(alloc_rsp.gen == '0, "allocation with a nonzero generation");
    if (m_fresh < int'(Handles)) begin
      m_fresh++;
    end else begin
      void'(m_free.pop_front());
      void'(m_free_cycle.pop_front());
    end
    model[handle] = '{1'b1, alloc_req.l1id, alloc_req.node, 3'd0, cfg.epoch};
    m_used++;
    allocs++;
    if (first_alloc_cycle < 0) begin
      first_alloc_cycle = cycle;
    end
    issued = '{handle, alloc_req.l1id, alloc_req.node, cfg.epoch};
    live.push_back(issued);
  endtask

  task automatic model_decide(input bit [63:0] value);
    int      handle;
    result_e result;
    handle = int'(value[45:32]);
    if (handle >= m_fresh) begin
      result = RES_UNKNOWN;
    end else if (!model[handle].valid) begin
      result = RES_DUPLICATE;
    end else if ((model[handle].l1id != value[31:0]) || (model[handle].gen != value[56:54]) ||
                 (model[handle].epoch != value[62:61])) begin
      result = RES_STALE;
    end else if (model[handle].node != value[53:46]) begin
      result = RES_WRONG_NODE;
    end else begin
      result = RES_FORWARD;
    end
    exp_res.push_back(result);
    count[result]++;
    if (result == RES_FORWARD) begin
      exp_out.push_back(word(
                        model[handle].l1id,
                        handle,
                        model[handle].node,
                        model[handle].gen,
                        value[60:57],
                        model[handle].epoch,
                        1'b0
                        ));
      exp_out_cycle.push_back(cycle);
      exp_ret.push_back(int'(model[handle].node));
      forward_cycles.push_back(cycle);
      model[handle].valid = 1'b0;
      m_free.push_back(handle);
      m_free_cycle.push_back(cycle);
      m_used--;
    end
    accepted++;
    if (first_decision_cycle < 0) begin
      first_decision_cycle = cycle;
    end
    if (first_accept < 0) begin
      first_accept = cycle;
    end
    last_accept = cycle;
  endtask

  // Unit outputs against the model, sampled before each edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      int expected;
      int recent;

      // Entries in use, allowing for frees still in the pipeline
      while ((forward_cycles.size() > 0) && (cycle - forward_cycles[0] > int'(UsedLatency))) begin
        void'(forward_cycles.pop_front());
      end
      recent = forward_cycles.size();
      check((int'(used) >= m_used) && (int'(used) <= m_used + recent), $sformatf(
            "used %0d, model %0d with %0d frees pending", used, m_used, recent));

      // Allocation offer
      expected = next_handle();
      if (alloc_ready) begin
        check(expected >= 0, "alloc_ready with no free entry in the model");
        if (expected >= 0) begin
          check(int'(alloc_rsp.handle) == expected, $sformatf(
                "offered handle %0d, expected %0d", alloc_rsp.handle, expected));
        end
      end
      if ((m_fresh < int'(Handles)) ||
          ((m_free.size() > 0) && (cycle - m_free_cycle[0] > int'(FreeLatency)))) begin
        check(alloc_ready, "alloc_ready low with a free entry");
      end

      if (alloc_valid && alloc_ready) begin
        model_alloc();
      end
      if (STAGE && quiesce) begin
        check(!in_ready, "dec_in_tready high under quiesce");
      end
      if (in_valid && in_ready) begin
        port_accepts++;
      end
      if (take_valid && take_ready) begin
        check(!(alloc_valid && alloc_ready), "decision and allocation accepted together");
        model_decide(take_data);
        taken_words.push_back(take_data);
        unit_takes++;
      end

      // Output beats
      if (out_valid && out_ready) begin
        check(exp_out.size() > 0, $sformatf("unexpected output %h", out_data));
        if (exp_out.size() > 0) begin
          check(out_data == exp_out[0], $sformatf("output %h, expected %h", out_data, exp_out[0]));
          void'(exp_out.pop_front());
          void'(exp_out_cycle.pop_front());
        end
        outputs++;
        last_output = cycle;
      end
      if ((exp_out.size() > 0) && out_ready && !quiesce && !out_valid) begin
        out_wait++;
      end else begin
        out_wait = 0;
      end
      check(out_wait <= int'(OutLatency), $sformatf(
            "output %h not presented after %0d cycles of ready", exp_out[0], out_wait));

      // Credit returns
      if (ret_valid) begin
        check(exp_ret.size() > 0, $sformatf("unexpected credit return for node %0d", ret_node));
        if (exp_ret.size() > 0) begin
          check(int'(ret_node) == exp_ret[0], $sformatf(
                "credit returned to node %0d, expected %0d", ret_node, exp_ret[0]));
          void'(exp_ret.pop_front());
        end
      end

      // Events, one per decision in acceptance order
      check(!evt.forced && !evt.reassigned, "forced or reassigned event without a sweep");
      if (evt.dec_in) begin
        reports++;
        check(taken_words.size() > 0, "decision report with no decision taken");
        if (taken_words.size() > 0) begin
          check(
              (rpt.l1id == taken_words[0][31:0]) && (rpt.node == taken_words[0][53:46]) &&
                (rpt.evt == evt),
              $sformatf(
              "report L1ID %h node %0d, decision word %h", rpt.l1id, rpt.node, taken_words[0]));
          void'(taken_words.pop_front());
        end
        check(exp_res.size() > 0, "decision event with no decision accepted");
        if (exp_res.size() > 0) begin
          check(
              {evt.forwarded, evt.unknown, evt.duplicate, evt.stale, evt.wrong_node} ==
                {exp_res[0] == RES_FORWARD, exp_res[0] == RES_UNKNOWN,
                 exp_res[0] == RES_DUPLICATE, exp_res[0] == RES_STALE,
                 exp_res[0] == RES_WRONG_NODE},
              $sformatf(
              "event bits %b, expected %s",
              {
                evt.forwarded, evt.unknown, evt.duplicate, evt.stale, evt.wrong_node
              },
              exp_res[0].name()
              ));
          void'(exp_res.pop_front());
        end
      end else begin
        check(!(evt.forwarded || evt.unknown || evt.duplicate || evt.stale || evt.wrong_node),
              "discard or forward event without dec_in");
      end
      check(!notice_valid && !ret_miss && !move_valid && !reassign_req,
            "notice, miss, move or reassignment request with nothing overdue");

      // Once quiet under quiesce, nothing may still be in the pipeline
      if ((quiet_armed || (quiet && quiesce_seen)) && quiesce) begin
        check(!evt.dec_in && !ret_valid && !out_valid, "activity while quiet under quiesce");
      end
      quiesce_seen = quiesce;
      quiet_armed  = quiesce && quiet && !(take_valid && take_ready) &&
          !(alloc_valid && alloc_ready);

    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  alloc_req_t        alloc_queue         [$];
  bit         [63:0] dec_queue           [$];
  int                in_gap_pct = 0;
  int                out_ready_pct = 100;

  // Inputs hold the queue heads. Nothing is taken off a queue during reset,
  // so a head queued in reset is presented in the first cycle after it.
  always @(posedge clk) begin
    if (rst_n && alloc_valid && alloc_ready && (alloc_queue.size() > 0)) begin
      void'(alloc_queue.pop_front());
    end
    alloc_valid <= (alloc_queue.size() > 0);
    if (alloc_queue.size() > 0) begin
      alloc_req <= alloc_queue[0];
    end

    if (rst_n && in_valid && in_ready && (dec_queue.size() > 0)) begin
      void'(dec_queue.pop_front());
      in_valid <= 1'b0;
    end
    if (!(rst_n && in_valid && !in_ready)) begin
      if ((dec_queue.size() > 0) && (STAGE || !quiesce) && ($urandom_range(99) >= in_gap_pct)) begin
        in_valid <= 1'b1;
        in_data  <= dec_queue[0];
      end else begin
        in_valid <= 1'b0;
      end
    end
    out_ready <= ($urandom_range(99) < out_ready_pct);
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  // Random table contents, every entry marked valid. The entry width is
  // found from the table itself.
  task automatic scramble_table();
    logic [255:0] ones;
    logic [255:0] value;
    int           width;
    u_dut.u_table_even.g_flops.mem_q[0] = '1;
    ones = {u_dut.u_table_even.g_flops.mem_q[0]};
    width = $countones(ones);
    check(width > 40, $sformatf("table entry width %0d", width));
    for (int h = 0; h < int'(Handles); h++) begin
      value = {$urandom, $urandom, $urandom} & ones;
      value[width-1] = 1'b1;
      if (h % 2 == 0) begin
        u_dut.u_table_even.g_flops.mem_q[h/2] = value;
      end else begin
        u_dut.u_table_odd.g_flops.mem_q[h/2] = value;
      end
    end
  endtask

  // Reset in mid-traffic. Requests queued before it are dropped, and those
  // given here are presented in the first cycle after it.
  task automatic reset_unit(input int cycles, input bit scramble, input bit first_alloc = 1'b0,
                            input alloc_req_t request = '0, input bit first_decision = 1'b0,
                            input bit [63:0] value = '0);
    @(posedge clk);
    rst_n <= 1'b0;
    alloc_queue.delete();
    dec_queue.delete();
    if (scramble) begin
      scramble_table();
    end
    repeat (cycles - 1) @(posedge clk);
    if (first_alloc) begin
      alloc_queue.push_back(request);
    end
    if (first_decision) begin
      dec_queue.push_back(value);
    end
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;
    first_alloc_cycle = -1;
    first_decision_cycle = -1;
  endtask

  // Live entries, rebuilt from the model
  function automatic void rebuild_live();
    live.delete();
    for (int h = 0; h < int'(Handles); h++) begin
      if (model[h].valid) begin
        live.push_back('{h, model[h].l1id, model[h].node, model[h].epoch});
      end
    end
  endfunction

  task automatic alloc(input bit [31:0] l1id, input bit [7:0] node);
    alloc_req_t request;
    request.l1id = l1id;
    request.node = node;
    alloc_queue.push_back(request);
  endtask

  task automatic send(input bit [63:0] value);
    dec_queue.push_back(value);
    sent.push_back(value);
    if (sent.size() > 64) begin
      void'(sent.pop_front());
    end
  endtask

  // A correct decision for a live entry, chosen at random
  task automatic send_live(input bit in_order);
    int      pick;
    issued_t issued;
    pick   = in_order ? 0 : $urandom_range(live.size() - 1);
    issued = live[pick];
    live.delete(pick);
    send(word(
         issued.l1id, issued.handle, issued.node, 3'd0, 4'($urandom), issued.epoch, 1'($urandom)));
  endtask

  task automatic wait_drained(input int limit);
    int waited = 0;
    while (((alloc_queue.size() > 0) || (dec_queue.size() > 0) || alloc_valid || in_valid ||
            (exp_out.size() > 0) || (exp_res.size() > 0)) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    check(waited < limit, "traffic did not drain");
    check(int'(used) == m_used, $sformatf("used %0d after drain, model %0d", used, m_used));
  endtask

  task automatic wait_allocs(input int limit);
    int waited = 0;
    while (((alloc_queue.size() > 0) || alloc_valid) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, "allocations did not complete");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_alloc_forward();
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 40; i++) begin
        alloc($urandom, 8'($urandom));
      end
      wait_allocs(200);
      while (live.size() > 0) begin
        send_live(1'b0);
      end
      wait_drained(400);
    end
    check(count[RES_FORWARD] == 160, $sformatf("%0d forwarded, expected 160", count[RES_FORWARD]));
  endtask

  task automatic test_discard();
    issued_t issued;
    bit [63:0] good;

    for (int i = 0; i < 8; i++) begin
      alloc(32'h1000 + i, 8'(i + 3));
    end
    wait_allocs(100);

    // Unknown: never issued, and beyond the table
    send(word(32'h1000, 8, 8'd3, 3'd0, 4'd1, 2'd0, 1'b0));
    send(word(32'h1000, 14'h3FFF, 8'd3, 3'd0, 4'd1, 2'd0, 1'b0));

    // Stale by L1ID, generation and epoch, then wrong node, then forwarded
    issued = live[0];
    send(word(issued.l1id + 1, issued.handle, issued.node, 3'd0, 4'd1, issued.epoch, 1'b0));
    send(word(issued.l1id, issued.handle, issued.node, 3'd1, 4'd1, issued.epoch, 1'b0));
    send(word(issued.l1id, issued.handle, issued.node, 3'd0, 4'd1, issued.epoch + 1, 1'b0));
    send(word(issued.l1id, issued.handle, issued.node + 1, 3'd0, 4'd1, issued.epoch, 1'b0));

    // Stale takes precedence over wrong node
    send(word(issued.l1id + 1, issued.handle, issued.node + 1, 3'd0, 4'd1, issued.epoch, 1'b0));
    good = word(issued.l1id, issued.handle, issued.node, 3'd0, 4'hA, issued.epoch, 1'b1);
    send(good);

    // Duplicate: the same decision again, back to back and later
    send(good);
    wait_drained(200);
    send(good);
    wait_drained(200);
    check(count[RES_UNKNOWN] == 2, "unknown count");
    check(count[RES_STALE] == 4, "stale count");
    check(count[RES_WRONG_NODE] == 1, "wrong node count");
    check(count[RES_FORWARD] == 1, "forward count");
    check(count[RES_DUPLICATE] == 2, "duplicate count");
  endtask

  // An allocation and decisions for the same entry at every offset
  task automatic test_collide();
    issued_t        issued;
    bit      [63:0] old_word;
    bit      [63:0] new_word;
    int             handle;
    bit      [31:0] l1id;
    bit      [ 7:0] node;

    // Use up the fresh handles so that every later allocation recycles
    for (int i = 0; i < int'(Handles); i++) begin
      alloc(32'h2000 + i, 8'(i));
    end
    wait_allocs(Handles + 100);

    for (int offset = -6; offset <= 8; offset++) begin
      for (int variant = 0; variant < 3; variant++) begin
        wait_drained(200);
        rebuild_live();

        // The freed entry is the next one handed out
        issued = live[0];
        old_word = word(issued.l1id, issued.handle, issued.node, 3'd0, 4'd3, issued.epoch, 1'b0);
        handle = issued.handle;
        l1id = $urandom;
        node = 8'(variant + 7);
        new_word = word(l1id, handle, node, 3'd0, 4'd5, cfg.epoch, 1'b0);

        if (offset < 0) begin
          // Allocation waiting for the entry that the decision frees, with
          // the old decision repeated and the new one close behind
          send(old_word);
          repeat (-offset - 1) @(posedge clk);
          alloc(l1id, node);
          send(old_word);
          send(new_word);
        end else begin
          send(old_word);
          wait_drained(200);
          alloc(l1id, node);
          repeat (offset) @(posedge clk);
          case (variant)
            0: send(new_word);
            1: send(old_word);
            default: begin
              send(new_word);
              send(new_word);
            end
          endcase
        end
        wait_drained(200);
        check(!model[handle].valid || (model[handle].l1id == l1id), "entry holds another key");

        // Keep every entry in use for the next round
        if (!model[handle].valid) begin
          alloc($urandom, 8'($urandom));
          wait_allocs(100);
        end
      end
    end
    check(count[RES_FORWARD] > 40, "too few forwards in the collision test");
    check(count[RES_DUPLICATE] > 5, "too few duplicates in the collision test");
    check(count[RES_STALE] > 5, "too few stale decisions in the collision test");
  endtask

  task automatic test_throughput();
    localparam int Decisions = 200;
    int span;
    for (int i = 0; i < Decisions; i++) begin
      alloc($urandom, 8'($urandom));
    end
    wait_allocs(Decisions + 100);
    repeat (4) @(posedge clk);
    first_accept = -1;
    accepted = 0;
    outputs = 0;
    while (live.size() > 0) begin
      send_live(1'b0);
    end
    wait_drained(Decisions * 2);
    span = last_output - first_accept + 1;
    check(accepted == Decisions, "decisions accepted");
    check(outputs == Decisions, "decisions forwarded");
    check(last_accept - first_accept + 1 == Decisions, $sformatf(
          "%0d decisions accepted over %0d cycles", Decisions, last_accept - first_accept + 1));
    check(span <= Decisions + 8, $sformatf("%0d decisions forwarded in %0d cycles", Decisions, span
          ));
    $display("lrb_decide_tb: %0d decisions accepted in %0d cycles, forwarded in %0d", Decisions,
             last_accept - first_accept + 1, span);
  endtask

  task automatic test_backpressure();
    int stalled;
    for (int i = 0; i < 120; i++) begin
      alloc($urandom, 8'($urandom));
    end
    wait_allocs(300);

    // Output stopped: the input must close, and nothing is lost
    out_ready_pct = 0;
    for (int i = 0; i < 60; i++) begin
      send_live(1'b0);
    end
    repeat (60) @(posedge clk);
    stalled = accepted;
    check(!in_ready, "input still open with the output stopped");
    check((stalled > 0) && (stalled < 60), $sformatf("%0d accepted with the output stopped", stalled
          ));
    repeat (20) @(posedge clk);
    check(accepted == stalled, "decisions accepted while the output was full");
    out_ready_pct = 30;
    in_gap_pct = 20;
    while (live.size() > 0) begin
      send_live(1'b0);
    end
    wait_drained(4000);
    check(count[RES_FORWARD] == 120, "forwarded count");
  endtask

  task automatic test_recycle();
    int                order     [$];
    int                quarter;
    bit         [63:0] old_words [$];
    alloc_req_t        request;
    int                forwarded;
    int                old_count;

    // Every fresh handle, in order, then nothing left
    for (int i = 0; i < int'(Handles); i++) begin
      alloc($urandom, 8'($urandom));
    end
    wait_allocs(Handles + 200);
    repeat (4) @(posedge clk);
    check(!alloc_ready, "alloc_ready with every entry in use");
    check(int'(used) == int'(Handles), "used with every entry in use");

    // Free a quarter in random order, and they come back in that order
    quarter = (Handles + 3) / 4;
    live.shuffle();
    for (int i = 0; i < quarter; i++) begin
      order.push_back(live[0].handle);
      send_live(1'b1);
    end
    wait_drained(quarter * 4 + 200);
    for (int i = 0; i < quarter; i++) begin
      alloc($urandom, 8'($urandom));
    end
    wait_allocs(quarter * 2 + 100);
    for (int i = 0; i < quarter; i++) begin
      check(live[live.size()-quarter+i].handle == order[i], "recycled handle order");
    end

    old_count = (Handles < 8) ? int'(Handles) : 8;

    // Reset under traffic from a table of valid-looking entries, with an
    // allocation and an old-run decision in the first cycle after it
    live.shuffle();
    for (int i = 0; i < old_count; i++) begin
      old_words.push_back(
          word(live[i].l1id, live[i].handle, live[i].node, 3'd0, 4'd1, live[i].epoch, 1'b0));
    end
    while (live.size() > old_count) begin
      send_live(1'b0);
    end
    repeat (5) @(posedge clk);
    request.l1id = 32'hABCD_0000;
    request.node = 8'd1;
    reset_unit(3, 1'b1, 1'b1, request, 1'b1, old_words[0]);
    wait_drained(100);
    check(first_alloc_cycle == release_cycle + 1, $sformatf(
          "allocation taken %0d cycles after reset", first_alloc_cycle - release_cycle));
    check(first_decision_cycle == release_cycle + 2, $sformatf(
          "decision behind the allocation taken %0d cycles after reset",
          first_decision_cycle - release_cycle
          ));
    check(live.size() == 1, "allocation in the first cycle after reset");
    check(count[RES_UNKNOWN] + count[RES_STALE] + count[RES_DUPLICATE] > 0,
          "old decision after reset not discarded");

    // Old-run decisions against reissued handles are discarded
    for (int i = 1; i < old_count; i++) begin
      alloc(32'hABCD_0000 + i, 8'd2);
    end
    wait_allocs(100);
    forwarded = count[RES_FORWARD];
    for (int i = 1; i < old_count; i++) begin
      send(old_words[i]);
    end
    wait_drained(100);
    check(count[RES_FORWARD] == forwarded, "old-run decision forwarded after reset");
    while (live.size() > 0) begin
      send_live(1'b0);
    end
    wait_drained(400);
    check(m_fresh == old_count, "fresh counter after reset");
  endtask

  // After a flush and a new epoch, the old run's decision for a reissued
  // handle must not match.
  task automatic test_epoch();
    bit [63:0] old_word;
    cfg.epoch <= 2'd1;
    @(posedge clk);
    alloc(32'h0000_0042, 8'd9);
    wait_allocs(50);
    check(live[0].handle == 0, "first handle after reset");
    old_word = word(32'h0000_0042, 0, 8'd9, 3'd0, 4'd1, 2'd1, 1'b0);
    repeat (5) @(posedge clk);

    // A decision of the old run in the first cycle after the flush
    cfg.epoch <= 2'd2;
    reset_unit(4, 1'b0, 1'b0, '0, 1'b1, old_word);
    wait_drained(100);
    check(first_decision_cycle == release_cycle + 1, $sformatf(
          "decision taken %0d cycles after reset", first_decision_cycle - release_cycle));
    check(count[RES_UNKNOWN] == 1, "old decision before reissue not unknown");

    alloc(32'h0000_0042, 8'd9);
    wait_allocs(50);
    check(live[0].handle == 0, "same handle after the flush");
    send(old_word);
    wait_drained(100);
    check(count[RES_STALE] == 1, "old-epoch decision not stale");
    check(count[RES_FORWARD] == 0, "old-epoch decision forwarded");
    send_live(1'b1);
    wait_drained(100);
    check(count[RES_FORWARD] == 1, "new-epoch decision not forwarded");
  endtask

  task automatic test_quiesce();
    bit [63:0] held;
    int        quiet_at;
    for (int i = 0; i < 30; i++) begin
      alloc($urandom, 8'($urandom));
    end
    wait_allocs(100);

    out_ready_pct = 0;
    for (int i = 0; i < 6; i++) begin
      send_live(1'b0);
    end
    repeat (20) @(posedge clk);
    check(out_valid, "no beat presented");
    held = out_data;
    quiesce <= 1'b1;
    for (int i = 0; i < 10; i++) begin
      send_live(1'b0);
    end

    // The presented beat stays until it is taken
    repeat (10) begin
      @(posedge clk);
      check(out_valid && (out_data == held), "presented beat withdrawn under quiesce");
      check(!quiet, "quiet with a beat presented");
    end
    out_ready_pct = 100;
    repeat (2) @(posedge clk);

    // No new beat, no decision taken, and quiet within a few cycles
    quiet_at = -1;
    for (int i = 0; i < 30; i++) begin
      @(posedge clk);
      check(!out_valid || (i == 0), "new beat started under quiesce");
      if (quiet && (quiet_at < 0)) begin
        quiet_at = i;
      end
      if (quiet_at >= 0) begin
        check(quiet, "quiet fell under quiesce");
      end
    end
    check((quiet_at >= 0) && (quiet_at < 6), $sformatf("quiet after %0d cycles", quiet_at));
    check(dec_queue.size() == 10, "decisions taken under quiesce");

    // Nothing lost once quiesce ends
    quiesce <= 1'b0;
    repeat (2) @(posedge clk);
    check(!quiet || (exp_out.size() == 0), "quiet with beats to send");
    wait_drained(400);
    check(count[RES_FORWARD] == 16, "forwarded after quiesce");

    // Quiesce in the middle of a stream of decisions
    for (int gap = 0; gap < 6; gap++) begin
      for (int i = 0; i < 6; i++) begin
        alloc($urandom, 8'($urandom));
      end
      wait_allocs(100);
      while (live.size() > 0) begin
        send_live(1'b0);
      end
      repeat (gap + 1) @(posedge clk);
      quiesce <= 1'b1;
      quiet_at = -1;
      for (int i = 0; i < 20; i++) begin
        @(posedge clk);
        if (quiet && (quiet_at < 0)) begin
          quiet_at = i;
        end
      end
      check(quiet_at >= 0, "no quiet under quiesce");
      quiesce <= 1'b0;
      wait_drained(200);
    end
  endtask

  // Flush of the top: quiesce, wait for quiet, then the datapath reset. Every
  // decision accepted on the port must be reported before the unit is quiet,
  // those still in the input stage when quiesce rose included.
  task automatic flush_unit(output int in_stage);
    int waited;
    in_stage = port_accepts - unit_takes;
    quiesce <= 1'b1;
    @(posedge clk);
    out_ready_pct = 100;

    // The sequencer samples quiet two cycles after quiesce rises
    repeat (2) @(posedge clk);
    waited = 0;
    while (!quiet && (waited < 40)) begin
      @(posedge clk);
      waited++;
    end
    check(quiet, "not quiet 42 cycles after quiesce");
    check(port_accepts == unit_takes, $sformatf(
          "%0d decisions accepted on the port, %0d taken by the unit when quiet",
          port_accepts,
          unit_takes
          ));
    check(port_accepts == reports, $sformatf(
          "%0d decisions accepted on the port, %0d reported when quiet", port_accepts, reports));
    check(exp_res.size() == 0, $sformatf(
          "%0d decision results still owed when quiet", exp_res.size()));

    cfg.epoch <= cfg.epoch + 1'b1;
    reset_unit(4, 1'b0);
    quiesce <= 1'b0;
    @(posedge clk);
  endtask

  // The output held with its FIFO at the limit kept outside a flush, then
  // one or two decisions placed in the input stage as the flush begins: one
  // to forward and one stale.
  task automatic flush_with_stage(input int held);
    int             in_stage;
    int             earlier    [5];
    issued_t        issued;
    bit      [63:0] stale_word;

    for (int i = 0; i < 12; i++) begin
      alloc($urandom, 8'($urandom));
    end
    wait_allocs(100);
    out_ready_pct = 0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      send_live(1'b0);
    end
    repeat (20) @(posedge clk);
    check(port_accepts == unit_takes, "decision left in the stage with room in the FIFO");
    check(in_ready, "TREADY low with the stage empty");

    for (int r = 0; r < 5; r++) begin
      earlier[r] = count[r];
    end
    send_live(1'b0);
    if (held == 2) begin
      issued = live[0];
      stale_word =
          word(issued.l1id + 1, issued.handle, issued.node, 3'd0, 4'd1, issued.epoch, 1'b0);
      send(stale_word);
    end
    repeat (10) @(posedge clk);
    check(dec_queue.size() == 0, "decisions not accepted into the stage");
    check(port_accepts - unit_takes == held, $sformatf(
          "%0d decisions in the stage, %0d placed", port_accepts - unit_takes, held));
    check(!in_ready == (held == 2), $sformatf("TREADY %0b with %0d in the stage", in_ready, held));

    flush_unit(in_stage);
    check(in_stage == held, $sformatf("%0d in the stage as the flush began", in_stage));
    check(count[RES_FORWARD] - earlier[RES_FORWARD] == 1, "stage decision not forwarded");
    check(count[RES_STALE] - earlier[RES_STALE] == held - 1, "stage decision not found stale");
    $display("lrb_decide_tb: flush with %0d decisions in the input stage, all reported", held);
  endtask

  // Flushes at random points of a decision stream, with the output held now
  // and then, so that the stage holds zero, one or two decisions
  task automatic flush_random(input int rounds);
    int seen[3];
    int in_stage;
    for (int k = 0; k < 3; k++) begin
      seen[k] = 0;
    end
    for (int round = 0; round < rounds; round++) begin
      for (int i = 0; i < 16; i++) begin
        alloc($urandom, 8'($urandom));
      end
      wait_allocs(100);
      out_ready_pct = $urandom_range(100);
      in_gap_pct = $urandom_range(30);
      for (int i = 0; i < 24; i++) begin
        if ((live.size() > 0) && ($urandom_range(3) != 0)) begin
          send_live(1'b0);
        end else begin
          send({$urandom, $urandom});
        end
      end
      repeat ($urandom_range(40)) @(posedge clk);
      flush_unit(in_stage);
      check((in_stage >= 0) && (in_stage <= 2), $sformatf("%0d decisions in the stage", in_stage));
      if ((in_stage >= 0) && (in_stage <= 2)) begin
        seen[in_stage]++;
      end
      in_gap_pct = 0;
    end
    $display("lrb_decide_tb: %0d flushes with none, %0d with one, %0d with two in the stage",
             seen[0], seen[1], seen[2]);
    check(seen[2] > 0, "no random flush found two decisions in the stage");
  endtask

  task automatic test_flush_stage();
    flush_with_stage(1);
    flush_with_stage(2);
    flush_random(60);

    // The unit works on after the flushes
    for (int i = 0; i < 20; i++) begin
      alloc($urandom, 8'($urandom));
    end
    wait_allocs(100);
    while (live.size() > 0) begin
      send_live(1'b0);
    end
    wait_drained(400);
  endtask

  task automatic test_random(input int steps);
    int action;
    int quiesce_left = 0;
    in_gap_pct = 10;
    out_ready_pct = 70;
    for (int step = 0; step < steps; step++) begin
      @(posedge clk);
      if (step == steps / 2) begin
        cfg.epoch <= cfg.epoch + 1'b1;
        reset_unit(2, 1'b1);
      end
      action = $urandom_range(99);
      if ((action < 12) && (alloc_queue.size() < 2)) begin
        alloc($urandom, 8'($urandom));
      end else if ((action < 70) && (live.size() > 0) && (dec_queue.size() < 4)) begin
        send_live(1'b0);
      end else if ((action < 80) && (sent.size() > 0) && (dec_queue.size() < 4)) begin
        send(sent[$urandom_range(sent.size()-1)]);
      end else if ((action < 88) && (live.size() > 0) && (dec_queue.size() < 4)) begin
        issued_t issued;
        issued = live[$urandom_range(live.size()-1)];
        case ($urandom_range(
            4
        ))
          0:
          send(word(
               issued.l1id ^ (1 << $urandom_range(
                   31
               )),
               issued.handle,
               issued.node,
               3'd0,
               4'd1,
               issued.epoch,
               1'b0
               ));
          1:
          send(word(
               issued.l1id,
               issued.handle,
               issued.node,
               3'($urandom_range(
                   1, 7
               )),
               4'd1,
               issued.epoch,
               1'b0
               ));
          2:
          send(word(issued.l1id, issued.handle, issued.node, 3'd0, 4'd1, issued.epoch ^ 2'd1, 1'b0
               ));
          3:
          send(word(
               issued.l1id,
               issued.handle,
               issued.node ^ 8'($urandom_range(
                   1, 255
               )),
               3'd0,
               4'd1,
               issued.epoch,
               1'b0
               ));
          default:
          if (m_fresh < 16384) begin
            send(word(
                 issued.l1id,
                 $urandom_range(
                     1
                 ) ? m_fresh : $urandom_range(
                     m_fresh, 16383
                 ),
                 issued.node,
                 3'd0,
                 4'd1,
                 issued.epoch,
                 1'b0
                 ));
          end
        endcase
      end else if ((action < 92) && (dec_queue.size() < 4)) begin
        send({$urandom, $urandom});
      end
      if (action == 99) begin
        out_ready_pct = $urandom_range(10, 100);
      end
      if ((action == 98) && (quiesce_left == 0)) begin
        quiesce_left = $urandom_range(1, 30);
      end
      quiesce <= (quiesce_left > 0);
      if (quiesce_left > 0) begin
        quiesce_left--;
      end
    end
    quiesce <= 1'b0;
    out_ready_pct = 100;

    // Decide every live entry, so that waiting allocations get one
    for (int i = 0; (i < 4000) && ((live.size() > 0) || (alloc_queue.size() > 0)); i++) begin
      if ((live.size() > 0) && (dec_queue.size() < 4)) begin
        send_live(1'b0);
      end
      @(posedge clk);
    end
    wait_drained(2000);
    for (int r = 0; r < 5; r++) begin
      result_e result;
      result = result_e'(r);
      check(count[r] > 0, $sformatf("no %s decision in the random test", result.name()));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cfg = '{
        mode: MODE_REASSIGN,
        overdue: RST_OVERDUE,
        max_reassign: RST_MAX_REASSIGN,
        dead_misses: RST_DEAD_MISSES,
        epoch: 2'd0
    };
    if (!$value$plusargs("test=%s", test)) begin
      test = "decide_alloc_forward";
    end
    if (!$value$plusargs("LRB_TEST=%s", name)) begin
      name = test;
    end
    for (int r = 0; r < 5; r++) begin
      count[r] = 0;
    end

    scramble_table();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test)
      "decide_alloc_forward": test_alloc_forward();
      "decide_discard": test_discard();
      "decide_collide", "decide_collide_formal": test_collide();
      "decide_throughput": test_throughput();
      "decide_backpressure": test_backpressure();
      "decide_recycle", "decide_recycle_formal": test_recycle();
      "decide_epoch": test_epoch();
      "decide_quiesce": test_quiesce();
      "decide_flush_stage": test_flush_stage();
      "decide_random", "decide_random_reduced", "decide_random_formal": test_random(6000);
      default: check(1'b0, $sformatf("no test named %s", test));
    endcase

    repeat (4) @(posedge clk);
    if (STAGE) begin
      u_accept.report("lrb_decide_tb");
      checks += u_accept.checks;
      errors += u_accept.errors;
    end
    if ((errors == 0) && (checks > 0)) begin
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, checks, errors);
    end
    $finish;
  end

endmodule

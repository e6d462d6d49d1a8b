// =============================================================================
// lrb_decide_sweep_tb.sv
// Overdue sweep, reassignment and node health tests
// =============================================================================

module lrb_decide_sweep_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG   = CFG_FORMAL,
    parameter bit   STAGE = 1'b0
);

  localparam int Nodes = CFG.nodes;
  localparam int Handles = CFG.handles;
  localparam int Unit = 1 << DEC_TIME_SHIFT;
  localparam int WatchdogCycles = 900000;
  localparam int Levels = (Nodes > 1) ? $clog2(Nodes) : 1;

  // Scan figures: nodes per group, groups per pass and cycles to the choice
  localparam int Lanes = (2 ** Levels < 16) ? 2 ** Levels : 16;
  localparam int Groups = (Nodes + Lanes - 1) / Lanes;
  localparam int ChoiceCycles = ($clog2(Lanes) + 1) / 2 + 3;

  typedef enum int {
    RES_FORWARD,
    RES_UNKNOWN,
    RES_DUPLICATE,
    RES_STALE,
    RES_WRONG_NODE,
    RES_FORCED,
    RES_REASSIGNED
  } result_e;

  typedef struct {
    bit        valid;
    bit [31:0] l1id;
    int        node;
    bit [2:0]  gen;
    bit [1:0]  epoch;
    int        reassigns;
    longint    stamp_clock;
  } model_entry_t;

  typedef struct {
    int        due;
    bit [63:0] value;
  } plan_t;

  typedef struct {
    longint at;
    int     value;
  } setting_t;

  // ===========================================================================
  // Clock, reset and units
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cycle = 0;
  int reset_cycle = 0;

  // Cycles the unit's decision clock was moved ahead of the cycle count
  longint clock_offset = 0;

  always #5 clk = !clk;

  dec_cfg_t                cfg;
  node_cfg_t  [ Nodes-1:0] node_cfg;
  logic                    revive_valid = 1'b0;
  logic       [NODE_W-1:0] revive_node = '0;
  logic                    grant_valid;
  logic                    grant_ready = 1'b0;
  logic       [NODE_W-1:0] grant_node;
  logic                    alloc_valid = 1'b0;
  logic                    alloc_ready;
  alloc_req_t              alloc_req;
  alloc_rsp_t              alloc_rsp;
  logic                    in_valid = 1'b0;
  logic                    in_ready;
  logic       [      63:0] in_data;
  logic                    out_valid;
  logic                    out_ready = 1'b1;
  logic       [      63:0] out_data;
  logic                    ret_valid;
  logic       [NODE_W-1:0] ret_node;
  logic                    ret_miss;
  logic                    reassign_req;
  logic                    reassign_ready;
  logic                    best_valid;
  logic       [NODE_W-1:0] best_node;
  logic                    second_valid;
  logic       [NODE_W-1:0] second_node;
  logic                    move_valid;
  logic       [NODE_W-1:0] move_node;
  logic                    notice_valid;
  logic                    notice_ready = 1'b1;
  notice_t                 notice;
  logic                    quiet;
  logic       [HANDLE_W:0] used;
  dec_evt_t                evt;
  dec_rpt_t                rpt;
  node_dead_t              dead;
  logic                    credit_avail;
  node_stat_t [ Nodes-1:0] node_stat;

  // Unit side of the decision input, behind the stage of the top if STAGE
  logic                    take_valid;
  logic                    take_ready;
  logic       [      63:0] take_data;

  if (STAGE) begin : g_stage
    lrb_skid #(
        .data_t(logic [63:0])
    ) u_stage (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .hold_i     (1'b0),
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

  lrb_decide_accept_mon u_accept (
      .clk_i      (clk),
      .rst_ni     (rst_n && STAGE),
      .quiesce_i  (1'b0),
      .in_valid_i (in_valid),
      .in_ready_i (in_ready),
      .alloc_i    (alloc_valid && alloc_ready),
      .retry_i    (u_decide.retry_issue),
      .out_valid_i(out_valid),
      .out_ready_i(out_ready)
  );

  lrb_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .node_cfg_i             (node_cfg),
      .revive_valid_i         (revive_valid),
      .revive_node_i          (revive_node),
      .dead_misses_i          (cfg.dead_misses),
      .grant_valid_o          (grant_valid),
      .grant_ready_i          (grant_ready),
      .grant_node_o           (grant_node),
      .credit_ret_valid_i     (ret_valid),
      .credit_ret_node_i      (ret_node),
      .credit_ret_miss_i      (ret_miss),
      .reassign_req_i         (reassign_req),
      .reassign_ready_o       (reassign_ready),
      .reassign_best_valid_o  (best_valid),
      .reassign_best_o        (best_node),
      .reassign_second_valid_o(second_valid),
      .reassign_second_o      (second_node),
      .move_valid_i           (move_valid),
      .move_node_i            (move_node),
      .credit_avail_o         (credit_avail),
      .node_stat_o            (node_stat),
      .dead_o                 (dead)
  );

  lrb_decide #(
      .CFG(CFG)
  ) u_decide (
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
      .reassign_ready_i       (reassign_ready),
      .reassign_best_valid_i  (best_valid),
      .reassign_best_i        (best_node),
      .reassign_second_valid_i(second_valid),
      .reassign_second_i      (second_node),
      .move_valid_o           (move_valid),
      .move_node_o            (move_node),
      .notice_valid_o         (notice_valid),
      .notice_ready_i         (notice_ready),
      .notice_o               (notice),
      .quiesce_i              (1'b0),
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
      $error("lrb_decide_sweep_tb %s cycle %0d: %s", test, cycle, what);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "lrb_decide_sweep_tb %s: watchdog expired at cycle %0d", test, cycle);
    end
  end

  function automatic bit [63:0] word(bit [31:0] l1id, int handle, int node, bit [2:0] gen,
                                     bit [3:0] decision, bit [1:0] epoch, bit forced);
    bit [63:0] value;
    value[31:0]  = l1id;
    value[45:32] = 14'(handle);
    value[53:46] = 8'(node);
    value[56:54] = gen;
    value[60:57] = decision;
    value[62:61] = epoch;
    value[63]    = forced;
    return value;
  endfunction

  function automatic int cost(input int weight);
    return 4096 / ((weight == 0) ? 1 : weight);
  endfunction

  // Coarse time of a cycle, counted from the release of reset
  // The unit's decision clock in a cycle, counted from reset without wrap
  function automatic longint clock_at(input int at);
    return longint'(at - reset_cycle) + clock_offset;
  endfunction

  function automatic int coarse(input int at);
    return int'((clock_at(at) / Unit) % 4096);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  model_entry_t        ent                 [Handles];
  int                  m_fresh = 0;
  int                  m_free              [      $];
  int                  m_used = 0;
  int                  outstanding         [  Nodes];
  bit                  alive               [  Nodes];
  int                  misses              [  Nodes];
  int                  grants              [      $];
  bit           [63:0] accepted            [      $];
  bit           [63:0] exp_out             [      $];
  bit           [63:0] exp_notice          [      $];
  int                  count               [      7];
  int                  handle_result       [Handles];
  int                  sweep_result        [Handles];
  int                  pending_grants = 0;
  int                  moves_charged = 0;
  int                  moves_seen = 0;
  int                  move_handle = -1;
  int                  move_target = -1;
  bit                  move_allowed = 1'b0;
  int                  dead_expected = -1;
  int                  dead_next = -1;
  bit                  exact_pick = 1'b1;
  int                  last_config = 0;
  bit           [31:0] next_l1id = 32'h100;
  setting_t            overdue_history     [      $];
  int                  last_return = -1000;
  int                  last_pick = -1000;

  function automatic void model_reset();
    for (int h = 0; h < Handles; h++) begin
      ent[h].valid = 1'b0;
      handle_result[h] = -1;
      sweep_result[h] = -1;
    end
    for (int n = 0; n < Nodes; n++) begin
      outstanding[n] = 0;
      alive[n] = 1'b1;
      misses[n] = 0;
    end
    m_fresh = 0;
    m_free.delete();
    m_used = 0;
    grants.delete();
    pending_grants = 0;
    moves_charged = 0;
    move_handle = -1;
    dead_expected = -1;
    dead_next = -1;
    accepted.delete();
    exp_out.delete();
    exp_notice.delete();
  endfunction

  function automatic int next_handle();
    if (m_fresh < Handles) begin
      return m_fresh;
    end
    return (m_free.size() > 0) ? m_free[0] : -1;
  endfunction

  // The candidates were read up to R + 2G - 2 cycles before their use, and
  // a record pick is counted only by the pass that completes G + R + 1
  // cycles after it, so a choice is judged only once both have settled.
  function automatic bit settled();
    return (cycle - last_return > ChoiceCycles + 2 * Groups - 2) &&
        (cycle - last_pick > Groups + ChoiceCycles + 1);
  endfunction

  function automatic bit eligible(input int n);
    return node_cfg[n].enable && alive[n] && (outstanding[n] < int'(node_cfg[n].credit));
  endfunction

  function automatic int load(input int n);
    return outstanding[n] * cost(int'(node_cfg[n].weight));
  endfunction

  // Eligible node of lowest load other than one, ties to the lowest number
  function automatic int lowest_other(input int other);
    int best = -1;
    for (int n = 0; n < Nodes; n++) begin
      if ((n != other) && eligible(n) && ((best < 0) || (load(n) < load(best)))) begin
        best = n;
      end
    end
    return best;
  endfunction

  function automatic void miss(input int n);
    misses[n] = (misses[n] == 255) ? 255 : misses[n] + 1;
    if (alive[n] && (misses[n] >= int'(cfg.dead_misses))) begin
      alive[n]  = 1'b0;
      dead_next = n;
    end
  endfunction

  // Time units from reset, not wrapped, rounded down
  function automatic longint unit_count(input longint clock);
    return clock / Unit;
  endfunction

  // An entry may be acted on once its age has reached the lowest OVERDUE in
  // force since its dispatch, because a due entry stays due.
  function automatic bit overdue_by_now(input int h, input int at);
    int lowest;
    lowest = int'(cfg.overdue);
    foreach (overdue_history[i]) begin
      if ((overdue_history[i].at >= ent[h].stamp_clock) ||
          ((i + 1 < overdue_history.size()) &&
           (overdue_history[i+1].at > ent[h].stamp_clock))) begin
        if (overdue_history[i].value < lowest) begin
          lowest = overdue_history[i].value;
        end
      end
    end
    return unit_count(clock_at(at)) - unit_count(ent[h].stamp_clock) >= longint'(lowest);
  endfunction

  function automatic void free_entry(input int h);
    ent[h].valid = 1'b0;
    m_free.push_back(h);
    m_used--;
    outstanding[ent[h].node]--;
  endfunction

  task automatic model_decision(input bit [63:0] value);
    int      h;
    result_e result;
    h = int'(value[45:32]);
    if (h >= m_fresh) begin
      result = RES_UNKNOWN;
    end else if (!ent[h].valid) begin
      result = RES_DUPLICATE;
    end else if ((ent[h].l1id != value[31:0]) || (ent[h].gen != value[56:54]) ||
                 (ent[h].epoch != value[62:61])) begin
      result = RES_STALE;
    end else if (ent[h].node != int'(value[53:46])) begin
      result = RES_WRONG_NODE;
    end else begin
      result = RES_FORWARD;
    end
    check(
        {evt.forwarded, evt.unknown, evt.duplicate, evt.stale, evt.wrong_node} ==
              {result == RES_FORWARD, result == RES_UNKNOWN, result == RES_DUPLICATE,
               result == RES_STALE, result == RES_WRONG_NODE},
        $sformatf(
        "decision for handle %0d: event bits %b, expected %s",
        h,
        {
          evt.forwarded, evt.unknown, evt.duplicate, evt.stale, evt.wrong_node
        },
        result.name()
        ));
    check(
        (rpt.evt == evt) && (rpt.l1id == value[31:0]) && (rpt.node == value[53:46]) &&
              (rpt.new_node == '0),
        $sformatf(
        "report of a decision: L1ID %h node %0d new node %0d", rpt.l1id, rpt.node, rpt.new_node));
    count[result]++;
    if (h < Handles) begin
      handle_result[h] = result;
    end
    if (result == RES_FORWARD) begin
      exp_out.push_back(word(
                        ent[h].l1id, h, ent[h].node, ent[h].gen, value[60:57], ent[h].epoch, 1'b0));
      check(ret_valid && !ret_miss && (int'(ret_node) == ent[h].node),
            "credit return of a forwarded decision");
      misses[ent[h].node] = 0;
      last_return = cycle;

      // An overdue entry freed here may have left the queue ahead of others
      if (overdue_by_now(h, cycle)) begin
        actions_seen++;
      end
      free_entry(h);
    end
  endtask

  // A sweep event. The handle is read from the unit, everything else is
  // predicted here and compared on the outputs.
  task automatic model_sweep(input bit reassign);
    int h;
    int old;
    int target;
    h = int'(u_decide.write_q.handle);
    check((h < m_fresh) && ent[h].valid, $sformatf("sweep event on handle %0d, not in use", h));
    if (!((h < m_fresh) && ent[h].valid)) begin
      return;
    end
    old = ent[h].node;
    check(overdue_by_now(h, cycle), $sformatf("handle %0d closed by the sweep before overdue", h));
    check_bound(h);
    check(ret_valid && ret_miss && (int'(ret_node) == old), $sformatf(
          "credit return of the sweep on node %0d, expected %0d", ret_node, old));
    check((rpt.l1id == ent[h].l1id) && (int'(rpt.node) == old) && (rpt.evt == evt), $sformatf(
          "report of handle %0d: L1ID %h node %0d", h, rpt.l1id, rpt.node));
    target = lowest_other(old);
    if (reassign) begin
      check(move_allowed, "reassignment in force mode or past the limit");
      check((move_handle == h) && (move_target != old), $sformatf(
            "reassignment of handle %0d without its move (move of %0d to node %0d)",
            h,
            move_handle,
            move_target
            ));
      check(int'(rpt.new_node) == move_target, $sformatf(
            "report of handle %0d: new node %0d, expected %0d", h, rpt.new_node, move_target));
      miss(old);
      outstanding[old]--;
      moves_charged--;
      move_handle = -1;
      ent[h].node = move_target;
      ent[h].gen  = ent[h].gen + 1'b1;
      ent[h].reassigns++;
      ent[h].stamp_clock = clock_at(cycle);
      exp_notice.push_back(word(ent[h].l1id, h, ent[h].node, ent[h].gen, 4'd0, ent[h].epoch, 1'b0));
      count[RES_REASSIGNED]++;
      handle_result[h] = RES_REASSIGNED;
      sweep_result[h]  = RES_REASSIGNED;
    end else begin
      if ((cfg.mode == MODE_REASSIGN) && (ent[h].reassigns < int'(cfg.max_reassign)) &&
          exact_pick && (cycle - last_config > 64) && settled()) begin
        check(target < 0, $sformatf(
              "handle %0d forced with node %0d eligible for a reassignment", h, target));
      end
      exp_out.push_back(word(ent[h].l1id, h, ent[h].node, ent[h].gen, 4'b0001, ent[h].epoch, 1'b1));
      miss(old);
      free_entry(h);
      count[RES_FORCED]++;
      handle_result[h] = RES_FORCED;
      sweep_result[h]  = RES_FORCED;
    end
  endtask

  // Unit outputs against the model, sampled before each edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      int sum;

      // Node state and credit conservation before this edge's updates
      sum = 0;
      for (int n = 0; n < Nodes; n++) begin
        sum += int'(node_stat[n].outstanding);
        check(
            (int'(node_stat[n].outstanding) == outstanding[n]) &&
                  (node_stat[n].alive == alive[n]) && (int'(node_stat[n].misses) == misses[n]),
            $sformatf(
            "node %0d stat %0d %0b %0d, expected %0d %0b %0d",
            n,
            node_stat[n].outstanding,
            node_stat[n].alive,
            node_stat[n].misses,
            outstanding[n],
            alive[n],
            misses[n]
            ));
      end
      check(sum == int'(used) + grants.size() + moves_charged, $sformatf(
            "credits %0d, entries %0d, grants not yet allocated %0d and moves not yet returned %0d",
            sum,
            used,
            grants.size(),
            moves_charged
            ));
      check(int'(used) == m_used, $sformatf("used %0d, model %0d", used, m_used));

      // Picks and allocations
      if (grant_valid && grant_ready) begin
        check(eligible(int'(grant_node)), $sformatf("grant of node %0d, not eligible", grant_node));
        check(!move_valid, "grant in the cycle of a move");
        outstanding[grant_node]++;
        last_pick = cycle;
        grants.push_back(int'(grant_node));
      end
      if (alloc_valid && alloc_ready) begin
        int h;
        h = next_handle();
        check((h >= 0) && (int'(alloc_rsp.handle) == h), $sformatf(
              "allocated handle %0d, expected %0d", alloc_rsp.handle, h));
        if (h >= 0) begin
          if (m_fresh < Handles) begin
            m_fresh++;
          end else begin
            void'(m_free.pop_front());
          end
          ent[h] = '{
              1'b1,
              alloc_req.l1id,
              int'(alloc_req.node),
              3'd0,
              cfg.epoch,
              0,
              clock_at(cycle)
          };
          handle_result[h] = -1;
          sweep_result[h] = -1;
          m_used++;
        end
        check((grants.size() > 0) && (grants[0] == int'(alloc_req.node)),
              "allocation for a node that was not granted");
        if (grants.size() > 0) begin
          void'(grants.pop_front());
        end
      end
      if (take_valid && take_ready) begin
        accepted.push_back(take_data);
      end

      // A reassignment charges its new node in the cycle the node is chosen
      if (move_valid) begin
        int h;
        int old;
        int target;
        h = int'(u_decide.retry_handle_q);
        old = ent[h].node;
        target = lowest_other(old);
        check(ent[h].valid && (move_handle < 0), $sformatf("move of handle %0d, not in use", h));
        check((int'(move_node) != old) && eligible(int'(move_node)), $sformatf(
              "move of handle %0d to node %0d, enable %0b alive %0b outstanding %0d credit %0d",
              h,
              move_node,
              node_cfg[move_node].enable,
              alive[move_node],
              outstanding[move_node],
              node_cfg[move_node].credit
              ));
        if (exact_pick && (cycle - last_config > 64) && settled()) begin
          check(int'(move_node) == target, $sformatf(
                "handle %0d reassigned to node %0d, expected %0d", h, move_node, target));
        end
        // The mode and limit of the check cycle decide the move
        outstanding[move_node]++;
        moves_charged++;
        move_handle  = h;
        move_allowed = (cfg.mode == MODE_REASSIGN) && (ent[h].reassigns < int'(cfg.max_reassign));
        move_target  = int'(move_node);
        moves_seen++;
      end

      // Node deaths, reported one cycle after the miss
      check(
          (dead.valid == (dead_expected >= 0)) &&
                (!dead.valid || (int'(dead.node) == dead_expected)),
          $sformatf(
          "death report %0b node %0d, expected node %0d", dead.valid, dead.node, dead_expected));
      dead_next = -1;

      // Table events, one operation at a time
      check($onehot0({evt.dec_in, evt.forced, evt.reassigned}), "two table events together");
      if (evt.dec_in) begin
        check(accepted.size() > 0, "decision event with no decision accepted");
        if (accepted.size() > 0) begin
          model_decision(accepted.pop_front());
        end
      end else begin
        check(!(evt.forwarded || evt.unknown || evt.duplicate || evt.stale || evt.wrong_node),
              "decision result without a decision");
      end
      if (evt.forced || evt.reassigned) begin
        model_sweep(evt.reassigned);
      end
      if (!(evt.forwarded || evt.forced || evt.reassigned)) begin
        check(!ret_valid, "credit return with no table event");
      end
      pending_grants = grants.size() + moves_charged;

      // Revival after this edge, and it wins over a death in the same cycle
      if (revive_valid) begin
        alive[revive_node]  = 1'b1;
        misses[revive_node] = 0;
        if (dead_next == int'(revive_node)) begin
          dead_next = -1;
        end
      end
      dead_expected = dead_next;

      // Output beats and notices, every field
      if (out_valid && out_ready) begin
        check(exp_out.size() > 0, $sformatf("unexpected output %h", out_data));
        if (exp_out.size() > 0) begin
          check(out_data == exp_out[0], $sformatf("output %h, expected %h", out_data, exp_out[0]));
          void'(exp_out.pop_front());
        end
      end
      if (notice_valid && notice_ready) begin
        bit [63:0] seen;
        seen = word(notice.l1id, int'(notice.handle), int'(notice.node), notice.gen, 4'd0,
                    notice.epoch, 1'b0);
        check(exp_notice.size() > 0, "unexpected notice");
        if (exp_notice.size() > 0) begin
          check(seen == exp_notice[0], $sformatf("notice %h, expected %h", seen, exp_notice[0]));
          void'(exp_notice.pop_front());
        end
      end
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  int                records_wanted = 0;
  int                grant_pct = 100;
  int                in_gap_pct = 0;
  int                out_ready_pct = 100;
  int                notice_ready_pct = 100;
  alloc_req_t        alloc_queue            [$];
  bit         [63:0] dec_queue              [$];
  plan_t             plans                  [$];
  int                first_accept = -1;
  int                last_accept = -1;
  int                accept_count = 0;
  bit                flood = 1'b0;
  bit                in_planned = 1'b0;
  int                flood_count = 0;

  // Filler for a decision flood: unknown handles, duplicates of freed
  // entries, stale or wrong-node copies of live ones, and random words
  function automatic bit [63:0] flood_word();
    int h;
    int kind;
    kind = $urandom_range(99);
    h = $urandom_range(((m_fresh > 0) ? m_fresh : 1) - 1);
    if ((kind < 25) || (m_fresh == 0)) begin
      return word(
          $urandom,
          (m_fresh < 16384) ? $urandom_range(
              16383, m_fresh
          ) : $urandom_range(
              16383
          ),
          $urandom_range(
              Nodes - 1
          ),
          3'($urandom),
          4'($urandom),
          cfg.epoch,
          1'b0
      );
    end else if ((kind < 50) && !ent[h].valid) begin
      return word(ent[h].l1id, h, ent[h].node, ent[h].gen, 4'd1, ent[h].epoch, 1'b0);
    end else if ((kind < 70) && ent[h].valid) begin
      return word(ent[h].l1id, h, ent[h].node, ent[h].gen + 3'd1, 4'd1, ent[h].epoch, 1'b0);
    end else if ((kind < 85) && ent[h].valid) begin
      return word(ent[h].l1id, h, (ent[h].node + 1) % Nodes, ent[h].gen, 4'd1, ent[h].epoch, 1'b0);
    end
    return {$urandom, $urandom};
  endfunction

  always @(posedge clk) begin
    // Record builder: one allocation for each grant taken
    if (rst_n && grant_valid && grant_ready) begin
      alloc_req_t request;
      request.l1id = next_l1id;
      request.node = grant_node;
      next_l1id++;
      alloc_queue.push_back(request);
      records_wanted--;
    end
    if (rst_n && alloc_valid && alloc_ready && (alloc_queue.size() > 0)) begin
      void'(alloc_queue.pop_front());
    end
    alloc_valid <= (alloc_queue.size() > 0);
    if (alloc_queue.size() > 0) begin
      alloc_req <= alloc_queue[0];
    end
    grant_ready <= rst_n && (records_wanted > 0) && (alloc_queue.size() == 0) && ($urandom_range(
        99
    ) < grant_pct);

    // Planned decisions fall due
    for (int i = plans.size() - 1; i >= 0; i--) begin
      if (plans[i].due <= cycle) begin
        dec_queue.push_back(plans[i].value);
        plans.delete(i);
      end
    end

    // Decision input, with filler words between planned ones under a flood
    if (rst_n && in_valid && in_ready) begin
      if (in_planned) begin
        void'(dec_queue.pop_front());
        if (first_accept < 0) begin
          first_accept = cycle;
        end
        last_accept = cycle;
        accept_count++;
      end else begin
        flood_count++;
      end
      in_valid <= 1'b0;
    end
    if (!(rst_n && in_valid && !in_ready)) begin
      if ((dec_queue.size() > 0) && ($urandom_range(99) >= in_gap_pct)) begin
        in_valid   <= 1'b1;
        in_data    <= dec_queue[0];
        in_planned <= 1'b1;
      end else if (rst_n && flood) begin
        in_valid   <= 1'b1;
        in_data    <= flood_word();
        in_planned <= 1'b0;
      end else begin
        in_valid <= 1'b0;
      end
    end
    out_ready <= ($urandom_range(99) < out_ready_pct);
    notice_ready <= ($urandom_range(99) < notice_ready_pct);
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  task automatic set_config(input dec_mode_e mode, input int overdue, input int max_reassign,
                            input int dead_misses);
    cfg.mode    <= mode;
    cfg.overdue <= 12'(overdue);
    overdue_history.push_back('{clock_at(cycle + 1), overdue});
    cfg.max_reassign <= 4'(max_reassign);
    cfg.dead_misses  <= 8'(dead_misses);
    last_config = cycle;
    @(posedge clk);
  endtask

  // Settings are kept in a testbench copy and the whole array is written by
  // one nonblocking assignment. Verilator put nonblocking writes to single
  // entries, indexed by the task argument, all on the last entry when the
  // calling loop was too long to unroll (256 nodes).
  node_cfg_t [Nodes-1:0] node_cfg_set;

  task automatic set_node(input int n, input bit enable, input int credit);
    node_cfg_set[n].enable = enable;
    node_cfg_set[n].credit = 8'(credit);
    node_cfg_set[n].weight = 4'd1;
    node_cfg <= node_cfg_set;
    last_config = cycle;
  endtask

  task automatic set_nodes(input bit [Nodes-1:0] enables, input int credit);
    for (int n = 0; n < Nodes; n++) begin
      set_node(n, enables[n], credit);
    end
    @(posedge clk);
  endtask

  task automatic revive(input int n);
    @(posedge clk);
    revive_valid <= 1'b1;
    revive_node  <= 8'(n);
    @(posedge clk);
    revive_valid <= 1'b0;
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic dispatch(input int records);
    int waited = 0;
    records_wanted += records;
    while (((records_wanted > 0) || (alloc_queue.size() > 0) || alloc_valid) && (waited < 2000))
    begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    check(waited < 2000, "records not dispatched");
  endtask

  // The correct decision of the current holder of an entry
  function automatic bit [63:0] current_word(input int h, input bit [3:0] decision);
    return word(ent[h].l1id, h, ent[h].node, ent[h].gen, decision, ent[h].epoch, 1'b0);
  endfunction

  task automatic send(input bit [63:0] value, input int delay = 0);
    plans.push_back('{cycle + delay, value});
  endtask

  task automatic wait_drained(input int limit);
    int waited = 0;
    while (((plans.size() > 0) || (dec_queue.size() > 0) || in_valid || (accepted.size() > 0) ||
            (exp_out.size() > 0) || (exp_notice.size() > 0)) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(6);
    check(waited < limit, "traffic did not drain");
  endtask

  // Cycle of the next coarse time step
  function automatic int next_boundary();
    return reset_cycle + int'((unit_count(clock_at(cycle)) + 1) * Unit - clock_offset);
  endfunction

  // Moves the unit's decision clock on to the given value, to reach the age
  // and wrap cases of OVERDUE without simulating 67 million cycles
  task automatic set_clock(input longint value);
    longint wanted;
    @(negedge clk);
    wanted = value;
    while (wanted < clock_at(
        cycle
    )) begin
      wanted += longint'(1) << (DEC_TIME_SHIFT + DEC_TIME_W);
    end
    u_decide.clock_q = (DEC_TIME_SHIFT + DEC_TIME_W)'(wanted);
    clock_offset = wanted - longint'(cycle - reset_cycle);
    @(posedge clk);
    #1;
    check(u_decide.clock_q == (DEC_TIME_SHIFT + DEC_TIME_W)'(clock_at(cycle)), $sformatf(
          "decision clock %0d after the move, model %0d", u_decide.clock_q, clock_at(cycle)));
  endtask

  // Waits until the given cycle offset from the next coarse time step
  task automatic wait_boundary(input int offset);
    int boundary;
    boundary = next_boundary();
    while (cycle < boundary + offset) begin
      @(posedge clk);
    end
  endtask

  // Waits until the coarse time has moved on by the given units
  task automatic wait_units(input int count);
    int target;
    target = int'(unit_count(clock_at(cycle))) + count;
    while (unit_count(
        clock_at(cycle)
    ) < target) begin
      @(posedge clk);
    end
  endtask

  function automatic int handle_on(input int n);
    for (int h = 0; h < m_fresh; h++) begin
      if (ent[h].valid && (ent[h].node == n)) begin
        return h;
      end
    end
    return -1;
  endfunction

  task automatic scramble_table();
    logic [255:0] ones;
    logic [255:0] value;
    int           width;
    u_decide.u_table_even.g_flops.mem_q[0] = '1;
    ones = {u_decide.u_table_even.g_flops.mem_q[0]};
    width = $countones(ones);
    for (int h = 0; h < Handles; h++) begin
      value = {$urandom, $urandom, $urandom} & ones;
      value[width-1] = 1'b1;
      if (h % 2 == 0) begin
        u_decide.u_table_even.g_flops.mem_q[h/2] = value;
      end else begin
        u_decide.u_table_odd.g_flops.mem_q[h/2] = value;
      end
    end
  endtask

  task automatic reset_unit(input bit scramble);
    @(posedge clk);
    rst_n <= 1'b0;
    alloc_queue.delete();
    dec_queue.delete();
    plans.delete();
    records_wanted = 0;
    if (scramble) begin
      scramble_table();
    end
    wait_cycles(3);
    rst_n <= 1'b1;
    reset_cycle  = cycle + 1;
    clock_offset = 0;
    @(posedge clk);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Overdue entries force-accepted, late decisions then duplicate or stale
  task automatic test_force();
    int kept   [$];
    int forced;
    set_config(MODE_FORCE, 1, 2, 200);
    set_nodes('1, 8);
    dispatch(Handles / 2);
    for (int h = 0; h < Handles / 2; h++) begin
      if (h % 2 == 0) begin
        send(current_word(h, 4'd5), $urandom_range(100));
      end else begin
        kept.push_back(h);
      end
    end
    wait_drained(500);
    check(count[RES_FORWARD] == Handles / 4, "forwarded before the sweep");

    // Nothing is forced inside the unit of dispatch
    wait_boundary(-20);
    check(count[RES_FORCED] == 0, "forced before the entries were overdue");
    wait_boundary(0);
    wait_cycles(300);
    wait_drained(500);
    check(count[RES_FORCED] == kept.size(), $sformatf(
          "%0d forced, expected %0d", count[RES_FORCED], kept.size()));
    foreach (kept[i]) begin
      check(handle_result[kept[i]] == RES_FORCED, $sformatf("handle %0d not forced", kept[i]));
    end

    // The old holders decide late: duplicates, then stale once reissued
    foreach (kept[i]) begin
      send(word(32'h100 + kept[i], kept[i], 0, 3'd0, 4'd1, 2'd0, 1'b0));
    end
    wait_drained(500);
    check(count[RES_DUPLICATE] == kept.size(), "late decisions after a forced accept");
    forced = count[RES_FORCED];
    dispatch(Handles);
    foreach (kept[i]) begin
      send(word(32'h100 + kept[i], kept[i], 0, 3'd0, 4'd1, 2'd0, 1'b0));
    end
    wait_drained(500);
    check(count[RES_STALE] + count[RES_WRONG_NODE] > 0, "late decisions against reissued entries");
    for (int h = 0; h < Handles; h++) begin
      if (ent[h].valid) begin
        send(current_word(h, 4'd2));
      end
    end
    wait_drained(500);
    check(m_used == 0, "entries left after every decision");
    check(count[RES_FORCED] == forced, "forced accept after every entry was decided");
  endtask

  // Reassignment, the old holder's decision stale and the new one's
  // forwarded, then the limit and a forced accept
  // Every entry falls overdue at once, so both entries of every pair are
  // due. One read marks both, and with nothing else waiting a forced accept
  // follows every three cycles.
  task automatic test_pair();
    int kept  [$];
    int taken;
    int limit;
    set_config(MODE_FORCE, 1, 2, 200);
    set_nodes('1, 8);
    dispatch(Handles);
    for (int h = 0; h < Handles; h++) begin
      kept.push_back(h);
    end
    wait_drained(500);
    wait_boundary(0);

    // The sweep may stand anywhere in its pass at the boundary
    limit = Handles / 2 + 3 * Handles + 16;
    wait_results(kept, RES_FORCED, 4 * limit, taken);
    check(
        taken <= limit, $sformatf(
        "%0d entries overdue together forced after %0d cycles, limit %0d", kept.size(), taken, limit
        ));
    $display("lrb_decide_sweep_tb: %0d entries overdue together forced in %0d cycles", kept.size(),
             taken);
    wait_drained(500);
    check(count[RES_FORCED] == Handles, $sformatf(
          "%0d forced, expected %0d", count[RES_FORCED], Handles));
    foreach (kept[i]) begin
      check(handle_result[kept[i]] == RES_FORCED, $sformatf("handle %0d not forced", kept[i]));
    end
  endtask

  task automatic test_reassign();
    int h;
    int first;
    set_config(MODE_REASSIGN, 1, 2, 200);
    set_nodes('1, 4);
    dispatch(Nodes);
    h = handle_on(0);
    check(h >= 0, "no entry on node 0");
    for (int k = 0; k < m_fresh; k++) begin
      if (k != h) begin
        send(current_word(k, 4'd3));
      end
    end
    wait_drained(500);

    wait_boundary(0);
    wait_cycles(300);
    wait_drained(500);
    check(handle_result[h] == RES_REASSIGNED, "entry not reassigned");
    check((ent[h].gen == 3'd1) && (ent[h].node == 1), $sformatf(
          "entry on node %0d generation %0d after reassignment", ent[h].node, ent[h].gen));
    check((misses[0] == 1) && (count[RES_REASSIGNED] == 1), "miss of the old node");

    // The old node decides late, the new node in time
    send(word(ent[h].l1id, h, 0, 3'd0, 4'd1, ent[h].epoch, 1'b0));
    wait_drained(500);
    check(count[RES_STALE] == 1, "old holder's decision not stale");
    send(current_word(h, 4'd9));
    wait_drained(500);
    check((handle_result[h] == RES_FORWARD) && (misses[1] == 0), "new holder's decision");

    // Never decided: two reassignments, then forced
    dispatch(1);
    first = -1;
    for (int k = 0; k < m_fresh; k++) begin
      if (ent[k].valid) begin
        first = k;
      end
    end
    check(first >= 0, "no entry dispatched");
    for (int step = 0; step < 3; step++) begin
      wait_boundary(0);
      wait_cycles(300);
      wait_drained(500);
      if (step < 2) begin
        check(
            ent[first].valid && (ent[first].gen == 3'(step + 1)) &&
                  (handle_result[first] == RES_REASSIGNED),
            $sformatf("reassignment %0d", step + 1));
      end
    end
    check(!ent[first].valid && (handle_result[first] == RES_FORCED), "forced after the limit");
    check(count[RES_REASSIGNED] == 3, "reassignments");
  endtask

  // One node dies with an overdue entry while every other node is at its
  // credit limit, so the entry is forced. Revival brings it back.
  task automatic test_no_candidate();
    int h;
    set_config(MODE_REASSIGN, 2, 2, 1);
    set_nodes('1, 2);
    set_node(0, 1'b1, 1);
    for (int n = 1; n < Nodes; n++) begin
      set_node(n, 1'b0, 2);
    end
    @(posedge clk);
    dispatch(1);
    h = handle_on(0);
    check(h >= 0, "no entry on node 0");
    wait_units(1);
    for (int n = 1; n < Nodes; n++) begin
      set_node(n, 1'b1, 2);
    end
    @(posedge clk);
    dispatch(2 * (Nodes - 1));
    for (int n = 1; n < Nodes; n++) begin
      check(outstanding[n] == 2, $sformatf("node %0d not at its limit", n));
    end

    // Node 0's entry is overdue first and has nowhere to go
    while (ent[h].valid) begin
      @(posedge clk);
    end
    wait_drained(500);
    check(handle_result[h] == RES_FORCED, "entry with no eligible node not forced");
    check(!alive[0] && (node_stat[0].alive == 1'b0), "node 0 alive after its miss");
    for (int n = 1; n < Nodes; n++) begin
      check(alive[n], "other node dead");
    end

    // The others follow, each forced or moved as the credits allow
    wait_units(2);
    wait_drained(500);
    check(m_used == 0, "entries left after the sweep");

    // Revival, then node 0 takes records again
    for (int n = 0; n < Nodes; n++) begin
      revive(n);
    end
    check(alive[0] && (misses[0] == 0), "node 0 not revived");
    for (int n = 1; n < Nodes; n++) begin
      set_node(n, 1'b0, 2);
    end
    @(posedge clk);
    dispatch(1);
    check(outstanding[0] == 1, "revived node not dispatched to");
  endtask

  // A decision and the sweep meet on one entry at every cycle offset
  task automatic test_collide();
    int h;
    int boundary;
    int outcome[7];
    int rounds = 0;
    for (int r = 0; r < 7; r++) begin
      outcome[r] = 0;
    end
    set_nodes('1, 4);
    for (int pass = 0; pass < 2; pass++) begin
      set_config(pass ? MODE_REASSIGN : MODE_FORCE, 1, 3, 200);
      for (int offset = -4; offset <= 12; offset++) begin
        dispatch(1);
        h = -1;
        for (int k = 0; k < m_fresh; k++) begin
          if (ent[k].valid) begin
            h = k;
          end
        end
        check(h >= 0, "no entry");
        boundary = next_boundary();
        while (cycle < boundary + offset - 1) begin
          @(posedge clk);
        end
        send(current_word(h, 4'd7));
        wait_drained(500);
        outcome[handle_result[h]]++;
        if (ent[h].valid) begin
          send(current_word(h, 4'd6));
          wait_drained(500);
        end
        check(!ent[h].valid, "entry left after the collision");
        rounds++;
      end
    end
    check(outcome[RES_FORWARD] > 0, "the decision never came first");
    check(count[RES_FORCED] > 0, "the forced accept never came first");
    check(count[RES_REASSIGNED] > 0, "the reassignment never came first");
    check(count[RES_FORWARD] + count[RES_FORCED] == rounds, "one close per round");
    $display("lrb_decide_sweep_tb: %0d rounds, %0d forced, %0d reassigned, %0d stale", rounds,
             count[RES_FORCED], count[RES_REASSIGNED], count[RES_STALE]);
  endtask

  // Discarded decisions (stale and wrong node) meet an overdue entry at every
  // cycle offset around its mark and its retry. They must leave the entry
  // queued, so that it is still forced exactly once.
  task automatic test_retry_discard();
    int h;
    int boundary;
    int rounds = 0;
    set_nodes('1, 8);
    set_config(MODE_FORCE, 1, 2, 200);
    for (int offset = -4; offset <= 40; offset++) begin
      bit [63:0] value;
      dispatch(1);
      h = -1;
      for (int k = 0; k < m_fresh; k++) begin
        if (ent[k].valid) begin
          h = k;
        end
      end
      check(h >= 0, "no entry");
      value = offset[0] ?
          word(ent[h].l1id, h, ent[h].node, ent[h].gen + 3'd1, 4'd1, ent[h].epoch, 1'b0) :
          word(ent[h].l1id, h, (ent[h].node + 1) % Nodes, ent[h].gen, 4'd1, ent[h].epoch, 1'b0);
      boundary = next_boundary();
      while (cycle < boundary + offset - 1) begin
        @(posedge clk);
      end
      send(value);
      wait_drained(500);
      wait_cycles(100);
      wait_drained(500);
      check(!ent[h].valid && (sweep_result[h] == RES_FORCED), $sformatf(
            "entry %0d not forced after a discarded decision at offset %0d", h, offset));
      rounds++;
    end
    check(count[RES_FORCED] == rounds, $sformatf(
          "%0d forced in %0d rounds", count[RES_FORCED], rounds));
    check((count[RES_STALE] > 0) && (count[RES_WRONG_NODE] > 0), "discards missing");
    check(discard_meets > 0, "no discarded decision met a retry in its check cycle");
    $display("lrb_decide_sweep_tb: %0d rounds, %0d discards met a retry in its check cycle",
             rounds, discard_meets);
  endtask

  // Discarded decisions in the write stage during a retry's check cycle
  int discard_meets = 0;

  always @(posedge clk) begin
    if (rst_n && u_decide.retry_check && u_decide.write_valid_q &&
        (u_decide.write_q.handle == u_decide.retry_handle_q) && (evt.stale || evt.wrong_node)) begin
      discard_meets++;
    end
  end

  // From a table of valid-looking entries, the sweep touches only handles
  // issued since reset
  task automatic test_fresh();
    set_nodes('1, 8);
    for (int pass = 0; pass < 2; pass++) begin
      int closed_before;
      set_config(pass ? MODE_REASSIGN : MODE_FORCE, 0, 2, 200);
      reset_unit(1'b1);
      closed_before = count[RES_FORCED] + count[RES_REASSIGNED];
      wait_cycles(2000);
      check((count[RES_FORCED] + count[RES_REASSIGNED] == closed_before) && (exp_out.size() == 0),
            "sweep event with no handle issued");
      dispatch(2);
      wait_cycles(200);
      wait_drained(1000);
      check(m_used == 0, "issued entries not closed by the sweep at overdue zero");
      check(m_fresh == 2, "fresh handles");
      dispatch(Handles);
      wait_cycles(500);
      wait_drained(2000);
    end
    check(count[RES_FORCED] > 4, "too few forced accepts");
    check(count[RES_REASSIGNED] > 2, "too few reassignments");
  endtask

  // Decisions back to back while the sweep works through overdue entries
  task automatic test_throughput();
    int targets[$];
    int decisions;
    for (int pass = 0; pass < 2; pass++) begin
      set_config(pass ? MODE_REASSIGN : MODE_FORCE, 1, 1, 200);
      set_nodes('1, 255);
      dispatch(Handles - 1);
      targets.delete();
      for (int h = 0; h < Handles; h++) begin
        if (ent[h].valid && (h % 3 != 0)) begin
          targets.push_back(h);
        end
      end
      decisions = targets.size();

      // The stream crosses the step at which the rest become overdue
      wait_boundary(-(decisions / 2));
      first_accept = -1;
      accept_count = 0;
      foreach (targets[i]) begin
        dec_queue.push_back(current_word(targets[i], 4'd1));
      end
      wait_drained(4 * Handles + 500);
      check(accept_count == decisions, "decisions accepted");
      check(last_accept - first_accept + 1 == decisions, $sformatf(
            "%0d decisions accepted over %0d cycles", decisions, last_accept - first_accept + 1));
      $display("lrb_decide_sweep_tb: %0d decisions in %0d cycles with the sweep running",
               decisions, last_accept - first_accept + 1);
      wait_cycles(300);
      wait_drained(500);
      check((count[RES_FORCED] + count[RES_REASSIGNED] > 0), "sweep idle during the test");
      for (int step = 0; step < 2; step++) begin
        wait_boundary(0);
        wait_cycles(300);
        wait_drained(500);
      end
      check(m_used == 0, "entries left after the sweep");
    end
    check(count[RES_REASSIGNED] > 0, "no reassignments alongside");
  endtask

  // Notices and forced accepts held back by their streams, then released
  task automatic test_backpressure();
    int moved;
    set_config(MODE_REASSIGN, 1, 1, 200);
    set_nodes('1, 8);
    dispatch(Handles / 2);
    notice_ready_pct = 0;
    out_ready_pct = 0;

    // Reassignments wait for notice room, and records go ahead of them
    wait_boundary(0);
    wait_cycles(500);
    moved = count[RES_REASSIGNED];
    check((moved > 0) && (moved < Handles / 2), $sformatf(
          "%0d reassigned with the notice stream stopped", moved));
    records_wanted = 2;
    wait_cycles(200);
    check(records_wanted == 0, "records held behind a reassignment waiting for notice room");
    check(count[RES_REASSIGNED] == moved, "reassignment with the notice stream stopped");
    notice_ready_pct = 100;
    wait_cycles(500);
    check(count[RES_REASSIGNED] == Handles / 2, "reassignments after the notices resumed");
    check(records_wanted == 0, "records not dispatched after the reassignments");

    // Forced accepts and decisions fill the output, and nothing is lost
    wait_boundary(0);
    for (int i = 0; i < 12; i++) begin
      send(word($urandom, Handles + i, 0, 3'd0, 4'd1, 2'd0, 1'b0));
    end
    wait_cycles(800);
    check(!in_ready, "decision input open with the output full");
    out_ready_pct = 30;
    wait_drained(4000);
    wait_results_count(RES_FORCED, Handles / 2, 4000);
    check(m_used == 2, "entries left after the output resumed");
    check(count[RES_FORCED] == Handles / 2, "forced accepts");
  endtask

  // A reassignment waiting for notice room goes on waiting while the output
  // fills. Once no other node is eligible it ends in a forced accept as soon
  // as the output has room, with the notices still held.
  task automatic test_retry_room();
    int pending;
    set_config(MODE_REASSIGN, 1, 3, 200);
    set_nodes(7, 20);
    dispatch(11);
    notice_ready_pct = 0;
    out_ready_pct = 0;
    wait_boundary(0);
    wait_cycles(60);
    check(reassign_req && (count[RES_REASSIGNED] == 2), $sformatf(
          "%0d reassigned, request %0b, with the notice stream stopped",
          count[RES_REASSIGNED],
          reassign_req
          ));
    pending = int'(u_decide.head_handle);
    check(ent[pending].valid, "pending entry not in use");

    // The output filled by forwarded decisions, to six beats outside a flush
    for (int h = 0; h < m_fresh; h++) begin
      if (ent[h].valid && (h != pending) && (handle_result[h] == -1)) begin
        send(current_word(h, 4'd4));
      end
    end
    wait_cycles(100);
    check(!in_ready && (exp_out.size() >= 6), $sformatf(
          "output not filled: %0d outputs waiting", exp_out.size()));

    // No other node left: forced once the output has room, notices held
    for (int n = 0; n < Nodes; n++) begin
      set_node(n, n == ent[pending].node, 20);
    end
    wait_cycles(100);
    check(ent[pending].valid, "pending entry closed with the output full");
    out_ready_pct = 100;
    wait_cycles(200);
    check(!ent[pending].valid && (handle_result[pending] == RES_FORCED),
          "pending entry not forced once the output had room");
    check(notice_valid && (exp_notice.size() == 2), "notices not held meanwhile");
    notice_ready_pct = 100;
    wait_drained(1000);
  endtask

  // Waits until the sweep has reached a count of one result, up to a limit
  task automatic wait_results_count(input int result, input int wanted, input int limit);
    int start;
    start = cycle;
    while ((count[result] < wanted) && (cycle - start < limit)) begin
      @(posedge clk);
    end
    wait_drained(limit);
  endtask

  // Waits until the sweep has closed or moved every listed handle, up to a
  // limit, and returns the cycles taken
  task automatic wait_results(input int handles[$], input int result, input int limit,
                              output int taken);
    int start;
    bit done;
    start = cycle;
    done  = 1'b0;
    while (!done && (cycle - start < limit)) begin
      @(posedge clk);
      done = 1'b1;
      foreach (handles[i]) begin
        if (sweep_result[handles[i]] != result) begin
          done = 1'b0;
        end
      end
    end
    taken = cycle - start;
  endtask

  // A decision input valid in every cycle with filler words, duplicates and
  // real decisions. The sweep must still reassign, then force, every overdue
  // entry within its share, and records must still be dispatched.
  task automatic test_flood();
    int kept   [$];
    int moved;
    int forced;
    int limit;
    int taken;
    int records;
    int flood_start;
    int flood_cycles;
    records = (Handles / 2 < 64) ? Handles / 2 : 64;
    set_config(MODE_REASSIGN, 1, 2, 200);
    set_nodes('1, 8);
    dispatch(records);
    for (int h = 0; h < m_fresh; h++) begin
      if (h % 4 == 0) begin
        send(current_word(h, 4'd3));
        send(current_word(h, 4'd3), 1);
      end else begin
        kept.push_back(h);
      end
    end
    flood = 1'b1;
    flood_start = cycle;
    wait_cycles(2 * 256 + 100);
    check(count[RES_FORWARD] == (records + 3) / 4, $sformatf(
          "%0d forwarded under the flood, expected %0d", count[RES_FORWARD], (records + 3) / 4));

    // Every kept entry falls overdue at the boundary and moves
    wait_boundary(0);
    records_wanted += 4;
    limit = 3 * m_fresh / 4 + 257 + 4 + 16 * kept.size() + 8;
    wait_results(kept, RES_REASSIGNED, limit, taken);
    check(taken < limit, $sformatf(
          "%0d of %0d entries reassigned after %0d cycles of flood",
          count[RES_REASSIGNED],
          kept.size(),
          taken
          ));
    moved = taken;
    wait_cycles(50);
    check((records_wanted == 0) && (alloc_queue.size() == 0), $sformatf(
          "%0d records not dispatched under the flood", records_wanted));

    // Force mode: every entry in use is forced at the next boundary
    set_config(MODE_FORCE, 1, 2, 200);
    wait_boundary(0);
    kept.delete();
    for (int h = 0; h < m_fresh; h++) begin
      if (ent[h].valid) begin
        kept.push_back(h);
      end
    end
    limit = 3 * m_fresh / 4 + 257 + 16 * kept.size() + 8;
    wait_results(kept, RES_FORCED, limit, taken);
    check(
        taken < limit, $sformatf(
        "%0d of %0d entries forced after %0d cycles of flood", count[RES_FORCED], kept.size(), taken
        ));
    forced = taken;

    flood = 1'b0;
    flood_cycles = cycle - flood_start;
    wait_drained(1000);
    check(m_used == 0, "entries left after the flood");
    check(
        (flood_count > flood_cycles / 6) && (count[RES_UNKNOWN] > 0) && (count[RES_DUPLICATE] > 0) &&
              (count[RES_STALE] > 0) && (count[RES_WRONG_NODE] > 0),
        $sformatf(
        "flood of %0d words in %0d cycles: %0d unknown, %0d duplicate, %0d stale, %0d wrong node",
        flood_count,
        flood_cycles,
        count[RES_UNKNOWN],
        count[RES_DUPLICATE],
        count[RES_STALE],
        count[RES_WRONG_NODE]
        ));
    $display(
        "lrb_decide_sweep_tb: under a decision flood %0d moves in %0d cycles, %0d forced in %0d",
        count[RES_REASSIGNED], moved, kept.size(), forced);
  endtask

  // The node chosen for a reassignment is disabled, or brought to its credit
  // limit, at every cycle offset around the move. It must never be charged
  // while not eligible, which the model checks in the cycle of the move.
  task automatic test_move_window();
    int h;
    int chosen;
    int away = 0;
    int kept = 0;
    set_config(MODE_REASSIGN, 1, 3, 200);
    for (int offset = 0; offset < 16; offset++) begin
      bit limit_credit;
      limit_credit = offset[0];
      set_nodes('1, 4);
      wait_cycles(70);
      dispatch(1);
      h = -1;
      for (int k = 0; k < m_fresh; k++) begin
        if (ent[k].valid) begin
          h = k;
        end
      end
      check(h >= 0, "no entry");
      chosen = lowest_other(ent[h].node);
      check(chosen >= 0, "no candidate for the reassignment");

      // The retry is requested after the boundary, and the move follows
      while (!reassign_req) begin
        @(posedge clk);
      end
      wait_cycles(offset / 2);
      if (limit_credit) begin
        set_node(chosen, 1'b1, outstanding[chosen]);
      end else begin
        set_node(chosen, 1'b0, 4);
      end
      while (handle_result[h] != RES_REASSIGNED) begin
        @(posedge clk);
      end
      if (ent[h].node == chosen) begin
        kept++;
      end else begin
        away++;
      end
      set_nodes('1, 4);
      send(current_word(h, 4'd1));
      wait_drained(500);
      check(!ent[h].valid, "entry left after its decision");
    end
    check((away > 0) && (kept > 0), $sformatf(
          "the change never met the move: %0d moved elsewhere, %0d to the chosen node", away, kept
          ));
    check(count[RES_REASSIGNED] == 16, "one reassignment per offset");
    $display("lrb_decide_sweep_tb: %0d moves kept the chosen node, %0d went elsewhere", kept, away);
  endtask

  // Pass time at the specified rate, one decision and one record every 480
  // cycles. Entries kept at every 256th handle are made overdue together
  // and must all be forced within one pass. The pass is then timed with
  // nothing overdue: a sweep read covers a handle pair, so it takes half the
  // handles in reads, plus one table cycle for each decision and each record.
  task automatic test_pass();
    int kept  [$];
    int chunk;
    int start;
    int taken;
    int limit;
    int reads;
    reads = (Handles + 1) / 2;
    set_config(MODE_FORCE, 4095, 0, 200);
    set_nodes('1, 255);
    chunk = 256;
    while (m_fresh < Handles) begin
      int first;
      first = m_fresh;
      dispatch(chunk);
      for (int h = first; h < m_fresh; h++) begin
        if (h % 256 == 0) begin
          kept.push_back(h);
        end else begin
          send(current_word(h, 4'd1));
        end
      end
      wait_drained(4 * chunk);
    end
    wait_boundary(0);

    rate_on = 1'b1;
    fork
      while (rate_on) begin
        wait_cycles(240);
        send(word($urandom, $urandom_range(16383), 0, 3'd0, 4'd1, cfg.epoch, 1'b0));
        wait_cycles(240);
        records_wanted++;
      end
    join_none
    wait_cycles(Handles + 1000);

    // Overdue from the next cycle on, wherever the sweep stands
    set_config(MODE_FORCE, 1, 0, 200);
    sweep_starts.delete();
    wait_results(kept, RES_FORCED, 2 * Handles, taken);
    // Each forced entry takes one retry, and each retry a table cycle ahead
    // of the sweep
    limit = reads + 2 * (taken / 480 + 1) + kept.size() + 8;
    check(taken <= limit, $sformatf(
          "%0d overdue entries forced after %0d cycles, limit %0d", kept.size(), taken, limit));
    $display("lrb_decide_sweep_tb: %0d overdue entries forced after %0d cycles, limit %0d",
             kept.size(), taken, limit);

    // The records dispatched at the rate stay open, and adjacent ones would
    // fall overdue together, so the timed pass runs with the limit raised.
    set_config(MODE_FORCE, 4095, 0, 200);
    sweep_starts.delete();
    start = cycle;
    while ((sweep_starts.size() < 2) && (cycle - start < 2 * Handles)) begin
      @(posedge clk);
    end
    rate_on = 1'b0;
    check(sweep_starts.size() >= 2, "fewer than two sweep passes seen");
    if (sweep_starts.size() >= 2) begin
      int pass;
      pass = sweep_starts[1] - sweep_starts[0];
      check((pass >= reads) && (pass <= reads + 2 * (pass / 480 + 1) + 4), $sformatf(
            "sweep pass of %0d cycles at one decision and one record per 480 cycles, %0d reads",
            pass,
            reads
            ));
      check(pass <= 34 * 480, $sformatf("sweep pass of %0d cycles, above 34 us", pass));
      $display("lrb_decide_sweep_tb: sweep pass %0d cycles, %0.2f us at 480 MHz", pass,
               real'(pass) / 480.0);
    end
    wait_drained(2000);
  endtask

  // ===========================================================================
  // Full-size pass tests
  // ===========================================================================

  localparam int PassLimit = 16320;

  int     full_starts      [$];
  longint bound_from = -1;
  int     actions_seen = 0;
  int     held_cycles = 0;
  int     worst_wait = 0;

  // Passes are timed only once every handle has been issued
  always @(posedge clk) begin
    if (rst_n && u_decide.pass_start && (m_fresh == Handles)) begin
      full_starts.push_back(cycle);
    end
    if (rst_n && (bound_from >= 0) && (!notice_ready || !out_ready)) begin
      held_cycles++;
    end
  end

  // Overdue-to-action bound of every sweep action counted since bound_from,
  // with A the actions taken ahead of this one
  task automatic check_bound(input int h);
    longint limit;
    longint waited;
    actions_seen++;
    if (bound_from < 0) begin
      return;
    end
    waited = longint'(cycle) - bound_from;
    limit  = longint'(1 + (actions_seen - 1) / 32) * PassLimit + 512 + held_cycles;
    check(waited <= limit, $sformatf(
          "handle %0d acted on %0d cycles after it was overdue, bound %0d with %0d ahead",
          h,
          waited,
          limit,
          actions_seen - 1
          ));
    if (waited > worst_wait) begin
      worst_wait = int'(waited);
    end
  endtask

  task automatic start_bound();
    bound_from   = cycle + 1;
    actions_seen = 0;
    held_cycles  = 0;
    worst_wait   = 0;
  endtask

  task automatic check_passes(input string what, input int wanted);
    int longest = 0;
    check(full_starts.size() > wanted, $sformatf(
          "%s: %0d passes over %0d handles seen, %0d wanted",
          what,
          (full_starts.size() > 0) ? full_starts.size() - 1 : 0,
          Handles,
          wanted
          ));
    for (int i = 1; i < full_starts.size(); i++) begin
      int pass;
      pass = full_starts[i] - full_starts[i-1];
      check(pass <= PassLimit, $sformatf(
            "%s: pass %0d took %0d cycles, above %0d", what, i, pass, PassLimit));
      if (pass > longest) begin
        longest = pass;
      end
    end
    $display("lrb_decide_sweep_tb: %s: %0d passes over %0d handles, longest %0d cycles (%0.2f us)",
             what, (full_starts.size() > 0) ? full_starts.size() - 1 : 0, Handles, longest,
             real'(longest) / 480.0);
  endtask

  task automatic fill(input int records);
    int waited = 0;
    records_wanted += records;
    while (((records_wanted > 0) || (alloc_queue.size() > 0) || alloc_valid) &&
           (waited < 40 * records + 1000)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    check((records_wanted == 0) && (alloc_queue.size() == 0), $sformatf(
          "%0d of %0d records not dispatched", records_wanted, records));
  endtask

  // Issues every handle once, deciding all entries but every keep-th
  task automatic fill_decided(input int keep, output int kept[$]);
    while (m_fresh < Handles) begin
      int first;
      first = m_fresh;
      fill((Handles - m_fresh < 256) ? Handles - m_fresh : 256);
      for (int h = first; h < m_fresh; h++) begin
        if (h % keep == keep - 1) begin
          kept.push_back(h);
        end else begin
          send(current_word(h, 4'd1));
        end
      end
      wait_drained(4000);
    end
  endtask

  task automatic wait_count(input int result, input int wanted, input int limit, output int taken);
    int start;
    start = cycle;
    while ((count[result] < wanted) && (cycle - start < limit)) begin
      @(posedge clk);
    end
    taken = cycle - start;
  endtask

  // The table full and every node at its credit limit, then every entry
  // overdue at once. No node can take an event, each forced accept kills
  // its node, and every entry is forced while the sweep keeps its pace.
  task automatic test_all_overdue(input bit held);
    int    taken;
    string what;
    what = held ? "every entry overdue, notices held" : "every entry overdue";
    set_config(MODE_REASSIGN, 4000, 2, 1);
    set_nodes('1, Handles / Nodes);
    fill(Handles);
    check((m_fresh == Handles) && (m_used == Handles), $sformatf(
          "table holds %0d of %0d entries", m_used, Handles));
    for (int n = 0; n < Nodes; n++) begin
      check(!eligible(n), $sformatf("node %0d eligible with the table full", n));
    end

    wait_boundary(0);
    if (held) begin
      notice_ready_pct = 0;
    end
    full_starts.delete();
    set_config(MODE_REASSIGN, 1, 2, 1);
    start_bound();
    wait_count(RES_FORCED, Handles, 12 * Handles + 4 * PassLimit, taken);
    check(count[RES_FORCED] == Handles, $sformatf(
          "%0d of %0d overdue entries forced", count[RES_FORCED], Handles));
    check(count[RES_REASSIGNED] == 0, "reassignment with no node eligible");
    for (int n = 0; n < Nodes; n++) begin
      check(!alive[n], $sformatf("node %0d alive after its forced accepts", n));
    end
    check_passes(what, 2);
    bound_from = -1;
    notice_ready_pct = 100;
    wait_drained(1000);
    check(m_used == 0, "entries left after every entry was forced");
    $display("lrb_decide_sweep_tb: %s: %0d forced in %0d cycles, longest wait %0d", what,
             count[RES_FORCED], taken, worst_wait);
  endtask

  // The same in force-accept mode, which gives the longest pass of this load:
  // a retry every three cycles, each giving the sweep two reads. Held, the
  // notice stream is stopped and the decision output takes half its beats.
  task automatic test_all_overdue_force(input bit held);
    int    taken;
    int    longest;
    string what;
    what = held ? "every entry overdue, force mode, streams held" :
        "every entry overdue, force mode";
    set_config(MODE_FORCE, 4000, 2, 1);
    set_nodes('1, Handles / Nodes);
    fill(Handles);
    check((m_fresh == Handles) && (m_used == Handles), $sformatf(
          "table holds %0d of %0d entries", m_used, Handles));

    wait_boundary(0);
    if (held) begin
      notice_ready_pct = 0;
      out_ready_pct    = 50;
    end
    full_starts.delete();
    set_config(MODE_FORCE, 1, 2, 1);
    start_bound();
    wait_count(RES_FORCED, Handles, 12 * Handles + 4 * PassLimit, taken);
    check(count[RES_FORCED] == Handles, $sformatf(
          "%0d of %0d overdue entries forced", count[RES_FORCED], Handles));
    check(count[RES_REASSIGNED] == 0, "reassignment in force mode");
    for (int n = 0; n < Nodes; n++) begin
      check(!alive[n], $sformatf("node %0d alive after its forced accepts", n));
    end
    check_passes(what, 2);

    // Passes that ran while retries entered every three cycles reach the
    // figure of the specification, 3N / 4
    longest = 0;
    for (int i = 1; i < full_starts.size(); i++) begin
      if (full_starts[i] - full_starts[i-1] > longest) begin
        longest = full_starts[i] - full_starts[i-1];
      end
    end
    if (!held) begin
      check((longest >= 3 * Handles / 4 - 4) && (longest <= 3 * Handles / 4 + 4), $sformatf(
            "%s: longest pass %0d cycles, %0d by the specification", what, longest, 3 * Handles / 4
            ));
    end
    bound_from = -1;
    notice_ready_pct = 100;
    out_ready_pct = 100;
    wait_drained(1000);
    check(m_used == 0, "entries left after every entry was forced");
    $display("lrb_decide_sweep_tb: %s: %0d forced in %0d cycles, longest wait %0d", what,
             count[RES_FORCED], taken, worst_wait);
  endtask

  // A decision input valid in every cycle, with records at the pick rate,
  // judged by the acceptance bounds of the specification: first with nothing
  // overdue, then with the dispatched entries forced, each time with the
  // decision output taking every beat and then only some.
  task automatic test_accept();
    int start;
    int open_at_start;
    set_config(MODE_FORCE, 4000, 2, 200);
    set_nodes('1, Handles / Nodes);
    grant_pct = 100;
    flood = 1'b1;
    records_wanted = Handles / 2;
    wait_cycles(6000);
    out_ready_pct = 60;
    wait_cycles(3000);
    out_ready_pct = 100;
    wait_cycles(3000);
    check(u_accept.lowest_share < 1.0, "no long run of TVALID without retries");
    check(count[RES_FORCED] == 0, "forced accept before the entries were overdue");

    // Every entry dispatched before this time unit overdue, while records go
    // on. The flood forwards none of them, so each is forced.
    wait_boundary(0);
    set_config(MODE_FORCE, 1, 2, 200);
    start = cycle;
    open_at_start = 0;
    for (int h = 0; h < m_fresh; h++) begin
      if (ent[h].valid && (unit_count(ent[h].stamp_clock) < unit_count(clock_at(start)))) begin
        open_at_start++;
      end
    end
    while ((count[RES_FORCED] < 64) && (cycle - start < 4 * PassLimit)) begin
      @(posedge clk);
    end
    wait_cycles(6000);
    out_ready_pct = 60;
    wait_cycles(3000);
    out_ready_pct = 100;
    wait_cycles(3000);
    check((open_at_start > 0) && (count[RES_FORCED] >= open_at_start), $sformatf(
          "%0d forced under the flood, %0d entries open when they fell overdue",
          count[RES_FORCED],
          open_at_start
          ));
    check(u_accept.lowest_share_retry < 1.0, "no long run of TVALID with retries");
    records_wanted = 0;
    flood = 1'b0;
    set_config(MODE_FORCE, 0, 2, 200);
    wait_drained(4 * PassLimit);
    $display("lrb_decide_sweep_tb: %0d flood words, %0d records, %0d forced", flood_count, m_fresh,
             count[RES_FORCED]);
  endtask

  // Eight nodes of 64 credits die with their events overdue while the table
  // is full. Every other node has four free credits, so all 512 events move.
  task automatic test_dead_eight(input bit held);
    bit    [Nodes-1:0] first_nodes;
    int                freed       [Nodes];
    int                taken;
    int                overdue;
    int                credit;
    string             what;
    what   = held ? "eight dead nodes, notices held" : "eight dead nodes";
    credit = Handles / Nodes;
    set_config(MODE_REASSIGN, 4000, 2, 4);
    first_nodes = '0;
    for (int n = 0; n < 8; n++) begin
      first_nodes[n] = 1'b1;
    end
    set_nodes(first_nodes, credit);
    fill(8 * credit);
    repeat (8) wait_boundary(0);
    set_nodes('1, credit);
    fill(Handles - 8 * credit);
    check(m_used == Handles, $sformatf("table holds %0d of %0d entries", m_used, Handles));

    // Four credits freed on every other node
    for (int n = 0; n < Nodes; n++) begin
      freed[n] = 0;
    end
    for (int h = 0; h < Handles; h++) begin
      if (ent[h].valid && (ent[h].node >= 8) && (freed[ent[h].node] < 4)) begin
        freed[ent[h].node]++;
        send(current_word(h, 4'd1));
      end
    end
    wait_drained(8000);

    // Only the first events are overdue, the others eight units later at least
    wait_boundary(0);
    overdue = int'(unit_count(clock_at(cycle)) - unit_count(ent[0].stamp_clock));
    full_starts.delete();
    set_config(MODE_REASSIGN, overdue, 2, 4);
    start_bound();
    if (held) begin
      notice_ready_pct = 0;
      wait_cycles(2 * PassLimit);
      check(count[RES_REASSIGNED] <= 2, $sformatf(
            "%0d reassigned with the notice stream held", count[RES_REASSIGNED]));
      check_passes({what, ", held"}, 1);
      full_starts.delete();
      notice_ready_pct = 100;
    end
    wait_count(RES_REASSIGNED, 8 * credit, (1 + 8 * credit / 32) * PassLimit + 512, taken);
    check(count[RES_REASSIGNED] == 8 * credit, $sformatf(
          "%0d of %0d events of the dead nodes reassigned", count[RES_REASSIGNED], 8 * credit));
    check(count[RES_FORCED] == 0, "forced accept with free credits elsewhere");
    for (int n = 0; n < Nodes; n++) begin
      check(alive[n] == (n >= 8), $sformatf("node %0d alive %0b", n, alive[n]));
    end
    if (!held) begin
      check_passes(what, 0);
      check(full_starts.size() >= 1, "no pass started during the reassignments");
    end
    bound_from = -1;
    wait_drained(1000);
    $display("lrb_decide_sweep_tb: %s: %0d moved in %0d cycles, longest wait %0d", what,
             count[RES_REASSIGNED], taken, worst_wait);
  endtask

  // A decision input valid in every cycle over the full table, with one
  // record every 480 cycles and 256 overdue entries to move
  task automatic test_flood_full(input bit held);
    int    kept  [$];
    int    taken;
    string what;
    what = held ? "decision flood, notices held" : "decision flood";
    set_config(MODE_REASSIGN, 4000, 2, 200);
    set_nodes('1, Handles / Nodes);
    fill_decided(64, kept);
    wait_boundary(0);

    flood   = 1'b1;
    rate_on = 1'b1;
    fork
      while (rate_on) begin
        wait_cycles(480);
        records_wanted++;
      end
    join_none
    if (held) begin
      notice_ready_pct = 0;
    end
    full_starts.delete();
    set_config(MODE_REASSIGN, 1, 2, 200);
    start_bound();
    wait_cycles(3 * PassLimit);
    check_passes(what, 2);
    notice_ready_pct = 100;
    wait_results(kept, RES_REASSIGNED, 40 * kept.size() + PassLimit, taken);
    check(
        count[RES_REASSIGNED] >= kept.size(), $sformatf(
        "%0d of %0d overdue entries reassigned under the flood", count[RES_REASSIGNED], kept.size()
        ));
    bound_from = -1;
    rate_on = 1'b0;
    flood = 1'b0;
    check(flood_count > 3 * PassLimit / 6, $sformatf(
          "%0d flood words in %0d cycles", flood_count, 3 * PassLimit));
    wait_drained(2000);
    $display("lrb_decide_sweep_tb: %s: %0d words, %0d moved, longest wait %0d", what, flood_count,
             count[RES_REASSIGNED], worst_wait);
  endtask

  // Entries at age 4,094 with OVERDUE at 4,095 over the full table, then
  // entries dispatched just before the clock wraps and overdue just after
  task automatic test_overdue_max();
    int     kept  [$];
    int     fresh [$];
    int     taken;
    int     start;
    longint unit;
    set_config(MODE_FORCE, 4095, 0, 200);
    set_nodes('1, Handles / Nodes);
    fill_decided(Handles + 1, kept);
    check((m_used == 0) && (kept.size() == 0), "entries left after the fill");

    // Age 4,094 for most of a unit, then 4,095 from the boundary
    wait_boundary(0);
    unit = unit_count(clock_at(cycle));
    fill(32);
    for (int h = 0; h < Handles; h++) begin
      if (ent[h].valid) begin
        fresh.push_back(h);
      end
    end
    set_clock((unit + 4094) * Unit + 2000);
    wait_cycles(2 * PassLimit / 3);
    check(count[RES_FORCED] == 0, "entry forced at age 4,094");
    wait_boundary(0);
    start = cycle;
    full_starts.delete();
    wait_results(fresh, RES_FORCED, PassLimit + 512, taken);
    check(
        count[RES_FORCED] == fresh.size(), $sformatf(
        "%0d of %0d entries at OVERDUE 4,095 forced within a pass", count[RES_FORCED], fresh.size()
        ));
    $display("lrb_decide_sweep_tb: %0d entries at OVERDUE 4,095 forced %0d cycles after age 4,095",
             fresh.size(), taken);

    // Dispatched in the last unit before the wrap, overdue in the first
    set_config(MODE_FORCE, 1, 0, 200);
    set_clock(4095 * longint'(Unit) + 2000);
    fresh.delete();
    fill(32);
    for (int h = 0; h < Handles; h++) begin
      if (ent[h].valid) begin
        fresh.push_back(h);
      end
    end
    check(count[RES_FORCED] == 32, "entry forced before the wrap");
    wait_boundary(0);
    check(coarse(cycle) == 0, $sformatf("coarse time %0d after the wrap", coarse(cycle)));
    wait_results(fresh, RES_FORCED, PassLimit + 512, taken);
    check(count[RES_FORCED] == 64, $sformatf(
          "%0d of 32 entries overdue across the wrap forced within a pass", count[RES_FORCED] - 32
          ));
    $display("lrb_decide_sweep_tb: 32 entries overdue across the clock wrap forced in %0d cycles",
             taken);
    wait_drained(1000);
  endtask

  // Cycles in which the sweep starts a pass at handle zero
  int sweep_starts[$];
  bit rate_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_decide.pass_start) begin
      sweep_starts.push_back(cycle);
    end
  end

  // Random traffic with every mode, death, revival and backpressure
  task automatic test_random(input int length);
    exact_pick = 1'b0;
    in_gap_pct = 30;
    out_ready_pct = 70;
    notice_ready_pct = 60;
    grant_pct = 50;
    for (int n = 0; n < Nodes; n++) begin
      set_node(n, $urandom_range(99) < 85, $urandom_range(2, 8));
    end
    set_config(MODE_REASSIGN, 1, 2, 3);
    for (int step = 0; step < length * 4; step++) begin
      int action;
      action = $urandom_range(99);
      if (action < 8) begin
        set_config(dec_mode_e'($urandom_range(99) < 25), $urandom_range(1, 2), ($urandom_range(99
                   ) < 15) ? 0 : $urandom_range(1, 3), $urandom_range(2, 6));
      end else if (action < 18) begin
        int n;
        n = $urandom_range(Nodes - 1);
        set_node(n, $urandom_range(99) < 85, $urandom_range(2, 8));
      end else if ((action < 20) && (step > 4)) begin
        cfg.epoch <= cfg.epoch + 1'b1;
        reset_unit($urandom_range(1));
      end
      if ($urandom_range(99) < 40) begin
        int start;
        start = $urandom_range(Nodes - 1);
        for (int i = 0; i < Nodes; i++) begin
          if (!alive[(start+i)%Nodes]) begin
            revive((start + i) % Nodes);
            break;
          end
        end
      end
      records_wanted = $urandom_range(Nodes);
      for (int k = 0; k < Unit / 4; k++) begin
        @(posedge clk);
        for (int h = 0; h < m_fresh; h++) begin
          if (ent[h].valid && ((handle_result[h] == -1) || (handle_result[h] == RES_REASSIGNED)) &&
              ($urandom_range(
                  9999
              ) < 3)) begin
            handle_result[h] = -2;
            if ($urandom_range(99) < 70) begin
              send(current_word(h, 4'($urandom)), $urandom_range(Unit));
            end
          end
        end
      end
    end
    records_wanted = 0;
    for (int n = 0; n < Nodes; n++) begin
      revive(n);
    end
    set_config(MODE_FORCE, 0, 0, 200);
    wait_drained(Unit * 2);
    out_ready_pct = 100;
    notice_ready_pct = 100;
    wait_drained(Unit);

    // Retries still queued leave no expected output behind them
    for (int waited = 0; (m_used > 0) && (waited < Unit); waited++) begin
      @(posedge clk);
    end
    wait_drained(Unit);
    check(m_used == 0, "entries left at overdue zero");
    for (int r = 0; r < 7; r++) begin
      result_e result;
      result = result_e'(r);
      $display("lrb_decide_sweep_tb: %0d %s", count[r], result.name());
    end
    check(
        count[RES_FORCED] > 0 && count[RES_REASSIGNED] > 0 && count[RES_FORWARD] > 0 &&
          count[RES_STALE] > 0,
        "random run missed an outcome");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    cfg = '{
        mode: MODE_FORCE,
        overdue: RST_OVERDUE,
        max_reassign: RST_MAX_REASSIGN,
        dead_misses: RST_DEAD_MISSES,
        epoch: 2'd0
    };
    for (int n = 0; n < Nodes; n++) begin
      node_cfg[n] = '{enable: 1'b0, weight: RST_WEIGHT, credit: RST_CREDIT};
      node_cfg_set[n] = node_cfg[n];
    end
    for (int r = 0; r < 7; r++) begin
      count[r] = 0;
    end
    if (!$value$plusargs("test=%s", test)) begin
      test = "decide_sweep_force";
    end
    if (!$value$plusargs("LRB_TEST=%s", name)) begin
      name = test;
    end

    scramble_table();
    wait_cycles(3);
    rst_n <= 1'b1;
    reset_cycle  = cycle + 1;
    clock_offset = 0;
    @(posedge clk);

    case (test)
      "decide_sweep_force": test_force();
      "decide_sweep_pair": test_pair();
      "decide_sweep_reassign": test_reassign();
      "decide_sweep_no_candidate": test_no_candidate();
      "decide_sweep_collide": test_collide();
      "decide_sweep_fresh": test_fresh();
      "decide_sweep_retry_discard": test_retry_discard();
      "decide_sweep_throughput": test_throughput();
      "decide_sweep_backpressure": test_backpressure();
      "decide_sweep_retry_room": test_retry_room();
      "decide_sweep_flood", "decide_sweep_flood_reduced": test_flood();
      "decide_sweep_move_window": test_move_window();
      "decide_sweep_pass": test_pass();
      "decide_sweep_all_overdue": test_all_overdue(1'b0);
      "decide_sweep_all_overdue_held": test_all_overdue(1'b1);
      "decide_sweep_all_overdue_force": test_all_overdue_force(1'b0);
      "decide_sweep_all_overdue_force_held": test_all_overdue_force(1'b1);
      "decide_sweep_accept": test_accept();
      "decide_sweep_dead_eight": test_dead_eight(1'b0);
      "decide_sweep_dead_eight_held": test_dead_eight(1'b1);
      "decide_sweep_flood_full": test_flood_full(1'b0);
      "decide_sweep_flood_full_held": test_flood_full(1'b1);
      "decide_sweep_overdue_max": test_overdue_max();
      "decide_sweep_random": test_random(8);
      // Two nodes and four entries draw fewer reassignments per step
      "decide_sweep_random_formal": test_random(16);
      default: check(1'b0, $sformatf("no test named %s", test));
    endcase

    wait_cycles(4);
    if (STAGE) begin
      u_accept.report("lrb_decide_sweep_tb");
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

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Credit conservation: the nodes' outstanding counts add up to the entries
  // in use plus the grants not yet allocated.
  int credit_sum;

  always_comb begin
    credit_sum = 0;
    for (int n = 0; n < Nodes; n++) begin
      credit_sum += int'(node_stat[n].outstanding);
    end
  end

  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) credit_sum == int'(used) + pending_grants)
  else $error("lrb_decide_sweep_tb: %0d credits against %0d entries", credit_sum, used);

  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {evt.forwarded, evt.forced, evt.reassigned}
  ))
  else $error("lrb_decide_sweep_tb: more than one close of an entry in one cycle");

endmodule

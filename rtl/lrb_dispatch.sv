// =============================================================================
// lrb_dispatch.sv
// Node selection by weighted load within credits
// =============================================================================

module lrb_dispatch
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type node_cfg_t = lrb_pkg::node_cfg_t,
    parameter type node_stat_t = lrb_pkg::node_stat_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  node_cfg_t  [CFG.nodes-1:0] node_cfg_i,
    input  logic                       node_wr_i,
    input  logic       [   NODE_W-1:0] node_wr_idx_i,
    input  logic                       revive_valid_i,
    input  logic       [   NODE_W-1:0] revive_node_i,
    input  logic       [          7:0] dead_misses_i,
    output logic                       grant_valid_o,
    input  logic                       grant_ready_i,
    output logic       [   NODE_W-1:0] grant_node_o,
    input  logic                       credit_ret_valid_i,
    input  logic       [   NODE_W-1:0] credit_ret_node_i,
    input  logic                       credit_ret_miss_i,
    input  logic                       reassign_req_i,
    output logic                       reassign_ready_o,
    output logic                       reassign_best_valid_o,
    output logic       [   NODE_W-1:0] reassign_best_o,
    output logic                       reassign_second_valid_o,
    output logic       [   NODE_W-1:0] reassign_second_o,
    input  logic                       move_valid_i,
    input  logic       [   NODE_W-1:0] move_node_i,
    output logic                       credit_avail_o,
    output node_stat_t [CFG.nodes-1:0] node_stat_o,
    output node_dead_t                 dead_o
);

  localparam int unsigned Nodes = CFG.nodes;
  localparam int unsigned IdxWidth = (Nodes > 1) ? $clog2(Nodes) : 1;
  localparam int unsigned Levels = (Nodes > 1) ? $clog2(Nodes) : 1;
  localparam int unsigned Leaves = 2 ** Levels;
  localparam int unsigned TreeStages = (Levels + 1) / 2;
  localparam int unsigned HoldCycles = TreeStages + 1;
  localparam int unsigned GroupSize = 16;
  localparam int unsigned Groups = (Nodes + GroupSize - 1) / GroupSize;
  localparam int unsigned HoldWidth = $clog2(HoldCycles + 1);
  localparam int unsigned CostWidth = 13;
  localparam int unsigned MaxCost = 4096;
  localparam int unsigned LoadWidth = $clog2((2 ** CREDIT_W - 1) * MaxCost + 1);
  localparam int unsigned DeltaWidth = LoadWidth + 1;

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [LoadWidth-1:0] load_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic signed [DeltaWidth-1:0] delta_t;

  typedef struct packed {
    logic  idle;
    load_t load;
    idx_t  node;
  } cand_t;

  // Lowest and second lowest candidate of a subtree
  typedef struct packed {
    cand_t best;
    cand_t second;
  } pair_t;

  localparam int unsigned CandWidth = $bits(cand_t);
  localparam cand_t NoCandidate = '{idle: 1'b1, load: '0, node: '0};
  localparam pair_t NoPair = '{best: NoCandidate, second: NoCandidate};

  /* verilator lint_off UNUSEDSIGNAL */
  // Node numbers are carried along, never compared
  function automatic logic below(cand_t value, cand_t limit);
    return {value.idle, value.load} < {limit.idle, limit.load};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The low subtree holds the lower node numbers and wins ties. The three
  // compares are made side by side so that a merge costs one compare.
  function automatic pair_t merge(pair_t low, pair_t high);
    pair_t result;
    if (below(high.best, low.best)) begin
      result.best   = high.best;
      result.second = below(high.second, low.best) ? high.second : low.best;
    end else begin
      result.best   = low.best;
      result.second = below(high.best, low.second) ? high.best : low.second;
    end
    return result;
  endfunction

  // Two merge levels in one: the bests of four pairs are compared with each
  // other and with the other pairs' seconds side by side, then picked by
  // one-hot selects, so no compare waits for another. Lower pairs win ties.
  function automatic pair_t merge4(pair_t [3:0] group);
    pair_t                      result;
    logic  [          3:0][3:0] ahead;
    logic  [          3:0][3:0] second_ahead;
    logic  [          3:0]      win;
    logic  [          3:0][3:0] runner;
    logic  [CandWidth-1:0]      best_bits;
    logic  [CandWidth-1:0]      second_bits;

    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        if (i < j) begin
          ahead[i][j]        = !below(group[j].best, group[i].best);
          second_ahead[i][j] = !below(group[j].best, group[i].second);
        end else if (i > j) begin
          ahead[i][j]        = below(group[i].best, group[j].best);
          second_ahead[i][j] = below(group[i].second, group[j].best);
        end else begin
          ahead[i][j]        = 1'b1;
          second_ahead[i][j] = 1'b1;
        end
      end
    end

    // Winner among the bests, and for each winner the runner-up among the rest
    for (int w = 0; w < 4; w++) begin
      win[w] = &ahead[w];
      for (int r = 0; r < 4; r++) begin
        runner[w][r] = (r != w);
        for (int k = 0; k < 4; k++) begin
          if (k != w) begin
            runner[w][r] &= ahead[r][k];
          end
        end
      end
    end

    // The second is the winner's own second or the runner-up's best
    best_bits   = '0;
    second_bits = '0;
    for (int w = 0; w < 4; w++) begin
      best_bits |= group[w].best & {CandWidth{win[w]}};
      for (int r = 0; r < 4; r++) begin
        if (r != w) begin
          second_bits |= (second_ahead[w][r] ? group[w].second : group[r].best) &
              {CandWidth{win[w] && runner[w][r]}};
        end
      end
    end
    result.best   = cand_t'(best_bits);
    result.second = cand_t'(second_bits);
    return result;
  endfunction

  // ===========================================================================
  // Node state
  // ===========================================================================

  logic  [    Nodes-1:0][CREDIT_W-1:0] outstanding_q;
  load_t [    Nodes-1:0]               load_q;
  logic  [    Nodes-1:0][WEIGHT_W-1:0] weight_q;
  logic  [    Nodes-1:0]               alive_q;
  logic  [    Nodes-1:0][         7:0] misses_q;
  logic  [    Nodes-1:0]               eligible;
  logic  [    Nodes-1:0]               eligible_q;
  logic  [    Nodes-1:0]               picked;
  logic  [    Nodes-1:0]               returned;
  logic  [    Nodes-1:0]               charged_q;
  logic  [    Nodes-1:0]               released_q;
  logic  [    Nodes-1:0]               rc_hit_q;
  logic  [    Nodes-1:0]               recomputing;
  logic  [    Nodes-1:0]               weight_idle;

  logic                                pick;
  logic                                take;
  logic                                best_valid;
  idx_t                                best_node;
  logic                                second_valid;
  idx_t                                second_node;
  idx_t                                move_node;
  idx_t                                return_node;
  logic  [ CREDIT_W-1:0]               count_up      [Nodes];
  logic  [ CREDIT_W-1:0]               count_down    [Nodes];
  cost_t [    Nodes-1:0]               node_cost;
  load_t [    Nodes-1:0]               load_up;
  load_t [    Nodes-1:0]               load_down;
  load_t [    Nodes-1:0]               load_next;
  logic  [HoldWidth-1:0]               hold_q;
  load_t                               rc_total_q;
  load_t                               rc_up_q;
  load_t                               rc_down_q;

  logic                                rc_busy;
  idx_t                                rc_node_q;
  logic  [ WEIGHT_W-1:0]               rc_weight_q;

  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      eligible[n] = node_cfg_i[n].enable && alive_q[n] && (outstanding_q[n] < node_cfg_i[n].credit);
      node_stat_o[n].alive = alive_q[n];
      node_stat_o[n].misses = misses_q[n];
      node_stat_o[n].outstanding = outstanding_q[n];
    end
  end

  // A record pick and a reassignment never fall in one cycle. The new node of
  // a reassignment is charged in the cycle it is checked as a candidate.
  assign move_node = idx_t'(move_node_i);
  assign take      = pick || move_valid_i;

  // The pick is the latest signal of the cycle, so it only gates a decode
  // made from flops and a count already formed both ways.
  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      picked[n] = (pick && (best_node == idx_t'(n))) || (move_valid_i && (move_node == idx_t'(n)));
      returned[n] = credit_ret_valid_i && (credit_ret_node_i == NODE_W'(n));
      recomputing[n] = rc_busy && (rc_node_q == idx_t'(n));
      count_up[n] = returned[n] ? outstanding_q[n] : outstanding_q[n] + 1'b1;
      count_down[n] = returned[n] ? outstanding_q[n] - 1'b1 : outstanding_q[n];

      // A node with nothing outstanding has no load to recompute
      weight_idle[n] = (outstanding_q[n] == '0) && !recomputing[n];
    end
  end

  // Loads follow the counts one cycle late, to keep the pick out of the
  // load adders. The hold after a pick covers the extra cycle. Synthesis
  // merges each node's sum and difference into one adder behind the
  // operand select, so the select must come straight from a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charged_q  <= '0;
      released_q <= '0;
    end else begin
      charged_q  <= picked;
      released_q <= returned;
    end
  end

  assign return_node = idx_t'(credit_ret_node_i);

  // Each node has its own cost table, so a pick or return selects a sum
  // already formed instead of waiting for a shared weight mux.
  for (genvar n = 0; n < Nodes; n++) begin : g_cost
    lrb_cost_table u_cost (
        .weight_i(weight_q[n]),
        .cost_o  (node_cost[n])
    );
  end

  // The load equals the count of the cycle before times the cost of
  // weight_q. A recompute replaces load and weight together. Its three
  // results are chosen by the node's own change flops, so no late select
  // fans out to every node and no adder follows the result.
  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      load_up[n]   = load_q[n] + load_t'(node_cost[n]);
      load_down[n] = load_q[n] - load_t'(node_cost[n]);
      if (rc_hit_q[n]) begin
        if (charged_q[n] && !released_q[n]) begin
          load_next[n] = rc_up_q;
        end else if (released_q[n] && !charged_q[n]) begin
          load_next[n] = rc_down_q;
        end else begin
          load_next[n] = rc_total_q;
        end
      end else if (charged_q[n]) begin
        load_next[n] = released_q[n] ? load_q[n] : load_up[n];
      end else begin
        load_next[n] = released_q[n] ? load_down[n] : load_q[n];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      load_q        <= '0;
      weight_q      <= {Nodes{RST_WEIGHT}};
    end else begin
      load_q <= load_next;
      for (int n = 0; n < int'(Nodes); n++) begin
        outstanding_q[n] <= picked[n] ? count_up[n] : count_down[n];

        if (rc_hit_q[n]) begin
          weight_q[n] <= rc_weight_q;
        end else if (weight_idle[n]) begin
          weight_q[n] <= node_cfg_i[n].weight;
        end
      end
    end
  end

  // ===========================================================================
  // Node health
  // ===========================================================================

  logic [Nodes-1:0][7:0] miss_next;
  logic [Nodes-1:0]      limit_hit;
  logic [Nodes-1:0]      revived;
  logic [Nodes-1:0]      dying;
  logic                  declare_dead;

  // Each node forms its own next miss count and limit test, so the returning
  // node only selects among results already formed. Only the miss that takes
  // a live node over the limit is reported, and a revival in the same cycle
  // wins.
  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      miss_next[n] = (misses_q[n] == 8'hFF) ? 8'hFF : misses_q[n] + 1'b1;
      limit_hit[n] = (miss_next[n] >= dead_misses_i);
      revived[n]   = revive_valid_i && (revive_node_i == NODE_W'(n));
      dying[n]     = returned[n] && credit_ret_miss_i && alive_q[n] && limit_hit[n] && !revived[n];
    end
  end

  assign declare_dead = |dying;

  // A node is declared dead by the miss that brings its count to the limit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q  <= '1;
      misses_q <= '0;
    end else begin
      for (int n = 0; n < int'(Nodes); n++) begin
        if (revived[n]) begin
          alive_q[n]  <= 1'b1;
          misses_q[n] <= '0;
        end else if (returned[n] && credit_ret_miss_i) begin
          misses_q[n] <= miss_next[n];
          if (limit_hit[n]) begin
            alive_q[n] <= 1'b0;
          end
        end else if (returned[n]) begin
          misses_q[n] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_avail_o <= 1'b0;
      eligible_q     <= '0;
      dead_o         <= '0;
    end else begin
      credit_avail_o <= |eligible;
      eligible_q     <= eligible;
      dead_o.valid   <= declare_dead;
      dead_o.node    <= credit_ret_node_i;
    end
  end

  // ===========================================================================
  // Minimum tree
  // ===========================================================================

  // Eligibility enters registered, so the leaves show one cycle: the
  // eligibility of that cycle and the load that follows it.
  pair_t [Leaves-1:0] leaf;

  always_comb begin
    leaf = {Leaves{NoPair}};
    for (int n = 0; n < int'(Nodes); n++) begin
      leaf[n].best = '{idle: !eligible_q[n], load: load_q[n], node: idx_t'(n)};
    end
  end

  // Each stage holds two levels of merges, the last one or two.
  for (genvar s = 0; s < TreeStages; s++) begin : g_stage
    localparam int unsigned InWidth = Leaves >> (2 * s);
    localparam int unsigned StageLevels = (Levels - 2 * s >= 2) ? 2 : 1;
    localparam int unsigned OutWidth = InWidth >> StageLevels;

    pair_t [ InWidth-1:0] stage_in;
    pair_t [OutWidth-1:0] stage_out;

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the node numbers and idle flags of the root are read
    pair_t [OutWidth-1:0] value_q;
    /* verilator lint_on UNUSEDSIGNAL */

    if (s == 0) begin : g_first
      assign stage_in = leaf;
    end else begin : g_next
      assign stage_in = g_stage[s-1].value_q;
    end

    if (StageLevels == 2) begin : g_two
      always_comb begin
        for (int i = 0; i < int'(OutWidth); i++) begin
          stage_out[i] = merge4(stage_in[4*i+:4]);
        end
      end
    end else begin : g_one
      always_comb begin
        for (int i = 0; i < int'(OutWidth); i++) begin
          stage_out[i] = merge(stage_in[2*i], stage_in[2*i+1]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        value_q <= {OutWidth{NoPair}};
      end else begin
        value_q <= stage_out;
      end
    end
  end

  assign best_valid   = !g_stage[TreeStages-1].value_q[0].best.idle;
  assign best_node    = g_stage[TreeStages-1].value_q[0].best.node;
  assign second_valid = !g_stage[TreeStages-1].value_q[0].second.idle;
  assign second_node  = g_stage[TreeStages-1].value_q[0].second.node;

  // ===========================================================================
  // Grant
  // ===========================================================================

  // After a pick or a move the root is stale until the update has reached
  // the leaves and passed every stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (take) begin
      hold_q <= HoldWidth'(HoldCycles);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  // The best node is checked again against its state now, because its
  // credit or enable may have changed since it entered the tree. Records
  // wait while a reassignment is pending, so that its view stays fresh.
  assign grant_valid_o = best_valid && eligible[best_node] && (hold_q == '0) && !reassign_req_i &&
      !move_valid_i;
  assign grant_node_o = NODE_W'(best_node);
  assign pick = grant_valid_o && grant_ready_i;

  // ===========================================================================
  // Reassignment candidates
  // ===========================================================================

  // The two lowest nodes, so that the entry's own node can be excluded. The
  // view is fresh once no pick or move is in the tree, and both candidates
  // are checked against their state now. A move is taken in this same cycle,
  // so the ready does not look at it.
  assign reassign_ready_o = (hold_q == '0) &&
      (!best_valid || eligible[best_node]) && (!second_valid || eligible[second_node]);
  assign reassign_best_valid_o = best_valid;
  assign reassign_best_o = NODE_W'(best_node);
  assign reassign_second_valid_o = second_valid;
  assign reassign_second_o = NODE_W'(second_node);

  // ===========================================================================
  // Load recompute
  // ===========================================================================

  logic   [    Nodes-1:0] stale_weight;
  logic   [    Nodes-1:0] stale_q;
  logic   [   Groups-1:0] group_valid;
  logic   [   Groups-1:0] group_valid_q;
  idx_t                   group_first      [Groups];
  idx_t                   group_first_q    [Groups];
  cost_t                  rc_cost_q;
  delta_t                 rc_event_up;
  delta_t                 rc_event_down;
  logic                   first_valid;
  idx_t                   first_node;
  logic                   first_valid_q;
  idx_t                   first_node_q;

  logic                   rc_issue;
  logic                   rc_snap_q;
  logic                   rc_mul_q;
  logic                   rc_sum_q;
  logic                   rc_fold_q;
  logic                   rc_done_q;
  logic                   rc_charged_q;
  logic                   rc_released_q;
  cost_t                  rc_cost;
  logic   [ CREDIT_W-1:0] rc_outstanding;
  logic   [ CREDIT_W-1:0] rc_outstanding_q;
  logic   [CostWidth+3:0] rc_low_q;
  logic   [CostWidth+3:0] rc_high_q;
  load_t                  rc_product_q;
  delta_t                 rc_event;
  delta_t                 rc_delta_q;

  // Busy nodes whose load was computed at another weight than the configured
  // one. Comparing rather than waiting for the write strobe also covers a
  // datapath reset that kept the registers. The flags are registered ahead
  // of the priority encoder to keep the recompute state out of it.
  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      stale_weight[n] = (weight_q[n] != node_cfg_i[n].weight) && (outstanding_q[n] != '0) &&
          !recomputing[n];
    end
  end

  // Lowest stale node, found in two registered steps: first within groups
  // of sixteen nodes, then across the groups
  always_comb begin
    for (int g = 0; g < int'(Groups); g++) begin
      group_valid[g] = 1'b0;
      group_first[g] = '0;
      for (int k = GroupSize - 1; k >= 0; k--) begin
        if ((g * GroupSize + k < int'(Nodes)) && stale_q[g*GroupSize+k]) begin
          group_valid[g] = 1'b1;
          group_first[g] = idx_t'(g * GroupSize + k);
        end
      end
    end
  end

  always_comb begin
    first_valid = 1'b0;
    first_node  = '0;
    for (int g = int'(Groups) - 1; g >= 0; g--) begin
      if (group_valid_q[g]) begin
        first_valid = 1'b1;
        first_node  = group_first_q[g];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q       <= '0;
      group_valid_q <= '0;
      group_first_q <= '{default: '0};
      first_valid_q <= 1'b0;
      first_node_q  <= '0;
    end else begin
      stale_q       <= stale_weight;
      group_valid_q <= group_valid;
      group_first_q <= group_first;
      first_valid_q <= first_valid;
      first_node_q  <= first_node;
    end
  end

  assign rc_busy  = rc_snap_q || rc_mul_q || rc_sum_q || rc_fold_q || rc_done_q;
  assign rc_issue = first_valid_q && !rc_busy;

  // The new cost is looked up at issue and held, so the products start from
  // a flop.
  lrb_cost_table u_rc_cost (
      .weight_i(node_cfg_i[first_node_q].weight),
      .cost_o  (rc_cost)
  );

  // Issue, snapshot, multiply, sum, fold and done. Picks and returns on the
  // node from the snapshot on are collected at the new cost and added to the
  // product. The node of the done cycle is decoded a cycle ahead into one
  // flop per node, which selects the result at that node's load.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_snap_q <= 1'b0;
      rc_mul_q  <= 1'b0;
      rc_sum_q  <= 1'b0;
      rc_fold_q <= 1'b0;
      rc_done_q <= 1'b0;
      rc_hit_q  <= '0;
    end else begin
      rc_snap_q <= rc_issue;
      rc_mul_q  <= rc_snap_q;
      rc_sum_q  <= rc_mul_q;
      rc_fold_q <= rc_sum_q;
      rc_done_q <= rc_fold_q;
      for (int n = 0; n < int'(Nodes); n++) begin
        rc_hit_q[n] <= rc_fold_q && (rc_node_q == idx_t'(n));
      end
    end
  end

  assign rc_outstanding = outstanding_q[rc_node_q];

  // Load changes lag the count by one cycle. The snapshot count already
  // holds the change that reaches the load in the snapshot cycle, so changes
  // are collected from the cycle after it. The node is compared when the
  // change is made and the result kept in a flop, so the sums start clean.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_charged_q  <= 1'b0;
      rc_released_q <= 1'b0;
    end else begin
      rc_charged_q  <= (pick && (best_node == rc_node_q)) || (move_valid_i && (move_node == rc_node_q));
      rc_released_q <= credit_ret_valid_i && (return_node == rc_node_q);
    end
  end

  always_comb begin
    rc_event      = '0;
    rc_event_up   = delta_t'(rc_cost_q);
    rc_event_down = -delta_t'(rc_cost_q);
    if (rc_charged_q && !rc_released_q) begin
      rc_event      = delta_t'(rc_cost_q);
      rc_event_up   = delta_t'(rc_cost_q) << 1;
      rc_event_down = '0;
    end else if (rc_released_q && !rc_charged_q) begin
      rc_event      = -delta_t'(rc_cost_q);
      rc_event_up   = '0;
      rc_event_down = -(delta_t'(rc_cost_q) << 1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rc_issue) begin
      rc_node_q   <= first_node_q;
      rc_weight_q <= node_cfg_i[first_node_q].weight;
      rc_cost_q   <= rc_cost;
    end
    if (rc_snap_q) begin
      rc_outstanding_q <= rc_outstanding;
      rc_delta_q       <= '0;
    end
    if (rc_mul_q) begin
      rc_low_q   <= rc_outstanding_q[3:0] * rc_cost_q;
      rc_high_q  <= rc_outstanding_q[CREDIT_W-1:4] * rc_cost_q;
      rc_delta_q <= rc_delta_q + rc_event;
    end
    if (rc_sum_q) begin
      rc_product_q <= load_t'(rc_low_q) + (load_t'(rc_high_q) << 4);
      rc_delta_q   <= rc_delta_q + rc_event;
    end
    if (rc_fold_q) begin
      rc_total_q <= load_t'(delta_t'(rc_product_q) + rc_delta_q + rc_event);
      rc_up_q    <= load_t'(delta_t'(rc_product_q) + rc_delta_q + rc_event_up);
      rc_down_q  <= load_t'(delta_t'(rc_product_q) + rc_delta_q + rc_event_down);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Weight changes are found by comparison, not by the write strobe
  logic unused_inputs;
  assign unused_inputs = node_wr_i ^ (^node_wr_idx_i);
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic load_wrong;
  int   load_wrong_node;
  int   load_count;

  always_comb begin
    load_wrong = 1'b0;
    load_wrong_node = 0;
    for (int n = 0; n < int'(Nodes); n++) begin
      load_count = int'(outstanding_q[n]) - int'(charged_q[n]) + int'(released_q[n]);
      if (32'(load_q[n]) !=
          load_count * (MaxCost / ((weight_q[n] == '0) ? 1 : 32'(weight_q[n])))) begin
        load_wrong = 1'b1;
        load_wrong_node = n;
      end
    end
  end

  a_grant_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o |-> node_cfg_i[best_node].enable &&
      (outstanding_q[best_node] < node_cfg_i[best_node].credit))
  else $error("lrb_dispatch: grant offered to node %0d, which is not eligible", best_node);

  a_grant_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> 32'(best_node) < Nodes)
  else $error("lrb_dispatch: grant node %0d out of range", best_node);

  a_pick_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      take |=> (!grant_valid_o && !reassign_ready_o) [* HoldCycles])
  else $error("lrb_dispatch: grant within the selection latency of a pick or move");

  // The old node's miss follows one cycle after the new node is charged
  a_move_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_valid_i |-> !pick && (32'(move_node_i) < Nodes) && !$past(
      move_valid_i
  ))
  else $error("lrb_dispatch: move to node %0d with a pick or right after a move", move_node_i);

  a_move_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $past(
      move_valid_i
  ) |-> credit_ret_valid_i && credit_ret_miss_i && (credit_ret_node_i != $past(
      move_node_i
  )))
  else $error("lrb_dispatch: move to node %0d without the old node's miss", $past(move_node_i));

  a_move_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_valid_i |-> node_cfg_i[move_node].enable && alive_q[move_node] &&
      (outstanding_q[move_node] < node_cfg_i[move_node].credit))
  else
    $error("lrb_dispatch: reassigned event charged to node %0d, which is not eligible", move_node);

  a_recompute_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      rc_hit_q
  ) && ((|rc_hit_q) == rc_done_q) && (!rc_done_q || rc_hit_q[rc_node_q]))
  else $error("lrb_dispatch: recompute result aimed at the wrong node");

  a_recompute_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rc_done_q |-> (charged_q[rc_node_q] == rc_charged_q) && (released_q[rc_node_q] == rc_released_q))
  else $error("lrb_dispatch: node %0d change flops disagree with the recompute", rc_node_q);

  a_move_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_valid_i |-> reassign_req_i)
  else $error("lrb_dispatch: move without a reassignment request");

  a_second_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_valid |-> best_valid && (second_node != best_node))
  else $error("lrb_dispatch: second candidate %0d without a distinct best", second_node);

  a_dead_ineligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> alive_q[best_node])
  else $error("lrb_dispatch: grant offered to dead node %0d", best_node);

  a_return_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_ret_valid_i |-> (32'(credit_ret_node_i) < Nodes) && (outstanding_q[return_node] != '0))
  else $error("lrb_dispatch: credit returned by node %0d, which holds none", credit_ret_node_i);

  a_dead_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dead_o.valid |-> !alive_q[idx_t'(dead_o.node)] && (32'(dead_o.node) < Nodes))
  else $error("lrb_dispatch: node %0d reported dead while alive", dead_o.node);

  a_load_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_wrong)
  else $error("lrb_dispatch: load of node %0d is not outstanding times cost", load_wrong_node);
`endif

endmodule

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
    output node_stat_t [CFG.nodes-1:0] node_stat_o
);

  localparam int unsigned Nodes = CFG.nodes;
  localparam int unsigned IdxWidth = (Nodes > 1) ? $clog2(Nodes) : 1;
  localparam int unsigned Levels = (Nodes > 1) ? $clog2(Nodes) : 1;
  localparam int unsigned Leaves = 2 ** Levels;
  localparam int unsigned TreeStages = (Levels + 1) / 2;
  localparam int unsigned HoldWidth = $clog2(TreeStages + 1);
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

  // ===========================================================================
  // Node state
  // ===========================================================================

  logic  [    Nodes-1:0][CREDIT_W-1:0] outstanding_q;
  load_t [    Nodes-1:0]               load_q;
  logic  [    Nodes-1:0][WEIGHT_W-1:0] weight_q;
  logic  [    Nodes-1:0]               alive_q;
  logic  [    Nodes-1:0][         7:0] misses_q;
  logic  [    Nodes-1:0]               eligible;
  logic  [    Nodes-1:0]               picked;
  logic  [    Nodes-1:0]               returned;
  logic  [    Nodes-1:0]               recomputing;
  logic  [    Nodes-1:0]               weight_idle;

  logic                                pick;
  logic                                take;
  idx_t                                take_node;
  logic                                best_valid;
  idx_t                                best_node;
  logic                                second_valid;
  idx_t                                second_node;
  idx_t                                move_node;
  idx_t                                return_node;
  cost_t                               pick_cost;
  cost_t                               return_cost;
  logic  [HoldWidth-1:0]               hold_q;

  logic                                rc_busy;
  logic                                rc_done;
  idx_t                                rc_node_q;
  logic  [ WEIGHT_W-1:0]               rc_weight_q;
  load_t                               rc_load;

  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      eligible[n] = node_cfg_i[n].enable && alive_q[n] && (outstanding_q[n] < node_cfg_i[n].credit);
      node_stat_o[n].alive = alive_q[n];
      node_stat_o[n].misses = misses_q[n];
      node_stat_o[n].outstanding = outstanding_q[n];
    end
  end

  // A record pick and a reassignment never fall in one cycle.
  assign move_node = idx_t'(move_node_i);
  assign take      = pick || move_valid_i;
  assign take_node = move_valid_i ? move_node : best_node;

  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      picked[n] = take && (take_node == idx_t'(n));
      returned[n] = credit_ret_valid_i && (credit_ret_node_i == NODE_W'(n));
      recomputing[n] = rc_busy && (rc_node_q == idx_t'(n));

      // A node with nothing outstanding has no load to recompute
      weight_idle[n] = (outstanding_q[n] == '0) && !picked[n] && !recomputing[n];
    end
  end

  assign return_node = idx_t'(credit_ret_node_i);

  lrb_cost_table u_pick_cost (
      .weight_i(weight_q[take_node]),
      .cost_o  (pick_cost)
  );

  lrb_cost_table u_return_cost (
      .weight_i(weight_q[return_node]),
      .cost_o  (return_cost)
  );

  // The load always equals outstanding times the cost of weight_q. A
  // recompute replaces load and weight together.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      load_q        <= '0;
      weight_q      <= {Nodes{RST_WEIGHT}};
    end else begin
      for (int n = 0; n < int'(Nodes); n++) begin
        if (picked[n] && !returned[n]) begin
          outstanding_q[n] <= outstanding_q[n] + 1'b1;
        end else if (returned[n] && !picked[n]) begin
          outstanding_q[n] <= outstanding_q[n] - 1'b1;
        end

        if (rc_done && (rc_node_q == idx_t'(n))) begin
          load_q[n]   <= rc_load;
          weight_q[n] <= rc_weight_q;
        end else if (weight_idle[n]) begin
          weight_q[n] <= node_cfg_i[n].weight;
        end else if (picked[n] && !returned[n]) begin
          load_q[n] <= load_q[n] + load_t'(pick_cost);
        end else if (returned[n] && !picked[n]) begin
          load_q[n] <= load_q[n] - load_t'(return_cost);
        end
      end
    end
  end

  // ===========================================================================
  // Node health
  // ===========================================================================

  logic [7:0] miss_next;

  assign miss_next = (misses_q[return_node] == 8'hFF) ? 8'hFF : misses_q[return_node] + 1'b1;

  // A node is declared dead by the miss that brings its count to the limit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q  <= '1;
      misses_q <= '0;
    end else begin
      for (int n = 0; n < int'(Nodes); n++) begin
        if (revive_valid_i && (revive_node_i == NODE_W'(n))) begin
          alive_q[n]  <= 1'b1;
          misses_q[n] <= '0;
        end else if (returned[n] && credit_ret_miss_i) begin
          misses_q[n] <= miss_next;
          if (miss_next >= dead_misses_i) begin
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
    end else begin
      credit_avail_o <= |eligible;
    end
  end

  // ===========================================================================
  // Minimum tree
  // ===========================================================================

  pair_t [Leaves-1:0] leaf;

  always_comb begin
    leaf = {Leaves{NoPair}};
    for (int n = 0; n < int'(Nodes); n++) begin
      leaf[n].best = '{idle: !eligible[n], load: load_q[n], node: idx_t'(n)};
    end
  end

  // Each stage holds two levels of merges, the last one or two.
  for (genvar s = 0; s < TreeStages; s++) begin : g_stage
    localparam int unsigned InWidth = Leaves >> (2 * s);
    localparam int unsigned StageLevels = (Levels - 2 * s >= 2) ? 2 : 1;
    localparam int unsigned OutWidth = InWidth >> StageLevels;

    pair_t [  InWidth-1:0] stage_in;
    pair_t [InWidth/2-1:0] level;
    pair_t [ OutWidth-1:0] stage_out;

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the node numbers and idle flags of the root are read
    pair_t [ OutWidth-1:0] value_q;
    /* verilator lint_on UNUSEDSIGNAL */

    if (s == 0) begin : g_first
      assign stage_in = leaf;
    end else begin : g_next
      assign stage_in = g_stage[s-1].value_q;
    end

    always_comb begin
      for (int i = 0; i < int'(InWidth / 2); i++) begin
        level[i] = merge(stage_in[2*i], stage_in[2*i+1]);
      end
    end

    if (StageLevels == 2) begin : g_two
      always_comb begin
        for (int i = 0; i < int'(OutWidth); i++) begin
          stage_out[i] = merge(level[2*i], level[2*i+1]);
        end
      end
    end else begin : g_one
      assign stage_out = level;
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

  // After a pick or a move the root is stale until the update has passed
  // every stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (take) begin
      hold_q <= HoldWidth'(TreeStages);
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
  // are checked against their state now.
  assign reassign_ready_o = (hold_q == '0) && !move_valid_i &&
      (!best_valid || eligible[best_node]) && (!second_valid || eligible[second_node]);
  assign reassign_best_valid_o = best_valid;
  assign reassign_best_o = NODE_W'(best_node);
  assign reassign_second_valid_o = second_valid;
  assign reassign_second_o = NODE_W'(second_node);

  // ===========================================================================
  // Load recompute
  // ===========================================================================

  logic   [    Nodes-1:0] stale_weight;
  logic                   first_valid;
  idx_t                   first_node;
  logic                   first_valid_q;
  idx_t                   first_node_q;

  logic                   rc_issue;
  logic                   rc_snap_q;
  logic                   rc_sum_q;
  logic                   rc_done_q;
  cost_t                  rc_cost;
  logic   [ CREDIT_W-1:0] rc_outstanding;
  logic   [CostWidth+3:0] rc_low_q;
  logic   [CostWidth+3:0] rc_high_q;
  load_t                  rc_product_q;
  delta_t                 rc_event;
  delta_t                 rc_delta_q;

  // Busy nodes whose load was computed at another weight than the configured
  // one. Comparing rather than waiting for the write strobe also covers a
  // datapath reset that kept the registers.
  always_comb begin
    first_valid = 1'b0;
    first_node  = '0;
    for (int n = int'(Nodes) - 1; n >= 0; n--) begin
      stale_weight[n] = (weight_q[n] != node_cfg_i[n].weight) && (outstanding_q[n] != '0) &&
          !recomputing[n];
      if (stale_weight[n]) begin
        first_valid = 1'b1;
        first_node  = idx_t'(n);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= 1'b0;
      first_node_q  <= '0;
    end else begin
      first_valid_q <= first_valid;
      first_node_q  <= first_node;
    end
  end

  assign rc_busy  = rc_snap_q || rc_sum_q || rc_done_q;
  assign rc_issue = first_valid_q && !rc_busy;

  lrb_cost_table u_rc_cost (
      .weight_i(rc_weight_q),
      .cost_o  (rc_cost)
  );

  // Issue, snapshot, sum and done. Picks and returns on the node from the
  // snapshot on are collected at the new cost and added to the product.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rc_snap_q <= 1'b0;
      rc_sum_q  <= 1'b0;
      rc_done_q <= 1'b0;
    end else begin
      rc_snap_q <= rc_issue;
      rc_sum_q  <= rc_snap_q;
      rc_done_q <= rc_sum_q;
    end
  end

  assign rc_outstanding = outstanding_q[rc_node_q];

  always_comb begin
    rc_event = '0;
    if (picked[rc_node_q] && !returned[rc_node_q]) begin
      rc_event = delta_t'(rc_cost);
    end else if (returned[rc_node_q] && !picked[rc_node_q]) begin
      rc_event = -delta_t'(rc_cost);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rc_issue) begin
      rc_node_q   <= first_node_q;
      rc_weight_q <= node_cfg_i[first_node_q].weight;
    end
    if (rc_snap_q) begin
      rc_low_q   <= rc_outstanding[3:0] * rc_cost;
      rc_high_q  <= rc_outstanding[CREDIT_W-1:4] * rc_cost;
      rc_delta_q <= rc_event;
    end
    if (rc_sum_q) begin
      rc_product_q <= load_t'(rc_low_q) + (load_t'(rc_high_q) << 4);
      rc_delta_q   <= rc_delta_q + rc_event;
    end
  end

  assign rc_done = rc_done_q;
  assign rc_load = load_t'(delta_t'(rc_product_q) + rc_delta_q + rc_event);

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

  always_comb begin
    load_wrong = 1'b0;
    load_wrong_node = 0;
    for (int n = 0; n < int'(Nodes); n++) begin
      if (32'(load_q[n]) !=
          32'(outstanding_q[n]) * (MaxCost / ((weight_q[n] == '0) ? 1 : 32'(weight_q[n])))) begin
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
      take |=> (!grant_valid_o && !reassign_ready_o) [* TreeStages])
  else $error("lrb_dispatch: grant within the selection latency of a pick or move");

  a_move_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_valid_i |-> !pick && (32'(move_node_i) < Nodes) && credit_ret_valid_i &&
      credit_ret_miss_i && (credit_ret_node_i != move_node_i))
  else
    $error(
        "lrb_dispatch: move to node %0d without the old node's miss, or with a pick", move_node_i
    );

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

  a_load_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !load_wrong)
  else $error("lrb_dispatch: load of node %0d is not outstanding times cost", load_wrong_node);
`endif

endmodule

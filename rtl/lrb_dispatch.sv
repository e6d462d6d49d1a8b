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
  localparam int unsigned Lanes = (2 ** Levels < 16) ? 2 ** Levels : 16;
  localparam int unsigned Groups = (Nodes + Lanes - 1) / Lanes;
  localparam int unsigned ChoiceCycles = ($clog2(Lanes) + 1) / 2 + 3;
  localparam int unsigned RestartCycles = Groups + ChoiceCycles;

  typedef logic [IdxWidth-1:0] idx_t;

  // ===========================================================================
  // Node state
  // ===========================================================================

  logic [   Nodes-1:0][CREDIT_W-1:0] outstanding_q;
  logic [   Nodes-1:0][WEIGHT_W-1:0] weight;
  logic [   Nodes-1:0]               alive_q;
  logic [   Nodes-1:0][         7:0] misses_q;
  logic [   Nodes-1:0]               eligible;
  logic [   Nodes-1:0]               picked;
  logic [   Nodes-1:0]               returned;

  logic                              pick;
  logic                              take;
  logic                              choice_valid;
  logic                              choice_clean;
  logic                              best_valid;
  idx_t                              best_node;
  logic                              second_valid;
  idx_t                              second_node;
  idx_t                              move_node;
  idx_t                              return_node;
  idx_t                              take_node;
  idx_t                              grant_node;
  logic [CREDIT_W-1:0]               take_count;
  logic [CREDIT_W-1:0]               return_count;

  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      eligible[n] = node_cfg_i[n].enable && alive_q[n] && (outstanding_q[n] < node_cfg_i[n].credit);
      weight[n] = node_cfg_i[n].weight;
      node_stat_o[n].alive = alive_q[n];
      node_stat_o[n].misses = misses_q[n];
      node_stat_o[n].outstanding = outstanding_q[n];
    end
  end

  // A record pick and a reassignment never fall in one cycle. The new node of
  // a reassignment is charged in the cycle it is checked as a candidate.
  assign move_node    = idx_t'(move_node_i);
  assign return_node  = idx_t'(credit_ret_node_i);
  assign take         = pick || move_valid_i;
  assign take_node    = move_valid_i ? move_node : grant_node;

  // One incremented and one decremented count are formed for the whole unit,
  // and each node only selects them. A pick and a return on one node cancel.
  assign take_count   = outstanding_q[take_node] + 1'b1;
  assign return_count = outstanding_q[return_node] - 1'b1;

  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      picked[n]   = take && (take_node == idx_t'(n));
      returned[n] = credit_ret_valid_i && (credit_ret_node_i == NODE_W'(n));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int n = 0; n < int'(Nodes); n++) begin
        if (picked[n] && !returned[n]) begin
          outstanding_q[n] <= take_count;
        end else if (returned[n] && !picked[n]) begin
          outstanding_q[n] <= return_count;
        end
      end
    end
  end

  // ===========================================================================
  // Node health
  // ===========================================================================

  logic [Nodes-1:0] revived;
  logic [      7:0] miss_count;
  logic             limit_hit;
  logic             declare_dead;
  logic             live_miss;
  logic             return_revived;

  // The miss count and limit test are formed once, for the returning node.
  // Only the miss that takes a live node over the limit is reported, and a
  // revival in the same cycle wins.
  assign miss_count = (misses_q[return_node] == 8'hFF) ? 8'hFF : misses_q[return_node] + 1'b1;
  assign limit_hit = (miss_count >= dead_misses_i);
  assign return_revived = revive_valid_i && (revive_node_i == credit_ret_node_i);
  assign declare_dead = credit_ret_valid_i && credit_ret_miss_i && alive_q[return_node] &&
      limit_hit && !return_revived;

  // A miss on a node that is dead after it cannot change the candidates,
  // which are checked for health as they are used.
  assign live_miss = credit_ret_valid_i && credit_ret_miss_i &&
      (return_revived || (alive_q[return_node] && !limit_hit));

  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      revived[n] = revive_valid_i && (revive_node_i == NODE_W'(n));
    end
  end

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
          misses_q[n] <= miss_count;
          if (limit_hit) begin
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
      dead_o         <= '0;
    end else begin
      credit_avail_o <= |eligible;
      dead_o.valid   <= declare_dead;
      dead_o.node    <= credit_ret_node_i;
    end
  end

  // ===========================================================================
  // Scan
  // ===========================================================================

  // A pick restarts the scan, so the next record's choice counts it. A move
  // or a miss only marks the candidates stale until a pass has read every
  // node after it, so that retries never hold up the records.
  lrb_dispatch_scan #(
      .CFG(CFG)
  ) u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .eligible_i    (eligible),
      .count_i       (outstanding_q),
      .weight_i      (weight),
      .restart_i     (pick),
      .move_i        (move_valid_i),
      .miss_i        (live_miss),
      .choice_valid_o(choice_valid),
      .choice_clean_o(choice_clean),
      .best_valid_o  (best_valid),
      .best_node_o   (best_node),
      .second_valid_o(second_valid),
      .second_node_o (second_node)
  );

  // ===========================================================================
  // Grant
  // ===========================================================================

  // Both nodes are checked again against their state now, because a move,
  // a death or a configuration change may have taken the best one since it
  // was read. A move takes the cycle, and the record is granted in the next.
  logic best_open;
  logic second_open;

  assign best_open = best_valid && eligible[best_node];
  assign second_open = second_valid && eligible[second_node];
  assign grant_node = best_open ? best_node : second_node;
  assign grant_valid_o = choice_valid && (best_open || second_open) && !move_valid_i;
  assign grant_node_o = NODE_W'(grant_node);
  assign pick = grant_valid_o && grant_ready_i;

  // ===========================================================================
  // Reassignment candidates
  // ===========================================================================

  // The two lowest nodes, so that the entry's own node can be excluded. The
  // choice must have counted the earlier moves and the credits returned with
  // a miss, and both nodes are checked against their state now. A record
  // pick leaves the candidates in place. A move is taken in this same cycle,
  // so the ready does not look at it.
  assign reassign_ready_o = choice_clean && (!best_valid || best_open) &&
      (!second_valid || second_open);
  assign reassign_best_valid_o = best_valid;
  assign reassign_best_o = NODE_W'(best_node);
  assign reassign_second_valid_o = second_valid;
  assign reassign_second_o = NODE_W'(second_node);

  /* verilator lint_off UNUSEDSIGNAL */
  // The pending reassignment is only checked against the moves
  logic unused_inputs;
  assign unused_inputs = reassign_req_i;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_valid_o |-> node_cfg_i[grant_node].enable &&
      (outstanding_q[grant_node] < node_cfg_i[grant_node].credit))
  else $error("lrb_dispatch: grant offered to node %0d, which is not eligible", grant_node);

  a_grant_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> 32'(grant_node) < Nodes)
  else $error("lrb_dispatch: grant node %0d out of range", grant_node);

  a_pick_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick |=> !grant_valid_o [* RestartCycles])
  else $error("lrb_dispatch: grant before a full pass after a pick");

  // The old node's miss follows one cycle after the new node is charged
  a_miss_candidates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (live_miss || move_valid_i) |=> !reassign_ready_o [* RestartCycles - 1])
  else $error("lrb_dispatch: candidates ready before a pass after a move or miss");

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

  a_move_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) move_valid_i |-> reassign_req_i)
  else $error("lrb_dispatch: move without a reassignment request");

  a_second_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_valid |-> best_valid && (second_node != best_node))
  else $error("lrb_dispatch: second candidate %0d without a distinct best", second_node);

  a_dead_ineligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> alive_q[grant_node])
  else $error("lrb_dispatch: grant offered to dead node %0d", grant_node);

  a_return_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      credit_ret_valid_i |-> (32'(credit_ret_node_i) < Nodes) && (outstanding_q[return_node] != '0))
  else $error("lrb_dispatch: credit returned by node %0d, which holds none", credit_ret_node_i);

  a_dead_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dead_o.valid |-> !alive_q[idx_t'(dead_o.node)] && (32'(dead_o.node) < Nodes))
  else $error("lrb_dispatch: node %0d reported dead while alive", dead_o.node);
`endif

endmodule

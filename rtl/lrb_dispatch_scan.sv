// =============================================================================
// lrb_dispatch_scan.sv
// Lowest and second node by a scan of groups
// =============================================================================

module lrb_dispatch_scan
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    localparam int unsigned Nodes = CFG.nodes,
    localparam int unsigned IdxWidth = (Nodes > 1) ? $clog2(Nodes) : 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [   Nodes-1:0]               eligible_i,
    input  logic [   Nodes-1:0][CREDIT_W-1:0] count_i,
    input  logic [   Nodes-1:0][WEIGHT_W-1:0] weight_i,
    input  logic                              restart_i,
    input  logic                              move_i,
    input  logic                              miss_i,
    output logic                              choice_valid_o,
    output logic                              choice_clean_o,
    output logic                              best_valid_o,
    output logic [IdxWidth-1:0]               best_node_o,
    output logic                              second_valid_o,
    output logic [IdxWidth-1:0]               second_node_o
);

  localparam int unsigned MaxLanes = 16;
  localparam int unsigned Levels = (Nodes > 1) ? $clog2(Nodes) : 1;
  localparam int unsigned Lanes = (2 ** Levels < MaxLanes) ? 2 ** Levels : MaxLanes;
  localparam int unsigned LaneLevels = $clog2(Lanes);
  localparam int unsigned Groups = (Nodes + Lanes - 1) / Lanes;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned IndexGroups = (Groups > 1) ? 2 ** GroupWidth : 1;
  localparam int unsigned TreeStages = (LaneLevels + 1) / 2;
  localparam int unsigned CostWidth = 13;
  localparam int unsigned MaxCost = 4096;
  localparam int unsigned LoadWidth = $clog2((2 ** CREDIT_W - 1) * MaxCost + 1);

  typedef logic [IdxWidth-1:0] idx_t;
  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [LoadWidth-1:0] load_t;
  typedef logic [CostWidth-1:0] cost_t;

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

  // Position of a group in its pass
  typedef struct packed {
    logic   valid;
    logic   clean;
    logic   first;
    logic   last;
    group_t group;
  } slot_t;

  localparam int unsigned CandWidth = $bits(cand_t);
  localparam cand_t NoCandidate = '{idle: 1'b1, load: '0, node: '0};
  localparam pair_t NoPair = '{best: NoCandidate, second: NoCandidate};
  localparam slot_t NoSlot = '{valid: 1'b0, clean: 1'b0, first: 1'b0, last: 1'b0, group: '0};

  /* verilator lint_off UNUSEDSIGNAL */
  // Node numbers are carried along, never compared
  function automatic logic below(cand_t value, cand_t limit);
    return {value.idle, value.load} < {limit.idle, limit.load};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The low side holds the lower node numbers and wins ties. The three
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
  // Read
  // ===========================================================================

  // Slots past the last node read as ineligible. The groups are padded to
  // every value of the group index, so that no read passes the array.
  logic [IndexGroups-1:0][Lanes-1:0]               pad_eligible;
  logic [IndexGroups-1:0][Lanes-1:0][CREDIT_W-1:0] pad_count;
  logic [IndexGroups-1:0][Lanes-1:0][WEIGHT_W-1:0] pad_weight;

  always_comb begin
    pad_eligible = '0;
    pad_count    = '0;
    pad_weight   = '0;
    for (int n = 0; n < int'(Nodes); n++) begin
      pad_eligible[n/Lanes][n%Lanes] = eligible_i[n];
      pad_count[n/Lanes][n%Lanes]    = count_i[n];
      pad_weight[n/Lanes][n%Lanes]   = weight_i[n];
    end
  end

  // A move or a miss makes every pass read so far stale for the candidates,
  // but leaves the records their choice.
  logic stale;

  assign stale = move_i || miss_i;

  // A restart leaves one cycle without a read, which keeps the pick spacing
  // of the specification.
  group_t                           group_q;
  logic                             gap_q;
  logic                             clean_q;
  slot_t                            read_slot;
  logic   [Lanes-1:0]               read_eligible;
  logic   [Lanes-1:0][CREDIT_W-1:0] read_count;
  logic   [Lanes-1:0][WEIGHT_W-1:0] read_weight;

  assign read_slot = '{
          valid: !gap_q,
          clean: ((group_q == '0) || clean_q) && !stale,
          first: (group_q == '0),
          last: (32'(group_q) == Groups - 1),
          group: group_q
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q <= '0;
      gap_q   <= 1'b1;
      clean_q <= 1'b0;
    end else if (restart_i) begin
      group_q <= '0;
      gap_q   <= 1'b1;
      clean_q <= 1'b0;
    end else begin
      gap_q <= 1'b0;
      if (!gap_q) begin
        clean_q <= read_slot.clean;
      end
      if (!gap_q) begin
        group_q <= read_slot.last ? '0 : group_q + 1'b1;
      end
    end
  end

  // One group is read without an index
  if (Groups == 1) begin : g_one_group
    assign read_eligible = pad_eligible[0];
    assign read_count    = pad_count[0];
    assign read_weight   = pad_weight[0];
  end else begin : g_groups
    assign read_eligible = pad_eligible[group_q];
    assign read_count    = pad_count[group_q];
    assign read_weight   = pad_weight[group_q];
  end

  slot_t                           held_slot_q;
  logic  [Lanes-1:0]               held_eligible_q;
  logic  [Lanes-1:0][CREDIT_W-1:0] held_count_q;
  logic  [Lanes-1:0][WEIGHT_W-1:0] held_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_slot_q <= NoSlot;
    end else begin
      held_slot_q       <= read_slot;
      held_slot_q.valid <= read_slot.valid && !restart_i;
      held_slot_q.clean <= read_slot.clean;
    end
  end

  always_ff @(posedge clk_i) begin
    held_eligible_q <= read_eligible;
    held_count_q    <= read_count;
    held_weight_q   <= read_weight;
  end

  // ===========================================================================
  // Load
  // ===========================================================================

  slot_t             load_slot_q;
  pair_t [Lanes-1:0] leaf_q;
  cost_t [Lanes-1:0] lane_cost;

  for (genvar k = 0; k < Lanes; k++) begin : g_cost
    lrb_cost_table u_cost (
        .weight_i(held_weight_q[k]),
        .cost_o  (lane_cost[k])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_slot_q <= NoSlot;
    end else begin
      load_slot_q       <= held_slot_q;
      load_slot_q.valid <= held_slot_q.valid && !restart_i;
      load_slot_q.clean <= held_slot_q.clean && !stale;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < int'(Lanes); k++) begin
      leaf_q[k].best <= '{
          idle: !held_eligible_q[k],
          load: load_t'(held_count_q[k]) * load_t'(lane_cost[k]),
          node: idx_t'(k)
      };
      leaf_q[k].second <= NoCandidate;
    end
  end

  // ===========================================================================
  // Tree over the group
  // ===========================================================================

  // Each stage holds two levels of merges, the last one or two.
  for (genvar s = 0; s < TreeStages; s++) begin : g_stage
    localparam int unsigned InWidth = Lanes >> (2 * s);
    localparam int unsigned StageLevels = (LaneLevels - 2 * s >= 2) ? 2 : 1;
    localparam int unsigned OutWidth = InWidth >> StageLevels;

    pair_t [ InWidth-1:0] stage_in;
    pair_t [OutWidth-1:0] stage_out;
    pair_t [OutWidth-1:0] value_q;
    slot_t                slot_in;
    slot_t                slot_q;

    if (s == 0) begin : g_first
      assign stage_in = leaf_q;
      assign slot_in  = load_slot_q;
    end else begin : g_next
      assign stage_in = g_stage[s-1].value_q;
      assign slot_in  = g_stage[s-1].slot_q;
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
        slot_q <= NoSlot;
      end else begin
        slot_q       <= slot_in;
        slot_q.valid <= slot_in.valid && !restart_i;
        slot_q.clean <= slot_in.clean && !stale;
      end
    end

    always_ff @(posedge clk_i) begin
      value_q <= stage_out;
    end
  end

  // ===========================================================================
  // Pass
  // ===========================================================================

  slot_t group_slot;
  pair_t group_pair;
  pair_t pass_pair;
  pair_t pass_q;
  pair_t choice_q;
  logic  choice_valid_q;
  logic  choice_clean_q;

  // The tree carries slot numbers only, and the group is added here
  always_comb begin
    group_slot = g_stage[TreeStages-1].slot_q;
    group_pair = g_stage[TreeStages-1].value_q[0];
    group_pair.best.node = group_pair.best.node | idx_t'(32'(group_slot.group) * Lanes);
    group_pair.second.node = group_pair.second.node | idx_t'(32'(group_slot.group) * Lanes);
  end

  // Earlier groups hold the lower node numbers, so the pass so far is the
  // low side of the merge.
  assign pass_pair = merge(group_slot.first ? NoPair : pass_q, group_pair);

  always_ff @(posedge clk_i) begin
    if (group_slot.valid && !group_slot.last) begin
      pass_q <= pass_pair;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choice_valid_q <= 1'b0;
      choice_clean_q <= 1'b0;
      choice_q       <= NoPair;
    end else if (restart_i) begin
      choice_valid_q <= 1'b0;
      choice_clean_q <= choice_clean_q && !stale;
    end else if (group_slot.valid && group_slot.last) begin
      choice_valid_q <= 1'b1;
      choice_clean_q <= group_slot.clean && !stale;
      choice_q       <= pass_pair;
    end else if (stale) begin
      choice_clean_q <= 1'b0;
    end
  end

  assign choice_valid_o = choice_valid_q;
  assign choice_clean_o = choice_clean_q;
  assign best_valid_o   = !choice_q.best.idle;
  assign best_node_o    = choice_q.best.node;
  assign second_valid_o = !choice_q.second.idle;
  assign second_node_o  = choice_q.second.node;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_group_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(group_q) < Groups)
  else $error("lrb_dispatch_scan: group %0d out of range", group_q);

  a_pass_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_slot.valid && !group_slot.first |-> $past(
      group_slot.valid
  ) && (32'(group_slot.group) == 32'($past(
      group_slot.group
  )) + 1))
  else $error("lrb_dispatch_scan: group %0d does not follow its pass", group_slot.group);

  a_choice_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choice_valid_q && !choice_q.second.idle |-> !choice_q.best.idle &&
      (choice_q.second.node != choice_q.best.node) &&
      ((choice_q.best.load < choice_q.second.load) ||
       ((choice_q.best.load == choice_q.second.load) &&
        (choice_q.best.node < choice_q.second.node))))
  else
    $error(
        "lrb_dispatch_scan: second node %0d ahead of best node %0d",
        choice_q.second.node,
        choice_q.best.node
    );

  a_choice_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      choice_valid_q |-> (choice_q.best.idle || (32'(choice_q.best.node) < Nodes)) &&
      (choice_q.second.idle || (32'(choice_q.second.node) < Nodes)))
  else $error("lrb_dispatch_scan: choice names a node out of range");
`endif

endmodule

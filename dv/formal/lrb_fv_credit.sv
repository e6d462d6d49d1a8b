// =============================================================================
// lrb_fv_credit.sv
// Credit limits of the dispatcher
// =============================================================================

module lrb_fv_credit
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FORMAL,
    localparam int unsigned StimWidth = 256
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [StimWidth-1:0] stim_i,
    output logic                 check_o
);

  localparam int unsigned Nodes = CFG.nodes;
  localparam int unsigned IdxW = (Nodes > 1) ? $clog2(Nodes) : 1;

  typedef logic [NODE_W-1:0] node_t;

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // Credit limits are kept to 0..7 so that random runs reach them often.
  node_cfg_t [Nodes-1:0] node_cfg;

  always_comb begin
    for (int n = 0; n < int'(Nodes); n++) begin
      node_cfg[n].enable = stim_i[8*n] | stim_i[8*n+1];
      node_cfg[n].weight = WEIGHT_W'(stim_i[8*n+2+:3]);
      node_cfg[n].credit = CREDIT_W'(stim_i[8*n+5+:3]);
    end
  end

  logic grant_ready;
  logic revive_valid;
  node_t revive_node;
  logic [7:0] dead_misses;
  logic reassign_req;
  logic ret_try;
  node_t ret_try_node;
  logic ret_try_miss;
  logic move_try;
  logic move_second;
  node_t move_old_try;

  assign grant_ready  = stim_i[16] | stim_i[17];
  assign revive_valid = (stim_i[20:18] == 3'b111);
  assign revive_node  = node_t'(stim_i[21]);
  assign dead_misses  = 8'(stim_i[23:22]);
  assign reassign_req = (stim_i[26:24] == 3'b000);
  assign ret_try      = stim_i[27];
  assign ret_try_node = node_t'(stim_i[28]);
  assign ret_try_miss = stim_i[29];
  assign move_try     = stim_i[30];
  assign move_second  = stim_i[31];
  assign move_old_try = node_t'(stim_i[32]);

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                   grant_valid;
  node_t                  grant_node;
  logic                   credit_ret_valid;
  node_t                  credit_ret_node;
  logic                   credit_ret_miss;
  logic                   reassign_ready;
  logic                   best_valid;
  node_t                  best_node;
  logic                   second_valid;
  node_t                  second_node;
  logic                   move_valid;
  node_t                  move_node;
  logic                   credit_avail;
  node_stat_t [Nodes-1:0] node_stat;
  node_dead_t             dead;

  lrb_dispatch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .node_cfg_i             (node_cfg),
      .revive_valid_i         (revive_valid),
      .revive_node_i          (revive_node),
      .dead_misses_i          (dead_misses),
      .grant_valid_o          (grant_valid),
      .grant_ready_i          (grant_ready),
      .grant_node_o           (grant_node),
      .credit_ret_valid_i     (credit_ret_valid),
      .credit_ret_node_i      (credit_ret_node),
      .credit_ret_miss_i      (credit_ret_miss),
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

  // ===========================================================================
  // Outstanding count from the port traffic
  // ===========================================================================

  logic  [Nodes-1:0][CREDIT_W-1:0] held_q;
  logic                            grant;
  logic                            move_pending_q;
  node_t                           move_old_q;

  assign grant = grant_valid && grant_ready;

  // Returns come only from nodes holding a credit. A move goes to a
  // candidate of a fresh view, away from a node that holds a credit, and
  // that node returns its credit with a miss in the next cycle.
  node_t move_choice;
  logic  move_choice_valid;
  logic  move_old_held;

  assign move_choice = move_second ? second_node : best_node;
  assign move_choice_valid = move_second ? second_valid : best_valid;
  assign move_old_held = (held_q[move_old_try[IdxW-1:0]] != '0);

  assign move_valid = move_try && reassign_req && reassign_ready && move_choice_valid &&
      !move_pending_q && move_old_held && (move_choice != move_old_try);
  assign move_node = move_choice;

  // No other return falls in a move cycle, so the old node still holds its
  // credit for the return that follows.
  assign credit_ret_valid = move_pending_q ||
      (ret_try && !move_valid && (held_q[ret_try_node[IdxW-1:0]] != '0));
  assign credit_ret_node = move_pending_q ? move_old_q : ret_try_node;
  assign credit_ret_miss = move_pending_q || ret_try_miss;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      move_pending_q <= 1'b0;
      move_old_q     <= '0;
    end else begin
      move_pending_q <= move_valid;
      move_old_q     <= move_old_try;
      for (int n = 0; n < int'(Nodes); n++) begin
        held_q[n] <= held_q[n] + CREDIT_W'(grant && (grant_node == node_t'(n))) +
            CREDIT_W'(move_valid && (move_node == node_t'(n))) -
            CREDIT_W'(credit_ret_valid && (credit_ret_node == node_t'(n)));
      end
    end
  end

  assign check_o = rst_ni && grant;

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic grant_in_range;
  logic grant_within_credit;
  logic grant_to_live;
  logic count_agrees;

  assign grant_in_range = (32'(grant_node) < Nodes);
  assign grant_within_credit = node_cfg[grant_node[IdxW-1:0]].enable &&
      (held_q[grant_node[IdxW-1:0]] < node_cfg[grant_node[IdxW-1:0]].credit);
  assign grant_to_live = node_stat[grant_node[IdxW-1:0]].alive;

  always_comb begin
    count_agrees = 1'b1;
    for (int n = 0; n < int'(Nodes); n++) begin
      if (node_stat[n].outstanding != held_q[n]) begin
        count_agrees = 1'b0;
      end
    end
  end

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  f_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  f_grant_in_range :
  assert property (@(posedge clk_i) init_q || !rst_ni || !grant || grant_in_range);
  f_grant_within_credit :
  assert property (@(posedge clk_i) init_q || !rst_ni || !grant || grant_within_credit);
  f_grant_to_live :
  assert property (@(posedge clk_i) init_q || !rst_ni || !grant || grant_to_live);
  f_count_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni || count_agrees);
`else
  a_grant_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> grant_in_range)
  else $error("lrb_fv_credit: grant to node %0d out of range", grant_node);

  a_grant_within_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> grant_within_credit)
  else $error("lrb_fv_credit: grant to node %0d at its limit or disabled", grant_node);

  a_grant_to_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant |-> grant_to_live)
  else $error("lrb_fv_credit: grant to dead node %0d", grant_node);

  a_count_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_agrees)
  else $error("lrb_fv_credit: outstanding counts differ from the port traffic");
`endif

endmodule

// =============================================================================
// lrb_dispatch_tb.sv
// Reference model and tests for lrb_dispatch
// =============================================================================

module lrb_dispatch_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
);

  localparam int unsigned Nodes = CFG.nodes;
  localparam int unsigned WatchdogCycles = 100000;

  // Scan of interface specification section 7.2: L nodes a group, G groups
  // a pass, the choice R cycles after the last read, and a pick at most
  // every G + R + 1 cycles
  localparam int Levels = (Nodes > 1) ? $clog2(Nodes) : 1;
  localparam int Lanes = ((1 << Levels) < 16) ? (1 << Levels) : 16;
  localparam int Groups = (Nodes + Lanes - 1) / Lanes;
  localparam int ChoiceCycles = ($clog2(Lanes) + 1) / 2 + 3;
  localparam int Spacing = Groups + ChoiceCycles + 1;
  localparam int History = 64;

  // ===========================================================================
  // Clock, reset and unit
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = !clk;
  always @(negedge clk) cycle++;

  node_cfg_t  [Nodes-1:0] node_cfg;
  logic                   grant_valid;
  logic                   grant_ready = 1'b0;
  logic       [      7:0] grant_node;
  logic                   ret_valid = 1'b0;
  logic       [      7:0] ret_node = '0;
  logic                   ret_miss = 1'b0;
  logic                   revive_valid = 1'b0;
  logic       [      7:0] revive_node = '0;
  logic       [      7:0] dead_misses = 8'd4;
  logic                   reassign_req = 1'b0;
  logic                   reassign_ready;
  logic                   best_valid;
  logic       [      7:0] best_node;
  logic                   second_valid;
  logic       [      7:0] second_node;
  logic                   move_valid;
  logic       [      7:0] move_node;
  logic                   agent_wait = 1'b0;
  int                     agent_target;
  logic                   credit_avail;
  node_stat_t [Nodes-1:0] node_stat;

  lrb_dispatch #(
      .CFG(CFG)
  ) u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .node_cfg_i             (node_cfg),
      .revive_valid_i         (revive_valid),
      .revive_node_i          (revive_node),
      .dead_misses_i          (dead_misses),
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
      .node_stat_o            (node_stat)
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
      $error("lrb_dispatch_tb %s cycle %0d: %s", test, cycle, what);
    end
  endtask

  always @(posedge clk) begin
    if (cycle > int'(WatchdogCycles)) begin
      $fatal(1, "lrb_dispatch_tb %s: watchdog expired at cycle %0d", test, cycle);
    end
  end

  function automatic int cost(input int weight);
    return 4096 / ((weight == 0) ? 1 : weight);
  endfunction

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // State seen in each cycle, kept for the last History cycles
  int outstanding            [  Nodes];
  bit alive                  [  Nodes];
  int misses                 [  Nodes];
  int deaths = 0;
  int revivals = 0;
  int moves = 0;
  int forced_moves = 0;
  int candidate_checks = 0;
  bit view_enable            [History] [Nodes];
  int view_credit            [History] [Nodes];
  int view_weight            [History] [Nodes];
  int view_outstanding       [History] [Nodes];

  int last_take = -1000;
  int last_stale = -1000;
  int last_pick = -1000;
  int picks = 0;
  int choice_cycles = 0;
  int second_grants = 0;
  int empty_fresh = 0;
  bit held_valid = 1'b0;
  int held_best;
  int held_second;
  int held_start;
  int picks_of               [  Nodes];

  bit in_reset_before = 1'b1;
  int ready_pct = 50;
  int return_pct = 40;
  int config_pct = 0;
  bit stimulus = 1'b0;

  function automatic void model_reset();
    for (int n = 0; n < int'(Nodes); n++) begin
      outstanding[n] = 0;
      alive[n]       = 1'b1;
      misses[n]      = 0;
    end
    last_pick  = -1000;
    last_stale = -1000;
    last_take  = cycle;
    held_valid = 1'b0;
  endfunction

  function automatic bit eligible_in(input int slot, input int n);
    return view_enable[slot][n] && (view_outstanding[slot][n] < view_credit[slot][n]);
  endfunction

  function automatic bit eligible_now(input int n);
    return node_cfg[n].enable && alive[n] && (outstanding[n] < int'(node_cfg[n].credit));
  endfunction

  function automatic int load_in(input int slot, input int n);
    return view_outstanding[slot][n] * cost(view_weight[slot][n]);
  endfunction

  // Choice offered in cycle now: the pass whose last group was read R cycles
  // or more before, each group with the state of its own read cycle. The
  // first pass after a pick reads group 0 two cycles after it, and
  // pass_start is the cycle in which the pass read group 0.
  function automatic bit choice_in(input int now, output int best, output int second,
                                   output int pass_start);
    int first_offer;
    int best_load;
    int second_load;
    best = -1;
    second = -1;
    pass_start = 0;
    first_offer = last_take + 1 + Groups + ChoiceCycles;
    if (now < first_offer) begin
      return 1'b0;
    end
    pass_start = last_take + 2 + ((now - first_offer) / Groups) * Groups;
    for (int n = 0; n < int'(Nodes); n++) begin
      int slot;
      int load;
      slot = (pass_start + n / Lanes) % History;
      if (!eligible_in(slot, n)) begin
        continue;
      end
      load = load_in(slot, n);
      if ((best < 0) || (load < best_load)) begin
        second      = best;
        second_load = best_load;
        best        = n;
        best_load   = load;
      end else if ((second < 0) || (load < second_load)) begin
        second      = n;
        second_load = load;
      end
    end
    return 1'b1;
  endfunction

  function automatic void record_view(input int now);
    int slot;
    slot = now % History;
    for (int n = 0; n < int'(Nodes); n++) begin
      view_enable[slot][n]      = node_cfg[n].enable && alive[n];
      view_credit[slot][n]      = int'(node_cfg[n].credit);
      view_weight[slot][n]      = int'(node_cfg[n].weight);
      view_outstanding[slot][n] = outstanding[n];
    end
  endfunction

  // Model, checks and random stimulus, in that order at every edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      record_view(cycle);
      in_reset_before = 1'b1;
      ret_valid <= 1'b0;
      ret_miss <= 1'b0;
      revive_valid <= 1'b0;
      reassign_req <= 1'b0;
      agent_wait <= 1'b0;
      agent_state = 0;
    end else begin
      int slot;
      bit offered;
      int best;
      int second;
      int pass_start;
      bit expect_grant;
      int grant_to;
      bit expect_ready;
      bit any_now;
      bit any_before;

      record_view(cycle);
      slot = cycle % History;

      // Every cycle is judged against the choice of the specification. A
      // pick withdraws the choice from records, and the candidates keep it
      // until the next pass completes.
      offered = choice_in(cycle, best, second, pass_start);
      if (offered) begin
        held_valid  = 1'b1;
        held_best   = best;
        held_second = second;
        held_start  = pass_start;
      end else begin
        best       = held_best;
        second     = held_second;
        pass_start = held_start;
      end
      // The second node is granted when the best has lost its eligibility
      grant_to = ((best >= 0) && eligible_now(best)) ?
          best : (((second >= 0) && eligible_now(second)) ? second : -1);
      expect_grant = offered && (grant_to >= 0) && !move_valid;

      // Candidates also wait for a pass that read every node after the last
      // move and the last credit returned with a miss
      expect_ready = held_valid && (last_stale < pass_start) &&
          ((best < 0) || eligible_now(best)) && ((second < 0) || eligible_now(second));
      check(grant_valid == expect_grant, $sformatf(
            "grant_valid %0b, expected %0b (choice %0b, best %0d, second %0d)",
            grant_valid,
            expect_grant,
            offered,
            best,
            second
            ));
      if (grant_valid && expect_grant) begin
        check(int'(grant_node) == grant_to, $sformatf(
              "grant of node %0d, expected %0d (best %0d)", grant_node, grant_to, best));
        if (grant_to != best) begin
          second_grants++;
        end
      end
      check(reassign_ready == expect_ready, $sformatf(
            "reassign_ready %0b, expected %0b (best %0d, second %0d)",
            reassign_ready,
            expect_ready,
            best,
            second
            ));
      if (offered) begin
        choice_cycles++;
      end
      if (held_valid && (best < 0) && expect_ready) begin
        empty_fresh++;
      end
      if (held_valid) begin
        check(best_valid == (best >= 0), $sformatf(
              "best candidate valid %0b, expected node %0d", best_valid, best));
        if ((best >= 0) && best_valid) begin
          check(int'(best_node) == best, $sformatf(
                "best candidate %0d, expected %0d", best_node, best));
        end
        check(second_valid == (second >= 0), $sformatf(
              "second candidate valid %0b, expected node %0d", second_valid, second));
        if ((second >= 0) && second_valid) begin
          check(int'(second_node) == second, $sformatf(
                "second candidate %0d, expected %0d", second_node, second));
          candidate_checks++;
        end
      end

      // Safety whatever the model says
      if (grant_valid) begin
        check(32'(grant_node) < Nodes, $sformatf("grant of node %0d", grant_node));
        if (32'(grant_node) < Nodes) begin
          check(eligible_now(int'(grant_node)), $sformatf(
                "grant of node %0d, enable %0b, alive %0b, outstanding %0d, credit %0d",
                grant_node,
                node_cfg[grant_node].enable,
                alive[grant_node],
                outstanding[grant_node],
                node_cfg[grant_node].credit
                ));
        end
        check(cycle - last_take >= Spacing, $sformatf(
              "grant %0d cycles after a pick", cycle - last_take));
      end
      check(!grant_valid || !move_valid, "grant offered in the cycle of a move");
      if (reassign_ready) begin
        check(!best_valid || eligible_now(int'(best_node)), "ineligible best candidate");
        check(!second_valid || (eligible_now(int'(second_node)) && (second_node != best_node)),
              "ineligible or repeated second candidate");
      end

      // Pick
      if (grant_valid && grant_ready && (32'(grant_node) < Nodes)) begin
        outstanding[grant_node]++;
        picks_of[grant_node]++;
        picks++;
        last_pick = cycle;
        last_take = cycle;
      end

      // Reassignment move, then the credit return with the health update
      if (move_valid) begin
        check(eligible_now(int'(move_node)) && (int'(move_node) != agent_old), $sformatf(
              "move to node %0d, not eligible in the cycle it is charged", move_node));
        outstanding[move_node]++;
        moves++;
        last_stale = cycle;
      end
      if (ret_valid) begin
        outstanding[ret_node]--;
      end

      // Status and availability
      any_now = 1'b0;
      any_before = 1'b0;
      for (int n = 0; n < int'(Nodes); n++) begin
        int previous;
        previous = (cycle - 1) % History;
        any_now |= eligible_in(slot, n);
        any_before |= eligible_in(previous, n);
        check(int'(node_stat[n].outstanding) == view_outstanding[slot][n], $sformatf(
              "node %0d outstanding %0d, expected %0d",
              n,
              node_stat[n].outstanding,
              view_outstanding[slot][n]
              ));
        check((node_stat[n].alive == alive[n]) && (int'(node_stat[n].misses) == misses[n]),
              $sformatf(
              "node %0d health %0b %0d, expected %0b %0d",
              n,
              node_stat[n].alive,
              node_stat[n].misses,
              alive[n],
              misses[n]
              ));
      end
      check((credit_avail == any_now) || (credit_avail == any_before) || in_reset_before, $sformatf(
            "credit_avail %0b, eligible now %0b, previous %0b", credit_avail, any_now, any_before));

      in_reset_before = 1'b0;

      // Health after this edge. Revival wins over a miss in the same cycle.
      for (int n = 0; n < int'(Nodes); n++) begin
        if (revive_valid && (int'(revive_node) == n)) begin
          alive[n]  = 1'b1;
          misses[n] = 0;
          revivals++;
        end else if (ret_valid && (int'(ret_node) == n) && ret_miss) begin
          misses[n] = (misses[n] == 255) ? 255 : misses[n] + 1;
          if (alive[n] && (misses[n] >= int'(dead_misses))) begin
            alive[n] = 1'b0;
            deaths++;
          end
        end else if (ret_valid && (int'(ret_node) == n)) begin
          misses[n] = 0;
        end
      end

      // A miss matters to the candidates only on a node still alive after it
      if (ret_valid && ret_miss && alive[ret_node]) begin
        last_stale = cycle;
      end

      // Inputs for the next cycle
      drive_inputs();
    end
  end

  // ===========================================================================
  // Inputs
  // ===========================================================================

  typedef struct {
    int n;
    bit enable;
    int credit;
    int weight;
  } node_req_t;

  // Tests act between edges and leave requests here, so every input changes
  // at an edge, from this one process.
  node_req_t node_reqs        [$];
  int        return_reqs      [$];
  int        miss_reqs        [$];
  int        revive_reqs      [$];
  int        ready_mode = 0;
  int        miss_pct = 0;
  int        revive_pct = 0;
  int        reassign_pct = 0;
  int        agent_state = 0;
  int        agent_old = 0;

  always_comb begin
    agent_target = -1;
    if (best_valid && (int'(best_node) != agent_old)) begin
      agent_target = int'(best_node);
    end else if (second_valid && (int'(second_node) != agent_old)) begin
      agent_target = int'(second_node);
    end
  end

  assign move_valid = agent_wait && reassign_ready && (agent_target >= 0);
  assign move_node  = 8'(agent_target);

  function automatic void apply_node(input node_req_t req);
    node_cfg[req.n].enable <= req.enable;
    node_cfg[req.n].credit <= 8'(req.credit);
    node_cfg[req.n].weight <= 4'(req.weight);
  endfunction

  function automatic node_req_t random_change();
    node_req_t req;
    req.n      = $urandom_range(Nodes - 1);
    req.enable = node_cfg[req.n].enable;
    req.credit = int'(node_cfg[req.n].credit);
    req.weight = int'(node_cfg[req.n].weight);
    case ($urandom_range(
        2
    ))
      0: req.enable = !req.enable;
      1: req.credit = $urandom_range(8);
      default: req.weight = $urandom_range(15);
    endcase
    return req;
  endfunction

  task automatic drive_inputs();
    while (node_reqs.size() > 0) begin
      apply_node(node_reqs.pop_front());
    end
    if (stimulus && ($urandom_range(999) < config_pct)) begin
      apply_node(random_change());
    end

    case (ready_mode)
      0: grant_ready <= 1'b0;
      1: grant_ready <= 1'b1;
      default: grant_ready <= ($urandom_range(99) < ready_pct);
    endcase

    ret_valid    <= 1'b0;
    ret_miss     <= 1'b0;
    revive_valid <= 1'b0;

    if (revive_reqs.size() > 0) begin
      revive_valid <= 1'b1;
      revive_node  <= 8'(revive_reqs.pop_front());
    end else if (stimulus && ($urandom_range(999) < revive_pct)) begin
      revive_valid <= 1'b1;
      revive_node  <= 8'($urandom_range(Nodes - 1));
    end

    // The decision table's side of a reassignment: request, then move the
    // credit to the lowest other node in the cycle the view is ready, and
    // return the old node's credit with a miss one cycle later
    if ((agent_state == 1) && reassign_ready) begin
      reassign_req <= 1'b0;
      agent_wait   <= 1'b0;
      ret_valid    <= 1'b1;
      ret_node     <= 8'(agent_old);
      ret_miss     <= 1'b1;
      if (!move_valid) begin
        forced_moves++;
      end
      agent_state = 2;
      return;
    end
    if (agent_state == 2) begin
      agent_state = 0;
    end
    if (agent_state == 1) begin
      return;
    end
    if (stimulus && (agent_state == 0) && ($urandom_range(99) < reassign_pct)) begin
      int start;
      start = $urandom_range(Nodes - 1);
      for (int i = 0; i < int'(Nodes); i++) begin
        int n;
        n = (start + i) % Nodes;
        if (outstanding[n] > 0) begin
          agent_old   = n;
          agent_state = 1;
          reassign_req <= 1'b1;
          agent_wait   <= 1'b1;
          return;
        end
      end
    end

    if (miss_reqs.size() > 0) begin
      int n;
      n = miss_reqs.pop_front();
      if (outstanding[n] > 0) begin
        ret_valid <= 1'b1;
        ret_node  <= 8'(n);
        ret_miss  <= 1'b1;
      end
    end else if (return_reqs.size() > 0) begin
      int n;
      n = return_reqs.pop_front();
      if (outstanding[n] > 0) begin
        ret_valid <= 1'b1;
        ret_node  <= 8'(n);
      end
    end else if (stimulus && ($urandom_range(99) < return_pct)) begin
      int start;
      start = $urandom_range(Nodes - 1);
      for (int i = 0; i < int'(Nodes); i++) begin
        int n;
        n = (start + i) % Nodes;
        if (outstanding[n] > 0) begin
          ret_valid <= 1'b1;
          ret_node  <= 8'(n);
          ret_miss  <= ($urandom_range(99) < miss_pct);
          break;
        end
      end
    end
  endtask

  task automatic set_node(input int n, input bit enable, input int credit, input int weight);
    node_reqs.push_back('{n, enable, credit, weight});
  endtask

  task automatic random_nodes(input int enable_pct, input int max_credit);
    for (int n = 0; n < int'(Nodes); n++) begin
      set_node(n, $urandom_range(99) < enable_pct, $urandom_range(max_credit), $urandom_range(15));
    end
  endtask

  task automatic wait_cycles(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Return every credit of one node, once no pick can be in flight
  task automatic drain_node(input int n);
    wait_cycles(2);
    for (int i = 0; i < outstanding[n]; i++) begin
      return_reqs.push_back(n);
    end
    wait_cycles(outstanding[n] + 2);
    check(outstanding[n] == 0, "node not drained");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_random(input int cycles);
    random_nodes(70, 8);
    stimulus   = 1'b1;
    config_pct = 20;
    ready_mode = 2;
    wait_cycles(cycles / 2);

    // Reset under traffic, configuration kept
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(cycles / 2);
    stimulus   = 1'b0;
    ready_mode = 0;
    wait_cycles(4);
    check(picks > cycles / (8 * Spacing), $sformatf("only %0d picks", picks));
    check(choice_cycles > cycles / (4 * Spacing), $sformatf(
          "only %0d cycles with a choice", choice_cycles));
  endtask

  // Grant node once a full pass has read the state, with no record ready
  task automatic expect_grant(input int n, input string what);
    wait_cycles(2 * Groups + ChoiceCycles + 1);
    check(grant_valid && (int'(grant_node) == n), $sformatf(
          "%s: grant %0b of node %0d, expected node %0d", what, grant_valid, grant_node, n));
  endtask

  // A node with three outstanding at weight 4 against one with one at
  // weight 1, then the weight of the first changes under them
  task automatic test_weight_change();
    int k;
    int j;
    k = 5 % Nodes;
    j = (k + 1) % Nodes;
    for (int n = 0; n < int'(Nodes); n++) begin
      set_node(n, 1'b0, 3, 1);
    end
    set_node(k, 1'b1, 3, 4);
    wait_cycles(2);
    ready_mode = 1;
    while (outstanding[k] < 3) begin
      wait_cycles(1);
    end
    ready_mode = 0;
    set_node(k, 1'b0, 3, 4);
    set_node(j, 1'b1, 1, 1);
    wait_cycles(2);
    ready_mode = 1;
    while (outstanding[j] < 1) begin
      wait_cycles(1);
    end
    ready_mode = 0;
    set_node(k, 1'b1, 8, 4);
    set_node(j, 1'b1, 8, 1);
    expect_grant(k, "3 x 1024 against 1 x 4096");
    set_node(k, 1'b1, 8, 1);
    expect_grant(j, "3 x 4096 against 1 x 4096");
    set_node(k, 1'b1, 8, 8);
    expect_grant(k, "3 x 512 against 1 x 4096");
    set_node(k, 1'b1, 8, 0);
    expect_grant(j, "3 x 4096 at weight 0 against 1 x 4096");
    set_node(k, 1'b1, 8, 3);
    set_node(j, 1'b1, 8, 15);
    expect_grant(j, "3 x 1365 against 1 x 273");

    // Both keep being picked correctly while they fill
    ready_mode = 1;
    wait_cycles(20 * Spacing);
    ready_mode = 0;
    wait_cycles(Spacing);
    check(picks_of[k] > 3, "node k not picked after its weight change");
    check((outstanding[k] == 8) && (outstanding[j] == 8), "nodes not filled to their limits");
    drain_node(k);
    drain_node(j);

    // Deep credit, so the whole outstanding count goes through the multiplier
    for (int n = 0; n < int'(Nodes); n++) begin
      set_node(n, (n == k) || (n == j), 255, 3);
    end
    wait_cycles(2);
    ready_mode = 1;
    return_pct = 1;
    stimulus   = 1'b1;
    for (int round = 0; round < 12; round++) begin
      while (outstanding[k] + outstanding[j] < 40 + 17 * round) begin
        wait_cycles(1);
      end
      set_node(k, 1'b1, 255, $urandom_range(15));
      wait_cycles(2 * Spacing);
    end
    ready_mode = 0;
    stimulus   = 1'b0;
    drain_node(k);
    drain_node(j);

    // Weight changes under traffic, single and in bursts on consecutive cycles
    random_nodes(80, (Nodes < 8) ? 40 : 6);
    stimulus   = 1'b1;
    return_pct = 45;
    ready_pct  = 60;
    ready_mode = 2;
    for (int round = 0; round < 40; round++) begin
      wait_cycles(40);
      for (int b = 0; b < 1 + (round % 4); b++) begin
        int n;
        n = $urandom_range(Nodes - 1);
        set_node(n, 1'b1, node_cfg[n].credit, $urandom_range(15));
        wait_cycles(1);
      end
    end
    stimulus   = 1'b0;
    ready_mode = 0;
    wait_cycles(100);
  endtask

  // A credit limit lowered below the outstanding count takes nothing back
  task automatic test_credit_lower();
    int a;
    int b;
    a = 0;
    b = Nodes - 1;
    for (int n = 0; n < int'(Nodes); n++) begin
      set_node(n, 1'b0, 3, 1);
    end
    set_node(a, 1'b1, 6, 1);
    wait_cycles(2);
    ready_mode = 1;
    while (outstanding[a] < 6) begin
      wait_cycles(1);
    end
    set_node(a, 1'b1, 2, 1);
    set_node(b, 1'b1, 200, 15);
    wait_cycles(2);
    check(node_stat[a].outstanding == 8'd6, "outstanding changed by the lower limit");
    wait_cycles(100);
    check(outstanding[a] == 6, "node picked above its lowered limit");
    for (int i = 0; i < 4; i++) begin
      return_reqs.push_back(a);
    end
    wait_cycles(50);
    check(outstanding[a] == 2, "node picked at its lowered limit");
    return_reqs.push_back(a);
    wait_cycles(40 * Spacing);
    check(outstanding[a] == 2, "node not picked again below its lowered limit");
    ready_mode = 0;
    wait_cycles(4);
  endtask

  // The best node loses its enable or credit between the tree and the pick
  task automatic test_disable();
    int best;
    int replaced = 0;
    random_nodes(90, 5);
    return_pct = 60;
    ready_pct  = 50;
    for (int round = 0; round < 80; round++) begin
      ready_mode = 0;
      stimulus   = 1'b0;
      wait_cycles(Spacing + Groups);
      while (!grant_valid) begin
        for (int n = 0; n < int'(Nodes); n++) begin
          if (!node_cfg[n].enable || (outstanding[n] >= int'(node_cfg[n].credit))) begin
            set_node(n, 1'b1, outstanding[n] + 1 + $urandom_range(3), node_cfg[n].weight);
            break;
          end
        end
        wait_cycles(1);
      end

      // Taken out in the cycle the pick would happen
      best = int'(grant_node);
      if (round % 2 == 0) begin
        set_node(best, 1'b0, node_cfg[best].credit, node_cfg[best].weight);
      end else begin
        set_node(best, 1'b1, outstanding[best], node_cfg[best].weight);
      end
      ready_mode = 1;
      wait_cycles(1);
      check(!grant_valid || (int'(grant_node) != best), "grant of a node just made ineligible");
      if (grant_valid) begin
        replaced++;
      end
      ready_mode = 2;
      stimulus   = 1'b1;
      wait_cycles(20);
    end
    stimulus   = 1'b0;
    ready_mode = 0;
    check(replaced > 0, "the second node never replaced an ineligible best node");
    wait_cycles(4);
  endtask

  // Misses up to the limit, death, revival, and a forwarded decision
  // clearing the count
  task automatic test_health();
    int k;
    int j;
    k = 1 % Nodes;
    j = 0;
    for (int n = 0; n < int'(Nodes); n++) begin
      set_node(n, 1'b0, 3, 1);
    end
    set_node(k, 1'b1, 255, 1);
    dead_misses <= 8'd3;
    wait_cycles(2);
    ready_mode = 1;
    while (outstanding[k] < 12) begin
      wait_cycles(1);
    end
    ready_mode = 0;
    wait_cycles(Spacing);

    // Two misses, then a forwarded decision clears them
    miss_reqs.push_back(k);
    miss_reqs.push_back(k);
    wait_cycles(4);
    check(misses[k] == 2 && alive[k], "two misses");
    return_reqs.push_back(k);
    wait_cycles(3);
    check(misses[k] == 0, "misses not cleared by a forwarded decision");

    // Three misses kill it, and a dead node gets no grant
    for (int i = 0; i < 3; i++) begin
      miss_reqs.push_back(k);
    end
    wait_cycles(5);
    check(!alive[k] && (node_stat[k].alive == 1'b0), "node alive after three misses");
    ready_mode = 1;
    wait_cycles(30);
    check(outstanding[k] == 6, "dead node picked");
    check(!grant_valid, "grant with the only enabled node dead");

    // Misses and forwards of a dead node still count and clear
    miss_reqs.push_back(k);
    wait_cycles(3);
    check(misses[k] == 4, "miss of a dead node");
    return_reqs.push_back(k);
    wait_cycles(3);
    check((misses[k] == 0) && !alive[k], "forward revived the node");

    // Revival and a miss on the same node in one cycle: revival wins
    revive_reqs.push_back(k);
    miss_reqs.push_back(k);
    wait_cycles(3);
    check(alive[k] && (misses[k] == 0), "revival with a miss in the same cycle");
    j = outstanding[k];
    wait_cycles(3 * Spacing + 6);
    check(outstanding[k] > j, "revived node not picked");
    j = 0;
    ready_mode = 0;
    wait_cycles(Spacing);

    // Revival of another node leaves this one alone
    miss_reqs.push_back(k);
    revive_reqs.push_back(j);
    wait_cycles(4);
    check(misses[k] == 1, "revival of another node touched this one");

    // A limit of zero kills at the first miss, one at the first as well
    dead_misses <= 8'd0;
    revive_reqs.push_back(k);
    wait_cycles(2);
    miss_reqs.push_back(k);
    wait_cycles(4);
    check(!alive[k], "limit zero");
    dead_misses <= 8'd1;
    revive_reqs.push_back(k);
    wait_cycles(2);
    miss_reqs.push_back(k);
    wait_cycles(3);
    check(!alive[k] && (misses[k] == 1), "limit one");

    // The count saturates at 255
    dead_misses <= 8'd255;
    revive_reqs.push_back(k);
    wait_cycles(2);
    ready_mode = 1;
    while (outstanding[k] < 255) begin
      wait_cycles(1);
    end
    for (int i = 0; i < 254; i++) begin
      miss_reqs.push_back(k);
    end
    wait_cycles(260);
    check(alive[k] && (misses[k] == 254), "254 misses under a limit of 255");
    while (outstanding[k] < 255) begin
      wait_cycles(1);
    end
    ready_mode = 0;
    for (int i = 0; i < 3; i++) begin
      miss_reqs.push_back(k);
    end
    wait_cycles(6);
    check(!alive[k] && (misses[k] == 255) && (node_stat[k].misses == 8'd255),
          "count past 255 not saturated");
    drain_node(k);
    check(deaths >= 4 && revivals >= 4, "deaths and revivals");
  endtask

  // Reassignment moves among record picks, with misses, revivals and
  // configuration changes
  task automatic test_reassign(input int cycles);
    random_nodes(80, 6);
    dead_misses <= 8'd3;
    stimulus     = 1'b1;
    config_pct   = 10;
    ready_mode   = 2;
    miss_pct     = 20;
    revive_pct   = 20;
    reassign_pct = 15;
    wait_cycles(cycles / 2);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(cycles / 2);
    stimulus   = 1'b0;
    ready_mode = 0;
    wait_cycles(8);
    check(moves > 50, $sformatf("only %0d moves", moves));
    check(forced_moves > 0 || (Nodes > 8), "no reassignment without a candidate");
    check(deaths > 0 && revivals > 0, "no deaths or revivals");
    check(candidate_checks > 20, $sformatf("only %0d candidate checks", candidate_checks));
    $display("lrb_dispatch_tb: %0d moves, %0d without a candidate, %0d deaths", moves,
             forced_moves, deaths);
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test)) begin
      test = "dispatch_random";
    end
    if (!$value$plusargs("LRB_TEST=%s", name)) begin
      name = test;
    end
    for (int n = 0; n < int'(Nodes); n++) begin
      node_cfg[n] = '{enable: 1'b0, weight: RST_WEIGHT, credit: RST_CREDIT};
      picks_of[n] = 0;
    end
    model_reset();
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(1);

    case (test)
      "dispatch_random", "dispatch_random_formal", "dispatch_random_five": test_random(8000);
      "dispatch_weight_change", "dispatch_weight_change_formal", "dispatch_weight_change_five":
      test_weight_change();
      "dispatch_credit_lower": test_credit_lower();
      "dispatch_disable", "dispatch_disable_formal": test_disable();
      "dispatch_health", "dispatch_health_five": test_health();
      "dispatch_reassign", "dispatch_reassign_five": test_reassign(12000);
      // Records go ahead of a pending move, so two nodes are often both full
      "dispatch_reassign_formal": test_reassign(30000);
      default: check(1'b0, $sformatf("no test named %s", test));
    endcase

    $display("lrb_dispatch_tb: %0d picks, %0d cycles with a choice, %0d second candidates checked",
             picks, choice_cycles, candidate_checks);
    $display("lrb_dispatch_tb: %0d grants to the second node, %0d cycles with a fresh empty choice",
             second_grants, empty_fresh);
    if ((errors == 0) && (checks > 0)) begin
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, checks, errors);
    end
    $finish;
  end

endmodule

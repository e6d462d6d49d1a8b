// ============================================================================
// lrb_assemble_vote.sv
// Candidates of the reference vote, one per link
// ============================================================================

module lrb_assemble_vote
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    localparam int unsigned LinkBits = (CFG.links > 1) ? $clog2(CFG.links) : 1,
    localparam int unsigned BlockBits = L1ID_W - $clog2(CFG.slots)
) (
    input logic clk_i,
    input logic rst_ni,

    // Enables of the register, which the decision stage sees a cycle later
    input logic [CFG.links-1:0] link_en_next_i,
    input logic [  STAMP_W-1:0] timeout_i,

    // The incoming L1ID at the tag read stage, and at the compare stage the
    // L1ID whose vote is counted: the incoming one, or the candidate of a
    // link that holds one. Each stage sees the decision of its cycle, with
    // its slot-count blocks either side.
    input logic [ LinkBits-1:0] pre_link_i,
    input logic [   L1ID_W-1:0] pre_l1id_i,
    input logic [   L1ID_W-1:0] cmp_key_i,
    input logic                 cmp_voting_i,
    input logic [ LinkBits-1:0] cmp_link_i,
    input logic [ LinkBits-1:0] dec_link_i,
    input logic [   L1ID_W-1:0] dec_key_i,
    input logic [BlockBits-1:0] dec_up_i,
    input logic [BlockBits-1:0] dec_down_i,

    // Decision stage
    output logic                 enter_win_o,
    output logic                 recount_win_o,
    input  logic                 recount_i,
    input  logic                 enter_i,
    input  logic                 withdraw_i,
    input  logic                 acquire_i,
    output logic [CFG.links-1:0] winners_o,

    // Candidates leaving the vote at this edge, other than by the decision
    output logic [CFG.links-1:0] lapse_o,
    output logic [CFG.links-1:0] cand_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned SlotBits = $clog2(CFG.slots);
  localparam int unsigned CountBits = $clog2(Links + 1);

  typedef logic [L1ID_W-1:0] l1id_t;
  typedef logic [BlockBits-1:0] block_t;
  typedef logic [LinkBits-1:0] link_t;
  typedef logic [Links-1:0] mask_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic signed [CountBits:0] diff_t;
  typedef logic [STAMP_W-1:0] stamp_t;

  mask_t  cand_q;
  mask_t  lapse_q;
  l1id_t  l1id_q    [Links];
  block_t up_q      [Links];
  block_t down_q    [Links];
  stamp_t age_q     [Links];
  logic   enter;
  mask_t  enter_bit;

  // Less than a slot count apart, with b's stepped blocks kept in flops
  function automatic logic near(l1id_t a, l1id_t b, block_t b_up, block_t b_down);
    return (a[L1ID_W-1:SlotBits] == b[L1ID_W-1:SlotBits]) ||
        ((a[L1ID_W-1:SlotBits] == b_up) && (a[SlotBits-1:0] < b[SlotBits-1:0])) ||
        ((a[L1ID_W-1:SlotBits] == b_down) && (a[SlotBits-1:0] > b[SlotBits-1:0]));
  endfunction

  // ==========================================================================
  // Count two stages ahead
  // ==========================================================================

  // The candidates are matched against the incoming L1ID at the tag read
  // stage, and the one entered by the decision of that cycle against the
  // decision's L1ID. A link's own candidate is matched against the others
  // when it is entered, and kept in a matrix, so a recount selects a row
  // instead of an L1ID. The row of the tag read stage's link is taken there,
  // with the entry of that cycle's decision.
  mask_t pre_match;
  mask_t match_pre_q;
  logic  pre_near_q;
  mask_t near_q      [Links];
  mask_t dec_near;
  mask_t row;
  mask_t row_q;

  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      pre_match[k] = near(pre_l1id_i, l1id_q[k], up_q[k], down_q[k]);
      dec_near[k]  = near(dec_key_i, l1id_q[k], up_q[k], down_q[k]);
    end
  end

  always_comb begin
    row = near_q[pre_link_i];
    if (enter) begin
      if (dec_link_i == pre_link_i) begin
        row = dec_near | (mask_t'(1) << dec_link_i);
      end else begin
        row[dec_link_i] = dec_near[pre_link_i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    match_pre_q <= pre_match;
    pre_near_q  <= near(pre_l1id_i, dec_key_i, dec_up_i, dec_down_i);
    row_q       <= row;
  end

  // The vote is counted at the compare stage over the candidates that stay
  // past this edge. The decision of this cycle can still add or remove one
  // link, or end every vote, and the decision stage picks the matching
  // result. Enables are those of the register, which the decision stage sees
  // one cycle later.
  //
  // Both the incoming L1ID's vote and the held candidate's recount are
  // counted, and cmp_voting_i picks between the results only at the flops.
  // Its select would otherwise fan out ahead of the adder tree.
  logic   prev_enter_q;
  mask_t  prev_bit_q;
  mask_t  live;
  mask_t  match_in;
  mask_t  counted_in;
  mask_t  counted_row;
  count_t half;
  diff_t  margin_in;
  diff_t  margin_row;

  assign match_in = (match_pre_q & ~prev_bit_q) | (pre_near_q ? prev_bit_q : '0);
  assign live = cand_q & ~lapse_q & link_en_next_i;
  assign counted_in = match_in & live;
  assign counted_row = row_q & live;
  assign half = CountBits'($countones(link_en_next_i) >> 1);
  assign margin_in = diff_t'($countones(counted_in)) - diff_t'(half);
  assign margin_row = diff_t'($countones(counted_row)) - diff_t'(half);

  mask_t match_q;
  logic  near_prev_q;
  logic  prev_counted_q;
  logic  prev_enabled_q;
  logic  count_ge_q;
  logic  count_up_ge_q;
  logic  count_ge1_q;
  logic  count_ge2_q;
  logic  half_zero_q;

  always_ff @(posedge clk_i) begin
    match_q        <= cmp_voting_i ? row_q : match_in;
    near_prev_q    <= near(cmp_key_i, dec_key_i, dec_up_i, dec_down_i);
    prev_counted_q <= cmp_voting_i ? counted_row[dec_link_i] : counted_in[dec_link_i];
    prev_enabled_q <= link_en_next_i[dec_link_i];
    count_ge_q     <= cmp_voting_i ? !margin_row[CountBits] : !margin_in[CountBits];
    count_up_ge_q  <= cmp_voting_i ? (margin_row >= diff_t'(-1)) : (margin_in >= diff_t'(-1));
    count_ge1_q    <= cmp_voting_i ? (margin_row >= diff_t'(1)) : (margin_in >= diff_t'(1));
    count_ge2_q    <= cmp_voting_i ? (margin_row >= diff_t'(2)) : (margin_in >= diff_t'(2));
    half_zero_q    <= (half == '0);
  end

  // ==========================================================================
  // Decision stage
  // ==========================================================================

  logic  prev_withdraw_q;
  logic  prev_acquire_q;
  mask_t holders;
  logic  counted_up;
  logic  counted_down;

  // Links holding a candidate near the decision's L1ID. The link entered by
  // the decision before was compared with its old candidate and is taken
  // from the direct compare of the two L1IDs.
  assign holders = cand_q & ((match_q & ~prev_bit_q) | (near_prev_q ? prev_bit_q : '0));

  assign counted_up = prev_enter_q && near_prev_q && prev_enabled_q;
  assign counted_down = prev_withdraw_q && prev_counted_q;

  // An entering link is not yet counted, so its candidate wins at count + 1
  // > enabled / 2. A waiting link's own candidate is counted already, so it
  // wins at count > enabled / 2.
  always_comb begin
    if (prev_acquire_q) begin
      enter_win_o   = half_zero_q;
      recount_win_o = 1'b0;
    end else if (counted_up) begin
      enter_win_o   = count_up_ge_q;
      recount_win_o = count_ge_q;
    end else if (counted_down) begin
      enter_win_o   = count_ge1_q;
      recount_win_o = count_ge2_q;
    end else begin
      enter_win_o   = count_ge_q;
      recount_win_o = count_ge1_q;
    end
  end

  mask_t due;

  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      due[k] = cand_q[k] && age_due(age_q[k], timeout_i);
    end
  end

  assign winners_o = holders;
  assign lapse_o   = cand_q & lapse_q;
  assign cand_o    = cand_q;

  // ==========================================================================
  // State
  // ==========================================================================

  mask_t leave;

  assign enter = enter_i && !acquire_i;
  assign enter_bit = enter ? (mask_t'(1) << dec_link_i) : '0;
  assign leave = acquire_i ? '0 : (withdraw_i ? ~(mask_t'(1) << dec_link_i) : '1);

  // A lapse takes effect a cycle after the age is reached
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q          <= '0;
      lapse_q         <= '0;
      prev_enter_q    <= 1'b0;
      prev_withdraw_q <= 1'b0;
      prev_acquire_q  <= 1'b0;
      prev_bit_q      <= '0;
    end else begin
      cand_q          <= (cand_q & ~lapse_q & leave) | enter_bit;
      lapse_q         <= due & ~lapse_q;
      prev_enter_q    <= enter;
      prev_withdraw_q <= withdraw_i;
      prev_acquire_q  <= acquire_i;
      prev_bit_q      <= enter_bit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enter) begin
      l1id_q[dec_link_i] <= dec_key_i;
      up_q[dec_link_i]   <= dec_up_i;
      down_q[dec_link_i] <= dec_down_i;
    end
  end

  // Rows and columns of the entered link, which is near itself
  always_ff @(posedge clk_i) begin
    if (enter) begin
      for (int k = 0; k < int'(Links); k++) begin
        near_q[dec_link_i][k] <= (dec_link_i == link_t'(k)) || dec_near[k];
        near_q[k][dec_link_i] <= (dec_link_i == link_t'(k)) || dec_near[k];
      end
    end
  end

  // Each candidate's age counts the cycles since the decision that entered
  // it. A counter per link keeps the lapse test to one compare, where a
  // stamp against a free-running count would need two subtractions.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < int'(Links); k++) begin
      if (enter && (dec_link_i == link_t'(k))) begin
        age_q[k] <= stamp_t'(1);
      end else begin
        age_q[k] <= age_next(age_q[k]);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef SYNTHESIS
  logic unused_recount;
  assign unused_recount = recount_i;
`else
  // Direct count of the decision's vote
  logic [Links-1:0] link_en_q;
  logic [Links-1:0] holding;
  int               enabled_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_en_q <= '0;
    end else begin
      link_en_q <= link_en_next_i;
    end
  end

  function automatic logic near_direct(l1id_t a, l1id_t b);
    l1id_t d;
    d = a - b;
    return (d < l1id_t'(CFG.slots)) || (-d < l1id_t'(CFG.slots));
  endfunction

  always_comb begin
    enabled_now = $countones(link_en_q);
    for (int k = 0; k < int'(Links); k++) begin
      holding[k] = cand_q[k] && near_direct(l1id_q[k], dec_key_i);
    end
  end

  a_holders :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (enter_i || recount_i) |-> (holders == holding))
  else $error("lrb_assemble_vote: holders %b of %08h, candidates %b", holders, dec_key_i, holding);

  a_enter_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter_i |-> (enter_win_o == (2 * ($countones(
      holding & link_en_q
  ) + 1) > enabled_now)))
  else
    $error("lrb_assemble_vote: entry of %08h decided %b against the count", dec_key_i, enter_win_o);

  a_recount :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recount_i |-> (recount_win_o == (2 * $countones(
      holding & link_en_q
  ) > enabled_now)))
  else
    $error(
        "lrb_assemble_vote: recount of %08h decided %b against the count", dec_key_i, recount_win_o
    );

  a_recount_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recount_i |-> cand_q[dec_link_i])
  else $error("lrb_assemble_vote: recount on link %0d with no candidate", dec_link_i);

  logic matrix_ok;

  always_comb begin
    matrix_ok = 1'b1;
    for (int j = 0; j < int'(Links); j++) begin
      for (int k = 0; k < int'(Links); k++) begin
        if (cand_q[j] && cand_q[k] && (near_q[j][k] != near_direct(l1id_q[j], l1id_q[k]))) begin
          matrix_ok = 1'b0;
        end
      end
    end
  end

  a_matrix :
  assert property (@(posedge clk_i) disable iff (!rst_ni) matrix_ok)
  else $error("lrb_assemble_vote: stored window matches differ from the candidates");

  a_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_voting_i |-> ((row_q & cand_q) == (near_q[cmp_link_i] & cand_q)))
  else $error("lrb_assemble_vote: row of link %0d taken early differs from the matrix", cmp_link_i);

  a_acquire_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acquire_i |=> (cand_q == '0))
  else $error("lrb_assemble_vote: candidates %b left after a vote was won", cand_q);

  a_one_action :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {enter_i, withdraw_i}
  ) && !(withdraw_i && acquire_i))
  else $error("lrb_assemble_vote: entry, withdrawal and win in one decision");

  a_enter_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter_i |-> !cand_q[dec_link_i])
  else $error("lrb_assemble_vote: link %0d enters a second candidate", dec_link_i);

  a_withdraw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) withdraw_i |-> cand_q[dec_link_i])
  else $error("lrb_assemble_vote: link %0d withdraws no candidate", dec_link_i);

  a_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enter |-> (dec_up_i == dec_key_i[L1ID_W-1:SlotBits] + 1'b1) &&
      (dec_down_i == dec_key_i[L1ID_W-1:SlotBits] - 1'b1))
  else $error("lrb_assemble_vote: blocks of %08h out of step", dec_key_i);
`endif

endmodule

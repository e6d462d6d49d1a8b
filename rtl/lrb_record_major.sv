// ============================================================================
// lrb_record_major.sv
// Pipelined majority BCID and record length
// ============================================================================

module lrb_record_major
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter int unsigned TAG_W = 1,
    localparam int unsigned LinkIdxW = $clog2(CFG.links)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                             valid_i,
    input logic [    TAG_W-1:0]             tag_i,
    input logic [CFG.links-1:0]             present_i,
    input logic [CFG.links-1:0][BCID_W-1:0] bcid_i,
    input logic [CFG.links-1:0][WCNT_W-1:0] words_i,

    // Four cycles after valid_i
    output logic                   valid_o,
    output logic [      TAG_W-1:0] tag_o,
    output logic [   LinkIdxW-1:0] winner_o,
    output logic [  CFG.links-1:0] bcmm_o,
    output logic [REC_BEATS_W-1:0] beats_o
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned CountW = $clog2(LINKS + 1);
  localparam int unsigned Leaves = 1 << $clog2(LINKS);
  localparam int unsigned Groups = (LINKS + 3) / 4;
  localparam int unsigned FragBeatsW = FRAG_BEATS_W;
  localparam int unsigned GroupSumW = FragBeatsW + 2;

  typedef logic [LINKS-1:0] row_t;

  // --------------------------------------------------------------------------
  // Stage 1: inputs
  // --------------------------------------------------------------------------

  logic                         valid1_q;
  logic [TAG_W-1:0]             tag1_q;
  logic [LINKS-1:0]             present1_q;
  logic [LINKS-1:0][BCID_W-1:0] bcid1_q;
  logic [LINKS-1:0][WCNT_W-1:0] words1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
    end else begin
      valid1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tag1_q     <= tag_i;
    present1_q <= present_i;
    bcid1_q    <= bcid_i;
    words1_q   <= words_i;
  end

  // --------------------------------------------------------------------------
  // Stage 2: equality matrix, fragment beats
  // --------------------------------------------------------------------------

  row_t                             eq_d          [LINKS];
  logic [LINKS-1:0][FragBeatsW-1:0] frag_beats_d;

  logic                             valid2_q;
  logic [TAG_W-1:0]                 tag2_q;
  logic [LINKS-1:0]                 present2_q;
  row_t                             eq2_q         [LINKS];
  logic [LINKS-1:0][FragBeatsW-1:0] frag_beats2_q;

  // Each pair is compared once and mirrored. A link always matches itself
  // when present.
  always_comb begin
    for (int i = 0; i < int'(LINKS); i++) begin
      eq_d[i] = '0;
    end
    for (int i = 0; i < int'(LINKS); i++) begin
      eq_d[i][i] = present1_q[i];
      for (int j = i + 1; j < int'(LINKS); j++) begin
        eq_d[i][j] = present1_q[i] && present1_q[j] && (bcid1_q[i] == bcid1_q[j]);
        eq_d[j][i] = eq_d[i][j];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < int'(LINKS); k++) begin
      frag_beats_d[k] = FragBeatsW'((7'(words1_q[k]) + 7'd3) >> 2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
    end else begin
      valid2_q <= valid1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag2_q        <= tag1_q;
    present2_q    <= present1_q;
    eq2_q         <= eq_d;
    frag_beats2_q <= frag_beats_d;
  end

  // --------------------------------------------------------------------------
  // Stage 3: votes per link, partial lengths
  // --------------------------------------------------------------------------

  logic [ LINKS-1:0][   CountW-1:0] votes_d;
  logic [Groups-1:0][GroupSumW-1:0] group_sum_d;

  logic                             valid3_q;
  logic [ TAG_W-1:0]                tag3_q;
  logic [ LINKS-1:0]                present3_q;
  row_t                             eq3_q        [LINKS];
  logic [ LINKS-1:0][   CountW-1:0] votes3_q;
  logic [Groups-1:0][GroupSumW-1:0] group_sum3_q;

  // Votes are counted in groups of four links, then the groups are added.
  logic [CountW-1:0]                group_votes;

  always_comb begin
    for (int i = 0; i < int'(LINKS); i++) begin
      votes_d[i] = '0;
      for (int g = 0; g < int'(Groups); g++) begin
        group_votes = '0;
        for (int j = 4 * g; j < 4 * g + 4; j++) begin
          if (j < int'(LINKS)) begin
            group_votes = group_votes + CountW'(eq2_q[i][j]);
          end
        end
        votes_d[i] = votes_d[i] + group_votes;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < int'(Groups); g++) begin
      group_sum_d[g] = '0;
      for (int k = 4 * g; k < 4 * g + 4; k++) begin
        if (k < int'(LINKS)) begin
          group_sum_d[g] = group_sum_d[g] + GroupSumW'(frag_beats2_q[k]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid3_q <= 1'b0;
    end else begin
      valid3_q <= valid2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag3_q       <= tag2_q;
    present3_q   <= present2_q;
    eq3_q        <= eq2_q;
    votes3_q     <= votes_d;
    group_sum3_q <= group_sum_d;
  end

  // --------------------------------------------------------------------------
  // Stage 4: winner, record length
  // --------------------------------------------------------------------------

  // Comparison tree in heap order. The left child always covers the lower
  // links, and it keeps the node unless the right child has strictly more
  // votes, so a tie goes to the lowest link among the tied values.
  logic [CountW-1:0] node_votes[2*Leaves];
  logic [LinkIdxW-1:0] node_link[2*Leaves];
  logic [REC_BEATS_W-1:0] beats_d;

  always_comb begin
    node_votes[0] = '0;
    node_link[0]  = '0;
    for (int i = 0; i < int'(Leaves); i++) begin
      node_votes[Leaves+i] = '0;
      node_link[Leaves+i]  = LinkIdxW'(i);
    end
    for (int i = 0; i < int'(LINKS); i++) begin
      node_votes[Leaves+i] = votes3_q[i];
    end
    for (int n = int'(Leaves) - 1; n >= 1; n--) begin
      if (node_votes[2*n+1] > node_votes[2*n]) begin
        node_votes[n] = node_votes[2*n+1];
        node_link[n]  = node_link[2*n+1];
      end else begin
        node_votes[n] = node_votes[2*n];
        node_link[n]  = node_link[2*n];
      end
    end
  end

  always_comb begin
    beats_d = REC_BEATS_W'(REC_HDR_BEATS);
    for (int g = 0; g < int'(Groups); g++) begin
      beats_d = beats_d + REC_BEATS_W'(group_sum3_q[g]);
    end
  end

  logic                   valid4_q;
  logic [      TAG_W-1:0] tag4_q;
  logic [      LINKS-1:0] present4_q;
  row_t                   eq4_q      [LINKS];
  logic [   LinkIdxW-1:0] winner4_q;
  logic [REC_BEATS_W-1:0] beats4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid4_q <= 1'b0;
    end else begin
      valid4_q <= valid3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    tag4_q     <= tag3_q;
    present4_q <= present3_q;
    eq4_q      <= eq3_q;
    winner4_q  <= node_link[1];
    beats4_q   <= beats_d;
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  row_t winner_row;

  always_comb begin
    winner_row = '0;
    for (int i = 0; i < int'(LINKS); i++) begin
      winner_row |= eq4_q[i] & {LINKS{32'(winner4_q) == i}};
    end
  end

  assign valid_o  = valid4_q;
  assign tag_o    = tag4_q;
  assign winner_o = winner4_q;
  assign bcmm_o   = present4_q & ~winner_row;
  assign beats_o  = beats4_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (LINKS >= 2 && LINKS <= MAX_LINKS)
    else $fatal(1, "lrb_record_major: %0d links not supported", LINKS);
  end

  a_winner_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_o && (present4_q != '0)) |-> present4_q[winner_o])
  else $error("lrb_record_major: winner is not a present link");

  a_winner_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (valid_o && (present4_q != '0)) |-> !bcmm_o[winner_o])
  else $error("lrb_record_major: winner flagged BCMM");
`endif

endmodule

// ============================================================================
// lrb_assemble_park.sv
// Waiting commits, one per link
// ============================================================================

module lrb_assemble_park
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type entry_t = logic [L1ID_W-1:0],
    localparam int unsigned SlotBits = $clog2(CFG.slots),
    localparam int unsigned LinkBits = (CFG.links > 1) ? $clog2(CFG.links) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // New commit or held fragment taken into the pipeline
    input logic                accept_i,
    input logic [LinkBits-1:0] accept_link_i,

    // Retry of a waiting commit
    output logic                  retry_valid_o,
    input  logic                  retry_take_i,
    output logic   [LinkBits-1:0] retry_link_o,
    output entry_t                retry_entry_o,

    // Outcome of a commit at the decision stage
    input logic                  resolve_i,
    input logic   [LinkBits-1:0] resolve_link_i,
    input logic                  resolve_wait_i,
    input logic                  resolve_ready_i,
    input logic                  resolve_vote_i,
    input logic   [SlotBits-1:0] resolve_slot_i,
    input entry_t                resolve_entry_i,

    // Events that may let a waiting commit go
    input logic                 wake_all_i,
    input logic                 wake_slot_valid_i,
    input logic [ SlotBits-1:0] wake_slot_i,
    input logic [CFG.links-1:0] wake_vote_i,

    output logic [CFG.links-1:0] busy_o
);

  localparam int unsigned Links = CFG.links;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [LinkBits-1:0] link_t;

  logic   [Links-1:0] busy_q;
  logic   [Links-1:0] parked_q;
  logic   [Links-1:0] ready_q;
  logic   [Links-1:0] vote_q;
  slot_t              slot_q        [Links];
  entry_t             entry_q       [Links];
  logic   [Links-1:0] stage_hit_q;
  entry_t             stage_entry_q;
  slot_t              stage_slot_q;
  slot_t              slot_view     [Links];
  logic   [Links-1:0] grant;
  link_t              grant_link;
  logic               grant_valid;

  // ==========================================================================
  // Retry choice
  // ==========================================================================

  lrb_rr_arb #(
      .N(Links)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (parked_q & ready_q),
      .take_i     (retry_take_i),
      .gnt_o      (grant),
      .gnt_idx_o  (grant_link),
      .gnt_valid_o(grant_valid)
  );

  // The entry is picked by the one-hot grant, and a commit parked in the
  // cycle before is taken from its staging register. A binary select from
  // the grant index fans out to every entry bit of every link, after the
  // pointer compare.
  typedef logic [$bits(entry_t)-1:0] entry_bits_t;

  entry_bits_t pick;

  always_comb begin
    pick = '0;
    for (int k = 0; k < int'(Links); k++) begin
      pick = pick | ({$bits(entry_t) {grant[k]}} &
                     (stage_hit_q[k] ? entry_bits_t'(stage_entry_q) : entry_bits_t'(entry_q[k])));
    end
  end

  assign retry_valid_o = grant_valid;
  assign retry_link_o  = grant_link;
  assign retry_entry_o = entry_t'(pick);

  // ==========================================================================
  // Per-link state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= '0;
      parked_q <= '0;
      ready_q  <= '0;
      vote_q   <= '0;
    end else begin
      for (int k = 0; k < int'(Links); k++) begin
        if (accept_i && (accept_link_i == link_t'(k))) begin
          busy_q[k] <= 1'b1;
        end
        if (resolve_i && (resolve_link_i == link_t'(k))) begin
          // No wake is lost here: the oldest-slot pointer cannot pass the
          // slot of a commit still deciding, so it cannot move in a way that
          // lets this commit go before it is parked.
          if (resolve_wait_i) begin
            parked_q[k] <= 1'b1;
            ready_q[k]  <= resolve_ready_i;
            vote_q[k]   <= resolve_vote_i;
          end else begin
            busy_q[k] <= 1'b0;
          end
        end else if (retry_take_i && grant[k]) begin
          parked_q[k] <= 1'b0;
          ready_q[k]  <= 1'b0;
        end else if (parked_q[k] && (vote_q[k] ? wake_vote_i[k] :
                     (wake_all_i || (wake_slot_valid_i && (wake_slot_i == slot_view[k]))))) begin
          ready_q[k] <= 1'b1;
          vote_q[k]  <= 1'b0;
        end
      end
    end
  end

  // A parked entry is written to its link a cycle after the decision, from
  // one staging register, so the decision stage drives one load per bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_hit_q <= '0;
    end else begin
      stage_hit_q <= '0;
      if (resolve_i && resolve_wait_i) stage_hit_q[resolve_link_i] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_entry_q <= resolve_entry_i;
    stage_slot_q  <= resolve_slot_i;
    for (int k = 0; k < int'(Links); k++) begin
      if (stage_hit_q[k]) begin
        entry_q[k] <= stage_entry_q;
        slot_q[k]  <= stage_slot_q;
      end
    end
  end

  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      slot_view[k] = stage_hit_q[k] ? stage_slot_q : slot_q[k];
    end
  end

  assign busy_o = busy_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_accept_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !busy_q[accept_link_i])
  else $error("lrb_assemble_park: second commit for link %0d in flight", accept_link_i);

  a_resolve_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_i |-> (busy_q[resolve_link_i] && !parked_q[resolve_link_i]))
  else $error("lrb_assemble_park: outcome for link %0d with no commit in flight", resolve_link_i);

  a_parked_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (parked_q & ~busy_q) == '0)
  else $error("lrb_assemble_park: waiting commit on an idle link");

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_take_i |-> retry_valid_o)
  else $error("lrb_assemble_park: retry taken with none ready");
`endif

endmodule

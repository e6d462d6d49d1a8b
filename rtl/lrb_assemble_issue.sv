// ============================================================================
// lrb_assemble_issue.sv
// Request arbitration at the head of the slot pipeline
// ============================================================================

module lrb_assemble_issue
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type commit_t = lrb_pkg::frag_commit_t,
    parameter type tclose_t = lrb_pkg::tclose_t,
    parameter type entry_t = logic,
    parameter type op_t = logic,
    localparam int unsigned SlotBits = $clog2(CFG.slots),
    localparam int unsigned LinkBits = (CFG.links > 1) ? $clog2(CFG.links) : 1
) (
    input logic active_i,
    input logic free_room_i,
    input logic hold_ahead_i,

    input  logic    tclose_valid_i,
    output logic    tclose_ready_o,
    input  tclose_t tclose_i,

    input  logic              release_valid_i,
    output logic              release_ready_o,
    input  logic [SLOT_W-1:0] release_slot_i,

    input  logic    commit_valid_i,
    output logic    commit_ready_o,
    input  commit_t commit_i,

    // Parked commits and held fragments sent back
    input  logic                  retry_valid_i,
    input  logic   [LinkBits-1:0] retry_link_i,
    input  entry_t                retry_entry_i,
    output logic                  take_retry_o,
    input  logic                  held_valid_i,
    input  logic   [LinkBits-1:0] held_link_i,
    input  entry_t                held_entry_i,
    output logic                  take_held_o,
    output logic                  take_commit_o,

    output logic s0_valid_o,
    output op_t  s0_o
);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [LinkBits-1:0] link_t;

  // Close requests go first, then releases, then waiting commits, then new
  // ones. A commit is issued only while the free queue has room for the
  // chain of every commit in flight, so a drop never waits for it.
  logic   commit_turn;
  logic   take_release;
  entry_t back;
  link_t  back_link;

  assign tclose_ready_o  = active_i;
  assign release_ready_o = active_i && !tclose_valid_i;
  assign commit_turn     = active_i && !tclose_valid_i && !release_valid_i && free_room_i;
  assign commit_ready_o  = commit_turn && !retry_valid_i && !held_valid_i;
  assign take_release    = release_valid_i && release_ready_o;
  assign take_retry_o    = commit_turn && retry_valid_i;
  assign take_held_o     = commit_turn && !retry_valid_i && held_valid_i;
  assign take_commit_o   = commit_valid_i && commit_ready_o;

  assign back            = take_retry_o ? retry_entry_i : held_entry_i;
  assign back_link       = take_retry_o ? retry_link_i : held_link_i;

  always_comb begin
    s0_o       = '0;
    s0_valid_o = 1'b0;
    if (tclose_valid_i && tclose_ready_o) begin
      // An aged slot is looked at only while some link holds a fragment
      s0_valid_o = (tclose_i.kind != close_kind_e'(CLOSE_AGED)) || hold_ahead_i;
      s0_o.kind  = (tclose_i.kind == close_kind_e'(CLOSE_AGED)) ? OP_AGED : OP_CLOSE;
      s0_o.tout  = (tclose_i.kind == CLOSE_TIMEOUT);
      s0_o.slot  = slot_t'(tclose_i.slot);
    end else if (take_release) begin
      s0_valid_o = 1'b1;
      s0_o.kind  = OP_RELEASE;
      s0_o.slot  = slot_t'(release_slot_i);
    end else if (take_retry_o || take_held_o) begin
      s0_valid_o   = 1'b1;
      s0_o.kind    = OP_COMMIT;
      s0_o.link    = back_link;
      s0_o.l1id    = back.l1id;
      s0_o.slot    = slot_t'(back.l1id);
      s0_o.desc    = back.desc;
      s0_o.own     = back.own;
      s0_o.check   = back.check;
      s0_o.seq     = back.seq;
      s0_o.novote  = back.novote;
      s0_o.drop    = back.drop;
      s0_o.refcand = back.refcand;
      s0_o.lapsed  = back.lapsed;
    end else if (take_commit_o) begin
      s0_valid_o             = 1'b1;
      s0_o.kind              = OP_COMMIT;
      s0_o.seq               = 1'b1;
      s0_o.link              = link_t'(commit_i.link);
      s0_o.l1id              = commit_i.l1id;
      s0_o.slot              = slot_t'(commit_i.l1id);
      s0_o.desc.head         = commit_i.head;
      s0_o.desc.pages        = commit_i.pages;
      s0_o.desc.words        = commit_i.words;
      s0_o.desc.status_count = commit_i.status_count;
      s0_o.desc.data_first   = commit_i.data_first;
      s0_o.desc.bcid         = commit_i.bcid;
      s0_o.desc.ttype        = commit_i.ttype;
      s0_o.desc.err          = commit_i.err;
      s0_o.own               = commit_i.l1id;
      s0_o.check             = commit_i.check;
    end
  end

  // Bits above the configured slot and link numbers
  /* verilator lint_off UNUSED */
  logic unused;
  assign unused = ^{commit_i.link, tclose_i.slot, release_slot_i};
  /* verilator lint_on UNUSED */

endmodule

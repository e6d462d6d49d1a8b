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
    input logic clk_i,
    input logic rst_ni,

    input logic active_i,
    input logic free_room_i,
    input logic hold_ahead_i,

    input  logic    tclose_valid_i,
    output logic    tclose_ready_o,
    input  tclose_t tclose_i,

    input  logic              release_valid_i,
    output logic              release_ready_o,
    input  logic [SLOT_W-1:0] release_slot_i,

    // Look-up of an open slot for a held fragment
    input  logic                probe_valid_i,
    input  logic [SlotBits-1:0] probe_slot_i,
    output logic                take_probe_o,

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

  // Close requests go first, then releases, then look-ups, then waiting
  // commits, then new ones. A commit is issued only while the free queue has
  // room for the chain of every commit in flight, so a drop never waits for
  // it.
  logic   probe_turn;
  logic   commit_turn;
  logic   take_release;
  entry_t back;
  link_t  back_link;

  assign tclose_ready_o  = active_i;
  assign release_ready_o = active_i && !tclose_valid_i;
  assign probe_turn      = active_i && !tclose_valid_i && !release_valid_i;
  assign take_probe_o    = probe_turn && probe_valid_i;
  assign commit_turn     = probe_turn && !probe_valid_i && free_room_i;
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
    end else if (take_probe_o) begin
      s0_valid_o = 1'b1;
      s0_o.kind  = OP_AGED;
      s0_o.slot  = probe_slot_i;
    end else if (take_retry_o || take_held_o) begin
      s0_valid_o   = 1'b1;
      s0_o.kind    = OP_COMMIT;
      s0_o.link    = back_link;
      s0_o.l1id    = back.l1id;
      s0_o.slot    = slot_t'(back.place.slot);
      s0_o.place   = back.place;
      s0_o.desc    = back.desc;
      s0_o.own     = back.own;
      s0_o.check   = back.check;
      s0_o.seq     = back.seq;
      s0_o.novote  = back.novote;
      s0_o.drop    = back.drop;
      s0_o.refcand = back.refcand;
      s0_o.lapsed  = back.lapsed;
      s0_o.timed   = back.timed;
      s0_o.lone    = back.lone;
    end else if (take_commit_o) begin
      s0_valid_o             = 1'b1;
      s0_o.kind              = OP_COMMIT;
      s0_o.seq               = 1'b1;
      s0_o.link              = link_t'(commit_i.link);
      s0_o.l1id              = commit_i.l1id;
      s0_o.slot              = slot_t'(commit_i.own.slot);
      s0_o.place             = commit_i.own;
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
  assign unused = ^{commit_i.link, commit_i.own.slot, tclose_i.slot, release_slot_i};
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The checks are read by simulation and by the formal front end, which
  // defines SYNTHESIS as well as FORMAL. Each property is one expression, in
  // the form that front end takes. A reset check starts one edge into the
  // reset in simulation, because a run from random state sees the reset first
  // at an edge.
`ifdef FORMAL
  `define LRB_CHECKS
`elsif SYNTHESIS
`else
  `define LRB_CHECKS
`endif

`ifdef LRB_CHECKS
  logic take_close;
  logic take_fragment;
  logic [5:0] taken;
  link_t fragment_link;
  logic [L1ID_W-1:0] fragment_l1id;
  slot_t fragment_slot;
  logic ok_reset_quiet;
  logic ok_inactive;
  logic ok_one_source;
  logic ok_close_first;
  logic ok_release_next;
  logic ok_waiting_first;
  logic ok_retry_first;
  logic ok_free_room;
  logic ok_taken_valid;
  logic ok_fragment_op;
  logic ok_commit_source;
  logic ok_close_op;
  logic ok_probe_next;

  assign take_close = tclose_valid_i && tclose_ready_o;
  assign taken = {take_close, take_release, take_probe_o, take_retry_o, take_held_o, take_commit_o};
  assign take_fragment = take_retry_o || take_held_o || take_commit_o;
  assign fragment_link = take_commit_o ? link_t'(commit_i.link) : back_link;
  assign fragment_l1id = take_commit_o ? commit_i.l1id : back.l1id;
  assign fragment_slot = take_commit_o ? slot_t'(commit_i.own.slot) : slot_t'(back.place.slot);

  assign ok_reset_quiet = !(s0_valid_o || take_close || take_release || take_probe_o ||
      take_fragment);
  assign ok_inactive = active_i || !(tclose_ready_o || release_ready_o || commit_ready_o ||
      take_fragment || take_probe_o || s0_valid_o);
  assign ok_one_source = ((taken & (taken - 1'b1)) == '0);
  assign ok_close_first = !(tclose_valid_i && active_i) || (take_close && !take_release &&
      !take_fragment);
  assign ok_release_next = !(release_valid_i && active_i && !tclose_valid_i) || (take_release &&
      !take_fragment);
  assign ok_probe_next = !(probe_valid_i && active_i && !tclose_valid_i && !release_valid_i) ||
      (take_probe_o && !take_fragment);
  assign ok_waiting_first = !take_commit_o || (!retry_valid_i && !held_valid_i);
  assign ok_retry_first = !take_held_o || !retry_valid_i;
  assign ok_free_room = !take_fragment || free_room_i;
  assign ok_taken_valid = (!take_retry_o || retry_valid_i) && (!take_held_o || held_valid_i) &&
      (!take_commit_o || commit_valid_i);
  assign ok_fragment_op = !take_fragment || (s0_valid_o && (s0_o.kind == OP_COMMIT) &&
      (s0_o.link == fragment_link) && (s0_o.l1id == fragment_l1id) &&
      (s0_o.slot == fragment_slot));
  assign ok_commit_source = !(s0_valid_o && (s0_o.kind == OP_COMMIT)) || take_fragment;
  assign ok_close_op = !(s0_valid_o && (s0_o.kind inside {OP_CLOSE, OP_AGED})) || (take_close &&
      (s0_o.slot == slot_t'(tclose_i.slot))) || (take_probe_o && (s0_o.kind == OP_AGED) &&
      (s0_o.slot == probe_slot_i));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  f_issue_reset_quiet :
  assert property (@(posedge clk_i) init_q || rst_ni || ok_reset_quiet);

  f_issue_inactive :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_inactive);

  f_issue_one_source :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_one_source);

  f_issue_close_first :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_close_first);

  f_issue_release_next :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_release_next);

  f_issue_probe_next :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_probe_next);

  f_issue_waiting_first :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_waiting_first);

  f_issue_retry_first :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_retry_first);

  f_issue_free_room :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_free_room);

  f_issue_taken_valid :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_taken_valid);

  f_issue_fragment_op :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_fragment_op);

  f_issue_commit_source :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_commit_source);

  f_issue_close_op :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_close_op);
`else
  a_issue_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=> ok_reset_quiet)
  else $error("lrb_assemble_issue: request taken in reset");

  a_issue_inactive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_inactive)
  else $error("lrb_assemble_issue: request taken while inactive");

  a_issue_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_one_source)
  else $error("lrb_assemble_issue: two requests taken in one cycle");

  a_issue_close_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_close_first)
  else $error("lrb_assemble_issue: close request passed over");

  a_issue_release_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_release_next)
  else $error("lrb_assemble_issue: release passed over");

  a_issue_probe_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_probe_next)
  else $error("lrb_assemble_issue: look-up passed over");

  a_issue_waiting_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_waiting_first)
  else $error("lrb_assemble_issue: new commit taken ahead of a waiting fragment");

  a_issue_retry_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_retry_first)
  else $error("lrb_assemble_issue: held fragment taken ahead of a parked commit");

  a_issue_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_free_room)
  else $error("lrb_assemble_issue: fragment issued without room in the free queue");

  a_issue_taken_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_taken_valid)
  else $error("lrb_assemble_issue: request taken with no valid");

  a_issue_fragment_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_fragment_op)
  else $error("lrb_assemble_issue: fragment issued with the wrong link, L1ID or slot");

  a_issue_commit_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_commit_source)
  else $error("lrb_assemble_issue: commit issued from no source");

  a_issue_close_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_close_op)
  else $error("lrb_assemble_issue: close issued without a close request");
`endif
  `undef LRB_CHECKS
`endif

endmodule

// ============================================================================
// lrb_assemble_rules.sv
// Slot rules of the assembler decision stage
// ============================================================================

module lrb_assemble_rules
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;
#(
    parameter cfg_t CFG  = CFG_FULL,
    parameter type  op_t = logic,
    parameter type  wb_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [CFG.links-1:0] link_en_i,

    // Operation at the decision stage and what was read for it
    input logic                        valid_i,
    input op_t                         op_i,
    input slot_rel_t                   rel_i,
    input logic        [   L1ID_W-1:0] tag_i,
    input slot_state_e                 state_i,
    input logic        [CFG.links-1:0] present_i,
    input logic        [CFG.links-1:0] expected_i,
    input logic                        voted_i,

    // Decision of the cycle before
    input logic              prev_tag_write_i,
    input logic [L1ID_W-1:0] prev_l1id_i,
    input logic              prev_set_ptr_i,
    input logic              prev_set_newest_i,

    input logic any_open_i,
    input logic clear_i,

    // Sequence rules of the same decision
    input logic acquire_i,
    input logic tag_free_i,
    input logic tag_voted_i,
    input act_e act_i,
    input logic evmm_i,
    input logic lone_i,

    output logic lone_drop_o,
    output logic open_match_o,

    output logic [L1ID_W-1:0] tag_value_o,
    output logic              is_commit_o,
    output logic              is_close_o,
    output logic              is_release_o,
    output logic              opened_o,
    output logic              placed_o,
    output logic              complete_o,
    output logic              open_now_o,
    output logic              set_ptr_o,
    output logic              set_newest_o,
    output logic              wait_o,

    // Table write
    output logic                        wr_valid_o,
    output slot_state_e                 wr_state_o,
    output logic        [CFG.links-1:0] wr_present_o,
    output logic        [CFG.links-1:0] wr_expected_o,
    output logic                        wr_open_o,

    output wb_t wb_o
);

  localparam int unsigned Links = CFG.links;

  typedef logic [Links-1:0] mask_t;

  typedef enum logic [2:0] {
    OUT_OPEN,
    OUT_JOIN,
    OUT_DUP,
    OUT_LATE,
    OUT_WAIT,
    OUT_VOID
  } outcome_e;

  logic        prev_tag;
  logic        tag_eq;
  logic        tag_newer;
  logic        ptr_older;
  logic        ptr_beyond;
  logic        newest_newer;
  logic        newest_far;
  logic        stale;
  logic        vote_free;
  slot_state_e state;
  outcome_e    outcome;
  logic        is_place;
  logic        is_own;
  logic        foreign;
  mask_t       link_bit;
  mask_t       new_present;
  mask_t       new_expected;
  mask_t       missing;
  logic        close_now;
  wb_t         wb_d;

  assign prev_tag = rel_i.prev_same && prev_tag_write_i;
  assign tag_eq = prev_tag ? rel_i.prev_eq : rel_i.tag_eq;
  assign tag_newer = prev_tag ? rel_i.prev_newer : rel_i.tag_newer;
  assign tag_value_o = prev_tag ? prev_l1id_i : tag_i;
  assign ptr_older = prev_set_ptr_i ? rel_i.prev_older : rel_i.ptr_older;
  assign ptr_beyond = prev_set_ptr_i ? rel_i.prev_beyond : rel_i.ptr_beyond;
  assign newest_newer = prev_set_newest_i ? rel_i.prev_newer : rel_i.newest_newer;
  assign newest_far = prev_set_newest_i ? rel_i.prev_far : rel_i.newest_far;

  // A released tag from outside the window is taken as free, because after
  // 128 ECRs an old tag compares newer than new L1IDs. A slot released at a
  // vote is free once its tag lies outside the voted L1ID's window. The table
  // marks it a cycle after the vote, so the decision right after the vote
  // takes every released slot but the vote's own as marked.
  assign vote_free = (voted_i || (clear_i && !rel_i.prev_same)) && !tag_voted_i;
  assign stale = acquire_i ? !tag_eq : (tag_free_i || vote_free);
  assign state = ((state_i == SLOT_RELEASED) && stale) ? SLOT_FREE : state_i;

  assign is_commit_o = valid_i && (op_i.kind == OP_COMMIT);
  assign is_place = is_commit_o && (act_i == ACT_SLOT);

  // A placement of another chip leaves the slot rules at once
  assign foreign = is_place && !op_i.place.owner;
  assign is_own = is_place && op_i.place.owner;
  assign is_close_o = valid_i && (op_i.kind == OP_CLOSE) && (state_i == SLOT_OPEN);
  assign is_release_o = valid_i && (op_i.kind == OP_RELEASE) && (state_i == SLOT_QUEUED);

  // Slot rules
  always_comb begin
    // Tag newer than the L1ID, or a closed slot holding it
    if ((state != SLOT_FREE) && ((!tag_eq && !tag_newer) ||
        (tag_eq && (state inside {SLOT_QUEUED, SLOT_RELEASED})))) begin
      outcome = OUT_LATE;
    end else if ((state == SLOT_OPEN) && tag_eq) begin
      outcome = present_i[op_i.link] ? OUT_DUP : OUT_JOIN;
    end else if (state inside {SLOT_OPEN, SLOT_QUEUED}) begin
      // Older tag still in the slot
      outcome = OUT_WAIT;
    end else if (any_open_i && ptr_beyond) begin
      outcome = OUT_WAIT;
    end else if (any_open_i && ptr_older && newest_far) begin
      // Opening this far behind would stretch the open slots over more
      // L1IDs than there are slots.
      outcome = OUT_LATE;
    end else if (lone_i) begin
      // A held fragment that its hold time-out sent alone never opens a slot
      outcome = OUT_VOID;
    end else begin
      outcome = OUT_OPEN;
    end
  end

  assign opened_o = is_own && (outcome == OUT_OPEN);
  assign lone_drop_o = is_own && (outcome == OUT_VOID);

  // A commit of this chip whose slot is open with its L1ID, whatever the
  // sequence rules make of it
  assign open_match_o = is_commit_o && op_i.place.owner && (state == SLOT_OPEN) && tag_eq;
  assign placed_o = opened_o || (is_own && (outcome == OUT_JOIN));
  assign link_bit = mask_t'(1) << op_i.link;
  assign new_present = opened_o ? link_bit : (present_i | (placed_o ? link_bit : '0));
  assign new_expected = opened_o ? link_en_i : expected_i;
  assign missing = new_expected & link_en_i & ~new_present;
  assign complete_o = (missing == '0);
  assign close_now = is_close_o || (placed_o && complete_o);
  assign open_now_o = opened_o && !complete_o;
  assign set_ptr_o = open_now_o && (!any_open_i || ptr_older);
  assign set_newest_o = placed_o && (newest_newer || (opened_o && !any_open_i && newest_far));

  // Table write
  always_comb begin
    wr_valid_o    = placed_o || is_close_o || is_release_o;
    wr_state_o    = close_now ? SLOT_QUEUED : (is_release_o ? SLOT_RELEASED : SLOT_OPEN);
    wr_present_o  = new_present;
    wr_expected_o = new_expected;
    wr_open_o     = opened_o;
  end

  // Results
  always_comb begin
    wb_d = '0;
    wb_d.valid = is_commit_o;
    wb_d.link = op_i.link;
    wb_d.slot = op_i.slot;
    wb_d.l1id = op_i.l1id;
    wb_d.desc = op_i.desc;
    wb_d.desc.err.evmm = op_i.desc.err.evmm | evmm_i;
    wb_d.own = op_i.own;
    wb_d.check = op_i.check;
    wb_d.tag_write = opened_o;
    wb_d.stamp = open_now_o;
    wb_d.placed = placed_o;
    wb_d.set_ptr = set_ptr_o;
    wb_d.set_newest = set_newest_o;
    wb_d.close_push = close_now;
    wb_d.close.slot = SLOT_W'(op_i.slot);
    wb_d.close.l1id = is_commit_o ? op_i.l1id : tag_value_o;
    wb_d.close.present = MAX_LINKS'(new_present);
    wb_d.close.missing = MAX_LINKS'(missing);
    wb_d.close.tout = is_close_o && op_i.tout;
    wb_d.free_push = ((is_own && (outcome inside {OUT_DUP, OUT_LATE, OUT_VOID})) || foreign ||
                      (is_commit_o && (act_i inside {ACT_DROP, ACT_DUP}))) && (op_i.desc.pages != '0);
    wb_d.evt.frag = placed_o;
    wb_d.evt.idte = placed_o && op_i.desc.err.idte;
    wb_d.evt.dofl = placed_o && op_i.desc.err.dofl;
    wb_d.evt.evmm = placed_o && (op_i.desc.err.evmm || evmm_i);
    wb_d.evt.dup = (is_own && (outcome == OUT_DUP)) || (is_commit_o && (act_i == ACT_DUP));
    wb_d.evt.late = is_own && (outcome == OUT_LATE);
    wb_d.evt.window_drop = (is_commit_o && (act_i == ACT_DROP)) || lone_drop_o;
    wb_d.evt.foreign = foreign;
  end

  assign wait_o = is_own && (outcome == OUT_WAIT);
  assign wb_o   = wb_d;

  // Fields that the sequence rules judge
  /* verilator lint_off UNUSED */
  logic unused;
  assign unused = ^{op_i.seq, op_i.novote, op_i.drop, op_i.refcand, op_i.lapsed, op_i.timed,
                    op_i.lone};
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
  logic dropped;
  logic [5:0] outcomes;
  logic ok_reset_quiet;
  logic ok_one_outcome;
  logic ok_other_acts;
  logic ok_open_free;
  logic ok_join_match;
  logic ok_dup_present;
  logic ok_late_closed;
  logic ok_placed_flags;
  logic ok_pages_freed;
  logic ok_close;
  logic ok_close_state;
  logic ok_foreign;
  logic ok_lone;

  assign dropped = wb_d.evt.dup || wb_d.evt.late || wb_d.evt.window_drop || wb_d.evt.foreign;
  assign outcomes = {placed_o, wb_d.evt.dup, wb_d.evt.late, wait_o, wb_d.evt.foreign, lone_drop_o};

  assign ok_reset_quiet = !(wr_valid_o || wb_d.valid || placed_o || is_close_o || is_release_o ||
      wb_d.close_push || wb_d.free_push);
  assign ok_one_outcome = !is_place || ((outcomes != '0) && ((outcomes & (outcomes - 1'b1)) == '0));
  assign ok_other_acts = !(is_commit_o && (act_i != ACT_SLOT)) || (!placed_o && !wb_d.evt.late &&
      !wr_valid_o && !wait_o && !wb_d.evt.foreign && (wb_d.evt.dup == (act_i == ACT_DUP)) &&
      (wb_d.evt.window_drop == (act_i == ACT_DROP)));
  assign ok_open_free = !opened_o || (((state_i == SLOT_FREE) || ((state_i == SLOT_RELEASED) &&
      (tag_newer || stale))) && (new_expected == link_en_i) && (new_present == link_bit));
  assign ok_join_match = !(placed_o && !opened_o) || ((state_i == SLOT_OPEN) && tag_eq &&
      !present_i[op_i.link]);
  assign ok_dup_present = !(is_place && wb_d.evt.dup) || ((state_i == SLOT_OPEN) && tag_eq &&
      present_i[op_i.link]);
  assign ok_late_closed = !(is_own && tag_eq && (state inside {SLOT_QUEUED, SLOT_RELEASED})) ||
      wb_d.evt.late;
  assign ok_placed_flags = (wb_d.evt.frag == placed_o) && (placed_o || !(wb_d.evt.idte ||
      wb_d.evt.dofl || wb_d.evt.evmm)) && !(placed_o && dropped);
  assign ok_pages_freed = wb_d.free_push == (dropped && (op_i.desc.pages != '0));
  assign ok_close = wb_d.close_push == (is_close_o || (placed_o && (missing == '0)));
  assign ok_foreign = !foreign || (!wr_valid_o && !wait_o && !wb_d.close_push && !wb_d.stamp &&
      !wb_d.tag_write && !set_ptr_o && !set_newest_o);
  assign ok_lone = !lone_i || !opened_o;
  assign ok_close_state = (!is_close_o || (state_i == SLOT_OPEN)) && (!is_release_o ||
      (state_i == SLOT_QUEUED));

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  f_rules_reset_quiet :
  assert property (@(posedge clk_i) init_q || rst_ni || ok_reset_quiet);

  f_rules_one_outcome :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_one_outcome);

  f_rules_other_acts :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_other_acts);

  f_rules_open_free :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_open_free);

  f_rules_join_match :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_join_match);

  f_rules_dup_present :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_dup_present);

  f_rules_late_closed :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_late_closed);

  f_rules_placed_flags :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_placed_flags);

  f_rules_pages_freed :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_pages_freed);

  f_rules_close :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_close);

  f_rules_close_state :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_close_state);

  f_rules_foreign :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_foreign);

  f_rules_lone :
  assert property (@(posedge clk_i) init_q || !rst_ni || ok_lone);
`else
  a_rules_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |=> ok_reset_quiet)
  else $error("lrb_assemble_rules: slot written in reset");

  a_rules_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_one_outcome)
  else $error("lrb_assemble_rules: slot rules gave no outcome or several");

  a_rules_other_acts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_other_acts)
  else $error("lrb_assemble_rules: fragment left to the sequence rules was placed");

  a_rules_open_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_open_free)
  else $error("lrb_assemble_rules: slot opened while in use");

  a_rules_join_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_join_match)
  else $error("lrb_assemble_rules: fragment joined a slot without its L1ID");

  a_rules_dup_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_dup_present)
  else $error("lrb_assemble_rules: duplicate without the link present");

  a_rules_late_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_late_closed)
  else $error("lrb_assemble_rules: fragment for a closed event not dropped as late");

  a_rules_placed_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_placed_flags)
  else $error("lrb_assemble_rules: error flags of a fragment that was not placed");

  a_rules_pages_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_pages_freed)
  else $error("lrb_assemble_rules: pages of a dropped fragment kept or of a placed one freed");

  a_rules_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_close)
  else $error("lrb_assemble_rules: close does not match the present links");

  a_rules_close_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_close_state)
  else $error("lrb_assemble_rules: slot closed or released from the wrong state");

  a_rules_foreign :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_foreign)
  else $error("lrb_assemble_rules: placement of another chip touched a slot");

  a_rules_lone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok_lone)
  else $error("lrb_assemble_rules: held fragment sent alone opened a slot");
`endif
  `undef LRB_CHECKS
`endif

endmodule

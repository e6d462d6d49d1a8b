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
    OUT_WAIT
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
    end else begin
      outcome = OUT_OPEN;
    end
  end

  assign opened_o = is_place && (outcome == OUT_OPEN);
  assign placed_o = opened_o || (is_place && (outcome == OUT_JOIN));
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
    wb_d.free_push = ((is_place && (outcome inside {OUT_DUP, OUT_LATE})) ||
                      (is_commit_o && (act_i inside {ACT_DROP, ACT_DUP}))) && (op_i.desc.pages != '0);
    wb_d.evt.frag = placed_o;
    wb_d.evt.idte = placed_o && op_i.desc.err.idte;
    wb_d.evt.dofl = placed_o && op_i.desc.err.dofl;
    wb_d.evt.evmm = placed_o && (op_i.desc.err.evmm || evmm_i);
    wb_d.evt.dup = (is_place && (outcome == OUT_DUP)) || (is_commit_o && (act_i == ACT_DUP));
    wb_d.evt.late = is_place && (outcome == OUT_LATE);
    wb_d.evt.window_drop = is_commit_o && (act_i == ACT_DROP);
  end

  assign wait_o = (outcome == OUT_WAIT);
  assign wb_o   = wb_d;

  // Fields that the sequence rules judge
  /* verilator lint_off UNUSED */
  logic unused;
  assign unused = ^{op_i.seq, op_i.novote, op_i.drop, op_i.refcand, op_i.lapsed};
  /* verilator lint_on UNUSED */

endmodule

// ============================================================================
// lrb_assemble_seq.sv
// L1ID sequence rules of the links
// ============================================================================

module lrb_assemble_seq
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type entry_t = logic,
    localparam int unsigned LinkBits = (CFG.links > 1) ? $clog2(CFG.links) : 1,
    localparam int unsigned SlotBits = $clog2(CFG.slots)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input chip_t                 chip_i,
    input logic  [CFG.links-1:0] link_en_i,
    input logic  [CFG.links-1:0] link_en_next_i,
    input logic  [  STAMP_W-1:0] timeout_i,

    // Tag read stage, one cycle ahead of the compare
    input logic                pre_valid_i,
    input logic [LinkBits-1:0] pre_link_i,
    input logic [  L1ID_W-1:0] pre_l1id_i,

    // Compare stage
    input logic [LinkBits-1:0] cmp_link_i,
    input logic [  L1ID_W-1:0] cmp_l1id_i,
    input logic [  L1ID_W-1:0] cmp_tag_i,
    input own_t                cmp_place_i,

    // Decision stage
    input  logic                  dec_valid_i,
    input  logic                  dec_seq_i,
    input  logic   [LinkBits-1:0] dec_link_i,
    input  entry_t                dec_entry_i,
    input  logic                  dec_wait_i,
    input  logic                  dec_lone_drop_i,
    input  logic                  dec_opened_i,
    input  logic                  dec_open_match_i,
    input  logic                  dec_placed_i,
    input  logic                  dec_foreign_i,
    output act_e                  act_o,
    output logic                  evmm_o,
    output logic                  lone_o,
    output logic                  park_o,
    output logic                  park_ready_o,
    output logic                  park_vote_o,
    output entry_t                park_entry_o,
    output logic                  acquire_o,
    output logic                  tag_free_o,
    output logic                  tag_voted_o,

    // Open slot at three quarters of its timeout
    input logic              aged_valid_i,
    input logic [L1ID_W-1:0] aged_tag_i,

    // Held fragments sent back into the pipeline
    input  logic   [CFG.links-1:0] busy_i,
    input  logic                   offer_valid_i,
    input  logic   [ LinkBits-1:0] offer_link_i,
    output logic                   rel_valid_o,
    output logic   [ LinkBits-1:0] rel_link_o,
    output entry_t                 rel_entry_o,
    input  logic                   rel_take_i,

    // Look-up of the slot of L + 1 for a fragment held behind L
    output logic                probe_valid_o,
    output logic [SlotBits-1:0] probe_slot_o,
    input  logic                probe_take_i,

    output logic [CFG.links-1:0] wake_o,
    output logic                 hold_ahead_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned Slots = CFG.slots;

  typedef logic [L1ID_W-1:0] l1id_t;
  typedef logic [LinkBits-1:0] link_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [Links-1:0] mask_t;
  typedef logic [L1ID_W-SlotBits-1:0] block_t;

  // ==========================================================================
  // State
  // ==========================================================================

  l1id_t                    last_q                [Links];
  own_t                     last_own_q            [Links];
  mask_t                    first_q;
  mask_t                    mark_q;
  logic                     last_write_q;
  link_t                    last_write_link_q;
  l1id_t                    last_write_value_q;
  own_t                     last_write_own_q;
  logic                     last_write_mark_q;
  logic                     last_write_first_q;
  logic                     release_write_q;
  link_t                    release_write_link_q;
  l1id_t                    release_write_value_q;
  own_t                     release_write_own_q;
  logic                     release_write_first_q;
  mask_t                    link_en_q;
  hold_kind_e               hold_kind_q           [Links];
  entry_t                   hold_q                [Links];
  logic       [STAMP_W-1:0] hold_age_q            [Links];
  mask_t                    release_q;
  mask_t                    release_drop_q;
  l1id_t                    ref_q;
  logic                     ref_valid_q;
  logic                     ref_set_q;
  logic                     ref_cross_q;
  l1id_t                    ref_old_q;
  block_t                   ref_up_q;
  block_t                   ref_down_q;
  block_t                   old_up_q;
  block_t                   old_down_q;
  block_t                   prev_up_q;
  block_t                   prev_down_q;
  logic                     ref_old_valid_q;
  l1id_t                    voted_q;
  block_t                   voted_up_q;
  block_t                   voted_down_q;
  logic                     acquired_q;
  seq_rel_t                 rel_q;

  // ==========================================================================
  // Compare stage
  // ==========================================================================

  l1id_t                    sel_last_q;
  l1id_t                    sel_step_q;
  own_t                     sel_step_own_q;
  own_t                     step_own_q;
  l1id_t                    sel_ecr_q;
  l1id_t                    sel_held_next_q;
  l1id_t                    sel_held_q;
  l1id_t                    sel_held_ecr_q;
  own_t                     ecr_own_next_q;
  logic                     sel_voting_q;
  block_t                   sel_held_up_q;
  block_t                   sel_held_down_q;
  block_t                   sel_in_up_q;
  block_t                   sel_in_down_q;

  // The link's L and held L1ID are selected and stepped a cycle early. Only
  // the link's own decisions change them, and a link has one fragment in the
  // pipeline at a time, so nothing changes them in between. A held fragment
  // released in the cycle before is here already, with its L still on the
  // way to last_q.
  logic                     pre_bypass;
  l1id_t                    pre_last;
  l1id_t                    pre_step;
  l1id_t                    last_next_all         [Links];
  own_t                     own_next_all          [Links];
  own_t                     pre_step_own;
  l1id_t                    held_next_all         [Links];
  block_t                   held_up_all           [Links];
  block_t                   held_down_all         [Links];

  // Every link's L and held L1ID are stepped ahead of the select, to keep
  // the adders off the path from the link number
  always_comb begin
    for (int k = 0; k < Links; k++) begin
      last_next_all[k] = l1id_next(last_q[k]);
      own_next_all[k]  = own_next(last_own_q[k], last_q[k] == '1, chip_i, SlotBits);
      held_next_all[k] = l1id_next(hold_q[k].l1id);
      held_up_all[k]   = hold_q[k].l1id[L1ID_W-1:SlotBits] + 1'b1;
      held_down_all[k] = hold_q[k].l1id[L1ID_W-1:SlotBits] - 1'b1;
    end
  end

  assign pre_bypass = release_write_q && (release_write_link_q == pre_link_i);
  assign pre_last = pre_bypass ? release_write_value_q : last_q[pre_link_i];
  assign pre_step = pre_bypass ? l1id_next(release_write_value_q) : last_next_all[pre_link_i];
  assign pre_step_own = pre_bypass ? own_next(
      release_write_own_q, release_write_value_q == '1, chip_i, SlotBits
  ) : own_next_all[pre_link_i];

  always_ff @(posedge clk_i) begin
    sel_last_q      <= pre_last;
    sel_step_q      <= pre_step;
    sel_step_own_q  <= pre_step_own;
    sel_ecr_q       <= {pre_last[L1ID_W-1-:8] + 8'd1, 24'd0};
    sel_held_next_q <= held_next_all[pre_link_i];
    sel_held_q      <= hold_q[pre_link_i].l1id;
    sel_held_ecr_q  <= {hold_q[pre_link_i].l1id[L1ID_W-1-:8] + 8'd1, 24'd0};
    sel_voting_q    <= (hold_kind_q[pre_link_i] == HOLD_VOTE);
    sel_held_up_q   <= held_up_all[pre_link_i];
    sel_held_down_q <= held_down_all[pre_link_i];
    sel_in_up_q     <= pre_l1id_i[L1ID_W-1:SlotBits] + 1'b1;
    sel_in_down_q   <= pre_l1id_i[L1ID_W-1:SlotBits] - 1'b1;
  end

  // The vote is counted for the incoming L1ID, or for the candidate of a
  // link that holds one, whose next fragment counts it again. The decision
  // stage takes the reference from the same L1ID when the vote is won.
  l1id_t cmp_key;
  l1id_t dec_key_q;

  // The blocks either side of both keys come stepped from the tag read
  // stage, to keep the carry chain off the select and its fan-out.
  assign cmp_key = sel_voting_q ? sel_held_q : cmp_l1id_i;

  seq_rel_t rel_d;

  lrb_assemble_seq_cmp #(
      .CFG(CFG)
  ) u_cmp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .l1id_i      (cmp_l1id_i),
      .tag_i       (cmp_tag_i),
      .last_i      (sel_last_q),
      .step_i      (sel_step_q),
      .ecr_i       (sel_ecr_q),
      .held_next_i (sel_held_next_q),
      .held_i      (sel_held_q),
      .held_ecr_i  (sel_held_ecr_q),
      .ref_i       (ref_q),
      .ref_up_i    (ref_up_q),
      .ref_down_i  (ref_down_q),
      .old_i       (ref_old_q),
      .old_up_i    (old_up_q),
      .old_down_i  (old_down_q),
      .prev_i      (dec_key_q),
      .prev_up_i   (prev_up_q),
      .prev_down_i (prev_down_q),
      .voted_i     (voted_q),
      .voted_up_i  (voted_up_q),
      .voted_down_i(voted_down_q),
      .rel_o       (rel_d)
  );

  // The compare stage's L1ID is the decision stage's one cycle later
  always_ff @(posedge clk_i) begin
    rel_q          <= rel_d;
    step_own_q     <= sel_step_own_q;
    // Owner and slot of E are those of E + 1 stepped back, here for an
    // incoming E + 1 that resolves a hold
    ecr_own_next_q <= own_prev(cmp_place_i, chip_i, SlotBits);
    dec_key_q      <= cmp_key;
    prev_up_q      <= sel_voting_q ? sel_held_up_q : sel_in_up_q;
    prev_down_q    <= sel_voting_q ? sel_held_down_q : sel_in_down_q;
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  // The reference moved by the decision before this one is taken from that
  // decision's L1ID, which the compare stage saw as the previous entry.
  logic       in_win;
  logic       step_win;
  logic       ecr_win;
  logic       next_win;
  logic       crossed;
  logic       ref_past;
  l1id_t      next_l1id;
  own_t       next_own;
  logic       last_win;
  logic       ref_newer;
  logic       fresh;
  logic       in_seq;
  hold_kind_e kind;
  entry_t     held;
  logic       enter_win;
  logic       recount_win;
  logic       recount;
  mask_t      winners;
  mask_t      vote_lapse;
  mask_t      cand;
  logic       set_last;
  logic       set_mark;
  l1id_t      new_last;
  own_t       new_last_own;
  logic       set_ref;
  logic       ref_cand;
  logic       take_vote;
  logic       acquire;
  logic       withdraw;
  hold_kind_e new_kind;
  logic       write_hold;
  logic       hold_back;
  entry_t     hold_entry;
  entry_t     target;
  entry_t     op;
  link_t      link;
  mask_t      shared_q;
  logic       lone_now;

  assign op   = dec_entry_i;
  assign link = dec_link_i;
  assign held = hold_q[link];

  // The decision's link also comes one-hot from the compare stage. The
  // per-link states on the way to the vote and to every link's hold kind
  // are picked with it, without a decoder and its fan-out.
  mask_t                          link_hot_q;
  logic  [$bits(hold_kind_e)-1:0] kind_bits;
  logic                           link_first;
  logic                           link_enabled;
  l1id_t                          held_l1id;
  own_t                           held_place;
  l1id_t                          ecr_held;
  own_t                           ecr_own_held;

  always_ff @(posedge clk_i) begin
    link_hot_q <= mask_t'(1) << cmp_link_i;
  end

  // A fragment sent by its hold time-out while no other link held its L1ID.
  // Whether one did is known a cycle after the send, two before the decision.
  assign lone_now = dec_valid_i && !dec_seq_i && op.lone && ((shared_q & link_hot_q) == '0);
  assign lone_o   = lone_now;

  always_comb begin
    kind_bits  = '0;
    held_l1id  = '0;
    held_place = '0;
    for (int k = 0; k < int'(Links); k++) begin
      kind_bits  = kind_bits | ({$bits(hold_kind_e) {link_hot_q[k]}} & hold_kind_q[k]);
      held_l1id  = held_l1id | ({L1ID_W{link_hot_q[k]}} & hold_q[k].l1id);
      held_place = held_place | ({$bits(own_t) {link_hot_q[k]}} & hold_q[k].place);
    end
  end

  // A candidate judged again has E + 1, its link's next fragment, in the hold
  // register. E and its owner and slot are stepped back from that register
  // as the decision sees it, because the link's previous decision wrote it
  // only a few cycles ago.
  assign ecr_held     = l1id_sub(held_l1id, l1id_t'(1));
  assign ecr_own_held = own_prev(held_place, chip_i, SlotBits);

  assign kind         = hold_kind_e'(kind_bits);
  assign link_first   = |(first_q & link_hot_q);
  assign link_enabled = |(link_en_i & link_hot_q);

  // Across an ECR the window also covers the reference before it, so the
  // links still behind the ECR keep their own window.
  logic old_win;
  logic old_step_win;
  logic old_last_win;
  logic old_tag_win;
  logic old_ecr_win;
  logic tag_win;

  always_comb begin
    if (ref_set_q && ref_cross_q) begin
      old_win      = rel_q.in_window;
      old_step_win = rel_q.step_window;
      old_last_win = rel_q.last_window;
      old_tag_win  = rel_q.tag_window;
      old_ecr_win  = rel_q.ecr_window;
    end else begin
      old_win      = ref_old_valid_q && rel_q.in_window_old;
      old_step_win = ref_old_valid_q && rel_q.step_window_old;
      old_last_win = ref_old_valid_q && rel_q.last_window_old;
      old_tag_win  = ref_old_valid_q && rel_q.tag_window_old;
      old_ecr_win  = ref_old_valid_q && rel_q.ecr_window_old;
    end
  end

  assign in_win   = (ref_set_q ? rel_q.in_window_prev : rel_q.in_window) || old_win ||
      (ref_set_q ? rel_q.ecr_start_prev : rel_q.ecr_start);
  assign step_win = (ref_set_q ? rel_q.step_window_prev : rel_q.step_window) || old_step_win;
  assign last_win = (ref_set_q ? rel_q.last_window_prev : rel_q.last_window) || old_last_win;
  assign ref_newer = ref_set_q ? rel_q.ref_newer_prev : rel_q.ref_newer;
  assign ecr_win = (ref_set_q ? rel_q.ecr_window_prev : rel_q.ecr_window) || old_ecr_win ||
      (ref_set_q ? rel_q.ecr_ecr_start_prev : rel_q.ecr_ecr_start);
  assign ref_past = ref_set_q ? rel_q.ref_past_prev : rel_q.ref_past;

  // Next L1ID of the link for a fragment judged without a vote
  assign crossed = (kind == HOLD_NEXT) && rel_q.held_ecr_next;
  assign next_l1id = crossed ? ecr_held : rel_q.step;
  assign next_own = crossed ? ecr_own_held : step_own_q;
  assign next_win = crossed ? ecr_win : step_win;
  assign tag_win = (ref_set_q ? rel_q.tag_window_prev : rel_q.tag_window) || old_tag_win ||
      (ref_set_q ? rel_q.tag_ecr_start_prev : rel_q.tag_ecr_start);
  assign fresh = link_first || !ref_valid_q || !last_win;
  // Until the first vote after a reset sets the reference, only a fragment
  // judged without a vote is placed at once.
  assign in_seq   = (!first_q[link] && (rel_q.next || rel_q.ecr)) ||
      (fresh && ref_valid_q && in_win) || (op.novote && !ref_valid_q);

  always_comb begin
    act_o        = ACT_SLOT;
    evmm_o       = 1'b0;
    park_o       = 1'b0;
    park_ready_o = 1'b0;
    park_vote_o  = 1'b0;
    park_entry_o = op;
    target       = held;
    target.seq   = 1'b0;
    set_last     = 1'b0;
    set_mark     = 1'b0;
    new_last     = op.l1id;
    new_last_own = op.place;
    ref_cand     = dec_valid_i && op.refcand;
    take_vote    = 1'b0;
    recount      = 1'b0;
    acquire      = 1'b0;
    withdraw     = 1'b0;
    new_kind     = kind;
    write_hold   = 1'b0;
    hold_back    = 1'b0;
    hold_entry   = op;

    if (dec_valid_i && op.drop) begin
      act_o = ACT_DROP;
    end else if (dec_valid_i && dec_seq_i) begin
      case (kind)
        HOLD_BACK: begin
          // A fragment held behind L goes to L + 1 only when the link's next
          // fragment is newer than L + 1. Otherwise the link replayed or
          // restarted behind L, and placing it would shift the link.
          act_o = ACT_RESOLVE;
          if (rel_q.ahead) begin
            if (rel_q.ecr_next) begin
              target.l1id  = rel_q.ecr_first;
              target.place = ecr_own_next_q;
            end
            set_last     = 1'b1;
            new_last     = target.l1id;
            new_last_own = target.place;
          end else begin
            target.drop = 1'b1;
          end
        end
        HOLD_AHEAD, HOLD_TAKEN, HOLD_LAPSED: begin
          // A held fragment is placed before the next one is judged
          act_o = ACT_RESOLVE;
          if (kind == HOLD_LAPSED) begin
            // Judged again, without a vote, before the next one
            target.seq    = 1'b1;
            target.novote = 1'b1;
            target.lapsed = 1'b1;
          end else if (kind == HOLD_TAKEN || rel_q.held_next) begin
            target.l1id = held.l1id;
          end else if (rel_q.skip2) begin
            target.l1id = rel_q.step;
            target.place = step_own_q;
            target.desc.err.evmm = 1'b1;
          end else if (rel_q.ecr_next) begin
            target.l1id = rel_q.ecr_first;
            target.place = ecr_own_next_q;
            target.desc.err.evmm = 1'b1;
          end else begin
            target.desc.err.evmm = 1'b1;
            set_mark = 1'b1;
          end
          set_last = (kind != HOLD_LAPSED);
          new_last = target.l1id;
          new_last_own = target.place;
        end
        HOLD_VOTE: begin
          if (rel_q.held_same) begin
            // A copy of the candidate, which stays
            act_o = ACT_DUP;
          end else if (rel_q.held_next || rel_q.held_ecr || !ref_valid_q) begin
            // The link follows its own candidate, or there is no reference
            // yet to judge it by, so it waits for the vote. Its candidate is
            // counted again, as an enable change may have made it a majority.
            act_o   = ACT_BLOCK;
            recount = 1'b1;
            acquire = recount_win;
          end else begin
            // The candidate is judged again without a vote. It is stale
            // unless the next fragment is newer than L + 1, and a stale one
            // must not take L + 1 from the undamaged fragment behind it.
            act_o         = ACT_RESOLVE;
            withdraw      = 1'b1;
            target.seq    = 1'b1;
            target.novote = 1'b1;
            target.drop   = !fresh && !rel_q.ahead;
          end
        end
        default: begin
          if (in_seq) begin
            set_last = 1'b1;
            ref_cand = 1'b1;
          end else if (!ref_valid_q || !in_win) begin
            // Only an enabled link votes. An L1ID behind the reference votes
            // too, because after 128 ECRs without a fragment a new L1ID
            // compares older than the reference.
            if (!op.novote && (kind == HOLD_NONE) && link_enabled) begin
              take_vote = 1'b1;
              if (enter_win) begin
                acquire  = 1'b1;
                set_last = 1'b1;
              end else begin
                act_o = ACT_VOTE;
              end
            end else if (next_win && !fresh && !op.lapsed) begin
              // The L of a fresh link is stale and is never stepped. A lapsed
              // candidate is never stepped either, because nothing shows
              // that the link lost L + 1.
              act_o    = ACT_STEP;
              target   = op;
              target.seq = 1'b0;
              target.l1id = next_l1id;
              target.place = next_own;
              target.desc.err.evmm = 1'b1;
              set_last = 1'b1;
              new_last = next_l1id;
              new_last_own = next_own;
            end else begin
              act_o = ACT_DROP;
            end
          end else if (rel_q.ahead) begin
            if (op.novote || (kind != HOLD_NONE)) begin
              evmm_o   = 1'b1;
              set_last = 1'b1;
              set_mark = 1'b1;
            end else begin
              act_o = ACT_HOLD;
            end
          end else if (rel_q.same) begin
            act_o = ACT_DUP;
          end else if (!mark_q[link]) begin
            // A link never steps back, so an L1ID behind L is damage. It is
            // held with L + 1 as its place.
            if (!next_win || op.lapsed) begin
              act_o = ACT_DROP;
            end else if (op.novote || (kind != HOLD_NONE)) begin
              act_o    = ACT_STEP;
              target   = op;
              target.seq = 1'b0;
              target.l1id = next_l1id;
              target.place = next_own;
              target.desc.err.evmm = 1'b1;
              set_last = 1'b1;
              new_last = next_l1id;
              new_last_own = next_own;
            end else begin
              act_o                    = ACT_HOLD;
              hold_back                = 1'b1;
              hold_entry.l1id          = rel_q.step;
              hold_entry.place         = step_own_q;
              hold_entry.desc.err.evmm = 1'b1;
            end
          end
        end
      endcase
    end else if (lone_now && !op.place.owner && ref_newer) begin
      // The slot is another chip's. An L1ID that G has not reached has no
      // open slot there.
      act_o = ACT_DROP;
    end

    // Parking by this decision
    case (act_o)
      ACT_RESOLVE, ACT_STEP: begin
        park_o       = 1'b1;
        park_ready_o = 1'b1;
        park_entry_o = target;
      end
      ACT_BLOCK: begin
        park_o      = 1'b1;
        park_vote_o = 1'b1;
      end
      ACT_SLOT: begin
        if (dec_valid_i && dec_wait_i) begin
          park_o = 1'b1;
          park_entry_o.seq = 1'b0;
          park_entry_o.novote = 1'b0;
          park_entry_o.refcand = ref_cand;
          park_entry_o.desc.err.evmm = op.desc.err.evmm | evmm_o;
        end else if (dec_valid_i && (kind == HOLD_NEXT)) begin
          park_o       = 1'b1;
          park_ready_o = 1'b1;
          park_entry_o = held;
        end
      end
      ACT_DROP, ACT_DUP: begin
        if (kind == HOLD_NEXT) begin
          park_o       = 1'b1;
          park_ready_o = 1'b1;
          park_entry_o = held;
        end
      end
      default: ;
    endcase

    // Hold register
    case (act_o)
      ACT_HOLD: begin
        write_hold = 1'b1;
        new_kind   = hold_back ? HOLD_BACK : HOLD_AHEAD;
      end
      ACT_VOTE: begin
        write_hold = 1'b1;
        new_kind   = HOLD_VOTE;
      end
      ACT_RESOLVE: begin
        write_hold = 1'b1;
        new_kind   = HOLD_NEXT;
      end
      ACT_SLOT, ACT_DROP, ACT_DUP: begin
        if (dec_valid_i && (kind == HOLD_NEXT) && !(act_o == ACT_SLOT && dec_wait_i)) begin
          new_kind = HOLD_NONE;
        end
      end
      default: ;
    endcase

    // L follows a fragment sent by its hold time-out unless it was dropped
    if (dec_valid_i && !dec_seq_i && op.timed && (act_o == ACT_SLOT) && !dec_wait_i &&
        !dec_lone_drop_i) begin
      set_last = 1'b1;
    end
  end

  // A released tag outside the window is free for an L1ID inside it. A
  // vote moves the window to the voted L1ID, where no other tag of its slot
  // lies.
  assign acquire_o = acquire;
  assign tag_free_o = in_win && !tag_win;

  // A slot released at the latest vote keeps a tag that lies in that vote's
  // window, so a copy of an event already emitted near the voted L1ID stays
  // late. The decision right after the vote compares with the vote's L1ID.
  assign tag_voted_o = acquired_q ? rel_q.tag_window_prev : rel_q.tag_window_voted;

  // The reference moves only with a fragment placed in sequence, so it stays
  // among the open events and the window covers all of them.
  // A placement that another chip owns moves the reference as if it were
  // placed here.
  assign set_ref = ref_cand && (act_o == ACT_SLOT) && (dec_placed_i || dec_foreign_i) &&
      (!ref_valid_q || ref_newer);

  // ==========================================================================
  // Releases of held fragments
  // ==========================================================================

  // An open slot holding a held L1ID at three quarters of its timeout lets
  // that fragment go at its own L1ID. Taken and lapsed candidates of idle
  // links go the same way.
  mask_t aged_match;
  mask_t joint_match;
  logic  joint_q;
  l1id_t joint_l1id_q;
  mask_t ready;
  mask_t offer_mask;
  logic  rel_found;
  link_t rel_link;
  mask_t timed_q;
  mask_t late_q;
  mask_t matched_q;
  mask_t others_enabled;
  link_t joint_link_q;
  logic  short_q;
  logic  aged_now;
  l1id_t aged_l1id;
  mask_t aged_hold_q;
  mask_t probe_q;
  mask_t probe_ready;
  mask_t probe_taken;
  mask_t held_back;
  logic  probe_found;
  link_t probe_link;

  // With TIMEOUT at most the slot count an open slot lets its held fragments
  // go at once, not at the sweep's visit, which can come after the slot is
  // overdue. It does so when it opens, and when a fragment of its L1ID is
  // held while it is open. A fragment held behind L waits for L + 1, whose
  // slot the decision has not read, so that slot is looked up by an aged
  // visit of its own.
  assign aged_now  = aged_valid_i || (short_q && dec_opened_i);
  assign aged_l1id = aged_valid_i ? aged_tag_i : op.l1id;

  always_comb begin
    aged_match = '0;
    ready      = '0;
    for (int k = 0; k < int'(Links); k++) begin
      aged_match[k] = aged_now && (hold_kind_q[k] inside {HOLD_AHEAD, HOLD_BACK}) &&
          (hold_q[k].l1id == aged_l1id);
      joint_match[k] = joint_q && (hold_kind_q[k] == HOLD_AHEAD) &&
          (hold_q[k].l1id == joint_l1id_q);
      ready[k] = (release_q[k] && (hold_kind_q[k] inside {HOLD_AHEAD, HOLD_BACK})) ||
          (hold_kind_q[k] inside {HOLD_TAKEN, HOLD_LAPSED});
      others_enabled[k] = ((link_en_i & ~(mask_t'(1) << k)) != '0);
    end
    offer_mask = '0;
    if (offer_valid_i) offer_mask[offer_link_i] = 1'b1;
    ready = ready & ~busy_i & ~offer_mask;
    if (dec_valid_i) ready[link] = 1'b0;
    rel_found = 1'b0;
    rel_link  = '0;
    for (int k = int'(Links) - 1; k >= 0; k--) begin
      if (ready[k]) begin
        rel_found = 1'b1;
        rel_link  = link_t'(k);
      end
    end
  end

  assign rel_valid_o = rel_found;
  assign rel_link_o  = rel_link;

  // Look-ups of L + 1, lowest link first
  always_comb begin
    foreach (hold_kind_q[k]) held_back[k] = (hold_kind_q[k] == HOLD_BACK);
    probe_ready = short_q ? (probe_q & held_back) : '0;
    probe_found = 1'b0;
    probe_link  = '0;
    for (int k = int'(Links) - 1; k >= 0; k--) begin
      if (probe_ready[k]) begin
        probe_found = 1'b1;
        probe_link  = link_t'(k);
      end
    end
  end

  always_comb begin
    probe_taken = '0;
    if (probe_take_i) probe_taken[probe_link] = 1'b1;
  end

  assign probe_valid_o = probe_found;
  assign probe_slot_o  = slot_t'(hold_q[probe_link].place.slot);

  // A fragment sent by its hold time-out goes alone unless an open slot or a
  // joint release has let it go, or no other link is enabled. A joint
  // release pulses in the cycle after the first fragment is sent, where a
  // link that is due itself can already be taken, so it is looked at
  // directly.
  always_comb begin
    rel_entry_o = hold_q[rel_link];
    rel_entry_o.timed = timed_q[rel_link] && (hold_kind_q[rel_link] == HOLD_AHEAD);
    rel_entry_o.seq = (hold_kind_q[rel_link] == HOLD_LAPSED);
    rel_entry_o.novote = (hold_kind_q[rel_link] == HOLD_LAPSED);
    rel_entry_o.drop = release_drop_q[rel_link] && (hold_kind_q[rel_link] == HOLD_BACK);
    rel_entry_o.refcand = 1'b0;
    rel_entry_o.lapsed = (hold_kind_q[rel_link] == HOLD_LAPSED);

    rel_entry_o.lone = rel_entry_o.timed && !matched_q[rel_link] && !joint_match[rel_link] &&
        others_enabled[rel_link];
  end

  // ==========================================================================
  // State update
  // ==========================================================================

  mask_t wake;
  mask_t enabled_rise;
  mask_t held_ahead;
  mask_t hold_aged;
  mask_t back_due;
  mask_t back_due_q;
  mask_t ahead_due;
  mask_t ahead_due_q;
  mask_t moved_q;
  mask_t late_start;

  // A fragment held behind L is dropped after the timeout if nothing follows
  // it, unless an open slot holding L + 1 has aged first. One held ahead of
  // L + 1 is placed at its own L1ID after the timeout, or after a second
  // timeout when G has passed L. The age restarts for the second one, because
  // twice the timeout does not fit the stamp width.
  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      hold_aged[k] = age_due(hold_age_q[k], timeout_i);
      back_due[k] = (hold_kind_q[k] == HOLD_BACK) && hold_aged[k];
      ahead_due[k] = (hold_kind_q[k] == HOLD_AHEAD) && hold_aged[k] && (!moved_q[k] || late_q[k]);
      late_start[k] = (hold_kind_q[k] == HOLD_AHEAD) && hold_aged[k] && moved_q[k] &&
          !late_q[k] && !ahead_due_q[k] && !release_q[k];
    end
  end

  assign enabled_rise = link_en_i & ~link_en_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (last_q[k]) begin
        last_q[k]      <= '0;
        last_own_q[k]  <= '0;
        hold_kind_q[k] <= HOLD_NONE;
      end
      first_q         <= '1;
      mark_q          <= '0;
      last_write_q    <= 1'b0;
      release_write_q <= 1'b0;
      link_en_q       <= '0;
      release_q       <= '0;
      release_drop_q  <= '0;
      ref_q           <= '0;
      ref_up_q        <= block_t'(1);
      ref_down_q      <= '1;
      old_up_q        <= block_t'(1);
      old_down_q      <= '1;
      ref_valid_q     <= 1'b0;
      ref_set_q       <= 1'b0;
      ref_cross_q     <= 1'b0;
      ref_old_q       <= '0;
      ref_old_valid_q <= 1'b0;
      voted_q         <= '0;
      voted_up_q      <= block_t'(1);
      voted_down_q    <= '1;
      acquired_q      <= 1'b0;
      back_due_q      <= '0;
      ahead_due_q     <= '0;
      timed_q         <= '0;
      moved_q         <= '0;
      late_q          <= '0;
      matched_q       <= '0;
      joint_q         <= 1'b0;
      joint_l1id_q    <= '0;
      joint_link_q    <= '0;
      shared_q        <= '0;
      short_q         <= 1'b0;
      aged_hold_q     <= '0;
      probe_q         <= '0;
      wake            <= '0;
    end else begin
      link_en_q   <= link_en_i;
      back_due_q  <= back_due & ~(write_hold ? (mask_t'(1) << link) : '0);
      ahead_due_q <= ahead_due & ~(write_hold ? (mask_t'(1) << link) : '0);

      // A hold starts with G against L. Any later move of G, seen a cycle
      // after its decision, puts the hold time-out of every link off to the
      // late phase, unless the first one is already due.
      for (int k = 0; k < int'(Links); k++) begin
        if (write_hold && link_hot_q[k]) begin
          moved_q[k] <= ref_past;
          late_q[k]  <= 1'b0;
        end else begin
          if (ref_set_q) moved_q[k] <= 1'b1;
          if (late_start[k]) late_q[k] <= 1'b1;
        end
      end
      matched_q <= (matched_q | aged_match | aged_hold_q | joint_match) &
          ~(write_hold ? (mask_t'(1) << link) : '0);

      // A held fragment sent at its hold time-out takes every other link's
      // fragment held at the same L1ID with it
      joint_q <= rel_take_i && (hold_kind_q[rel_link] == HOLD_AHEAD) && timed_q[rel_link];
      joint_l1id_q <= hold_q[rel_link].l1id;
      joint_link_q <= rel_link;
      if (joint_q) shared_q[joint_link_q] <= (joint_match != '0);
      short_q <= (timeout_i <= STAMP_W'(Slots));
      aged_hold_q <= (short_q && dec_open_match_i && write_hold && (new_kind == HOLD_AHEAD)) ?
          link_hot_q : '0;
      probe_q <= (probe_q & held_back & ~probe_taken) |
          ((short_q && write_hold && (new_kind == HOLD_BACK) && hold_entry.place.owner) ?
          link_hot_q : '0);
      ref_set_q <= set_ref || acquire;
      acquired_q <= acquire;
      ref_cross_q <= set_ref && !acquire && ref_valid_q &&
          (op.l1id[L1ID_W-1-:8] != ref_q[L1ID_W-1-:8]);
      wake <= '0;

      // L of the decision before. It is written a cycle late because set_last
      // is too late to reach every link's L in its own cycle. The link's next
      // fragment reads L two cycles after its decision at the earliest.
      last_write_q <= set_last;
      if (last_write_q) begin
        last_q[last_write_link_q] <= last_write_value_q;
        last_own_q[last_write_link_q] <= last_write_own_q;
        mark_q[last_write_link_q] <= last_write_mark_q;
        if (last_write_first_q) first_q[last_write_link_q] <= 1'b0;
      end
      release_write_q <= rel_take_i && (hold_kind_q[rel_link] != HOLD_LAPSED) &&
          !rel_entry_o.drop && !rel_entry_o.timed;
      if (release_write_q) begin
        last_q[release_write_link_q] <= release_write_value_q;
        last_own_q[release_write_link_q] <= release_write_own_q;
        mark_q[release_write_link_q] <= 1'b0;
        if (release_write_first_q) first_q[release_write_link_q] <= 1'b0;
      end

      // Decision of this cycle
      if (set_ref || acquire) begin
        ref_q       <= dec_key_q;
        ref_up_q    <= prev_up_q;
        ref_down_q  <= prev_down_q;
        ref_valid_q <= 1'b1;
      end
      if (acquire) begin
        ref_old_valid_q <= 1'b0;
        voted_q         <= dec_key_q;
        voted_up_q      <= prev_up_q;
        voted_down_q    <= prev_down_q;
      end else if (set_ref && ref_valid_q && (op.l1id[L1ID_W-1-:8] != ref_q[L1ID_W-1-:8])) begin
        ref_old_q       <= ref_q;
        old_up_q        <= ref_up_q;
        old_down_q      <= ref_down_q;
        ref_old_valid_q <= 1'b1;
      end
      for (int k = 0; k < int'(Links); k++) begin
        if (link_hot_q[k] && (write_hold || (new_kind != kind))) hold_kind_q[k] <= new_kind;
      end
      release_q <= (release_q | aged_match | aged_hold_q | back_due_q | ahead_due_q | joint_match) &
          held_ahead &
          ~(rel_take_i ? (mask_t'(1) << rel_link) : '0);
      timed_q <= (timed_q | ahead_due_q) & held_ahead &
          ~({Links{rel_take_i}} & (mask_t'(1) << rel_link));
      release_drop_q <= (release_drop_q | (back_due_q & ~release_q)) & ~aged_match & held_ahead &
          ~({Links{rel_take_i}} & (mask_t'(1) << rel_link));

      // Every candidate near the winning L1ID is taken. The others lapse
      // with the vote, as do candidates that grew too old, and are judged
      // again without a vote. A link whose decision of this cycle judges its
      // candidate again is left to it. A fragment waiting for the vote is
      // sent again after an enable change, to count its vote again.
      for (int k = 0; k < int'(Links); k++) begin
        if (cand[k] && (acquire || vote_lapse[k]) && !(withdraw && link_hot_q[k])) begin
          hold_kind_q[k] <= (acquire && winners[k]) ? HOLD_TAKEN : HOLD_LAPSED;
          wake[k]        <= 1'b1;
        end
        if (cand[k] && (link_en_i != link_en_q)) begin
          wake[k] <= 1'b1;
        end
      end

      // Release of a held fragment, whose L is written a cycle later
      if (rel_take_i) begin
        hold_kind_q[rel_link] <= HOLD_NONE;
      end

      // A link enabled again takes its next fragment in the window as in
      // sequence, whatever it placed in this cycle
      for (int k = 0; k < int'(Links); k++) begin
        if (enabled_rise[k]) first_q[k] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Vote
  // ==========================================================================

  lrb_assemble_vote #(
      .CFG(CFG)
  ) u_vote (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_en_next_i(link_en_next_i),
      .timeout_i     (timeout_i),
      .pre_link_i    (pre_link_i),
      .pre_l1id_i    (pre_l1id_i),
      .cmp_key_i     (cmp_key),
      .cmp_voting_i  (sel_voting_q),
      .cmp_link_i    (cmp_link_i),
      .dec_link_i    (link),
      .dec_key_i     (dec_key_q),
      .dec_up_i      (prev_up_q),
      .dec_down_i    (prev_down_q),
      .enter_win_o   (enter_win),
      .recount_win_o (recount_win),
      .recount_i     (recount),
      .enter_i       (take_vote),
      .withdraw_i    (withdraw),
      .acquire_i     (acquire),
      .winners_o     (winners),
      .lapse_o       (vote_lapse),
      .cand_o        (cand)
  );

  // Writes of L on their way. A link enabled in the cycle of its decision
  // stays fresh.
  always_ff @(posedge clk_i) begin
    last_write_link_q <= link;
    last_write_value_q <= new_last;
    last_write_own_q <= new_last_own;
    last_write_mark_q <= set_mark;
    last_write_first_q <= !enabled_rise[link];
    release_write_link_q <= rel_link;
    release_write_value_q <= hold_q[rel_link].l1id;
    release_write_own_q <= hold_q[rel_link].place;
    release_write_first_q <= !enabled_rise[rel_link];
  end

  always_ff @(posedge clk_i) begin
    if (write_hold) begin
      hold_q[link] <= hold_entry;
    end
  end

  // Cycles since each link's fragment was held, or since its late phase
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < int'(Links); k++) begin
      if ((write_hold && link_hot_q[k]) || late_start[k]) begin
        hold_age_q[k] <= stamp_t'(1);
      end else begin
        hold_age_q[k] <= age_next(hold_age_q[k]);
      end
    end
  end

  assign wake_o = wake;

  always_comb begin
    foreach (hold_kind_q[k]) held_ahead[k] = (hold_kind_q[k] inside {HOLD_AHEAD, HOLD_BACK});
  end

  assign hold_ahead_o = (held_ahead != '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef SYNTHESIS
  logic unused_pre;
  assign unused_pre = pre_valid_i;
`else
  logic cmp_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= pre_valid_i;
    end
  end

  a_early_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmp_valid_q |-> (sel_last_q == last_q[cmp_link_i]) &&
      (sel_step_q == sel_last_q + 1'b1) && ((hold_kind_q[cmp_link_i] == HOLD_NONE) ||
         ((sel_held_next_q == hold_q[cmp_link_i].l1id + 1'b1) &&
          (sel_held_q == hold_q[cmp_link_i].l1id))))
  else $error("lrb_assemble_seq: L of link %0d changed under its own fragment", cmp_link_i);

  a_blocks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (ref_up_q == ref_q[L1ID_W-1:SlotBits] + 1'b1) &&
      (ref_down_q == ref_q[L1ID_W-1:SlotBits] - 1'b1) &&
      (old_up_q == ref_old_q[L1ID_W-1:SlotBits] + 1'b1) &&
      (old_down_q == ref_old_q[L1ID_W-1:SlotBits] - 1'b1) &&
      (voted_up_q == voted_q[L1ID_W-1:SlotBits] + 1'b1) &&
      (voted_down_q == voted_q[L1ID_W-1:SlotBits] - 1'b1) &&
      (!$past(
      rst_ni
  ) || ((prev_up_q == dec_key_q[L1ID_W-1:SlotBits] + 1'b1) &&
        (prev_down_q == dec_key_q[L1ID_W-1:SlotBits] - 1'b1))))
  else $error("lrb_assemble_seq: stepped blocks out of step with the reference");

  mask_t voting;

  always_comb begin
    foreach (hold_kind_q[k]) voting[k] = (hold_kind_q[k] == HOLD_VOTE);
  end

  a_link_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i |-> (link_hot_q == (mask_t'(1) << link)))
  else $error("lrb_assemble_seq: one-hot link %b differs from link %0d", link_hot_q, link);

  a_vote_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_vote |-> (dec_key_q == op.l1id))
  else $error("lrb_assemble_seq: link %0d enters %08h counted as %08h", link, op.l1id, dec_key_q);

  a_vote_mirror :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cand == voting)
  else $error("lrb_assemble_seq: candidates %b, links holding a vote %b", cand, voting);

  logic vote_held_ok;

  always_comb begin
    vote_held_ok = 1'b1;
    foreach (hold_q[k]) begin
      if (cand[k] && (u_vote.l1id_q[k] != hold_q[k].l1id)) vote_held_ok = 1'b0;
    end
  end

  a_vote_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vote_held_ok)
  else $error("lrb_assemble_seq: a candidate's L1ID differs from its held fragment");

  // L as the links see it, with the write still on its way, for the testbench
  /* verilator lint_off UNUSED */
  l1id_t last_now[Links];
  /* verilator lint_on UNUSED */

  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      if (release_write_q && (release_write_link_q == link_t'(k))) begin
        last_now[k] = release_write_value_q;
      end else if (last_write_q && (last_write_link_q == link_t'(k))) begin
        last_now[k] = last_write_value_q;
      end else begin
        last_now[k] = last_q[k];
      end
    end
  end

  a_last_write_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_write_q |-> (!dec_valid_i || (link != last_write_link_q)) &&
      (!pre_valid_i || (pre_link_i != last_write_link_q)))
  else $error("lrb_assemble_seq: link %0d read its L before the write", last_write_link_q);

  a_release_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rel_take_i |-> !busy_i[rel_link])
  else $error("lrb_assemble_seq: held fragment of busy link %0d sent", rel_link);

  a_lapsed_no_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i && dec_seq_i && op.lapsed |-> (act_o != ACT_STEP))
  else $error("lrb_assemble_seq: lapsed candidate of link %0d stepped to L + 1", link);

  a_timed_release :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_take_i && timed_q[rel_link] |-> (hold_kind_q[rel_link] == HOLD_AHEAD) &&
      hold_aged[rel_link])
  else $error("lrb_assemble_seq: link %0d sent at its hold time-out too early", rel_link);

  // Cycles since each hold decision, and TIMEOUT unchanged since it
  int unsigned hold_span_q         [Links];
  mask_t       hold_timeout_kept_q;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < int'(Links); k++) begin
      if (write_hold && link_hot_q[k]) begin
        hold_span_q[k]         <= 1;
        hold_timeout_kept_q[k] <= 1'b1;
      end else begin
        hold_span_q[k] <= hold_span_q[k] + 1;
        if (timeout_i != $past(timeout_i)) hold_timeout_kept_q[k] <= 1'b0;
      end
    end
  end

  a_late_moved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (late_q & ~moved_q) == '0)
  else $error("lrb_assemble_seq: late phase %b without a move of G %b", late_q, moved_q);

  a_late_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_take_i && timed_q[rel_link] && late_q[rel_link] && hold_timeout_kept_q[rel_link] |->
      (hold_span_q[rel_link] >= 2 * int'(timeout_i)))
  else
    $error(
        "lrb_assemble_seq: link %0d sent at its late hold time-out %0d cycles after its hold",
        rel_link,
        hold_span_q[rel_link]
    );

  a_lone_timed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rel_valid_o && rel_entry_o.lone |-> rel_entry_o.timed && (hold_kind_q[rel_link] == HOLD_AHEAD))
  else $error("lrb_assemble_seq: link %0d sent alone without a hold time-out", rel_link);

  a_shared_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_valid_i && !dec_seq_i && op.timed |-> !(joint_q && (joint_link_q == link)))
  else $error("lrb_assemble_seq: link %0d decided before its joint release was seen", link);

  a_probe_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_valid_o |-> short_q && (hold_kind_q[probe_link] == HOLD_BACK) &&
      hold_q[probe_link].place.owner)
  else
    $error("lrb_assemble_seq: look-up for link %0d without a fragment held behind L", probe_link);

  a_back_drop_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_drop_q[rel_link] && rel_valid_o |-> (hold_kind_q[rel_link] == HOLD_BACK))
  else $error("lrb_assemble_seq: time-out drop of link %0d without a fragment behind L", rel_link);

`endif

endmodule

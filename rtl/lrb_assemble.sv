// ============================================================================
// lrb_assemble.sv
// Event slot pipeline, close queue and descriptors
// ============================================================================

module lrb_assemble
  import lrb_pkg::*;
  import lrb_assemble_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type commit_t = lrb_pkg::frag_commit_t,
    parameter type chain_t = lrb_pkg::chain_t,
    parameter type tclose_t = lrb_pkg::tclose_t,
    parameter type close_t = lrb_pkg::close_t,
    parameter type desc_t = lrb_pkg::desc_t,
    parameter type rpt_t = lrb_pkg::asm_rpt_t
) (
    input logic  clk_i,
    input logic  rst_ni,
    input chip_t chip_i = CHIP_SINGLE,

    // Fragment commits from the page writer
    input  logic                    commit_valid_i,
    output logic                    commit_ready_o,
    input  commit_t                 commit_i,
    output logic    [CFG.links-1:0] commit_block_o,
    output logic    [CFG.links-1:0] hold_due_o,
    // Links whose tail the page writer may take, low where none is present
    input  logic    [CFG.links-1:0] commit_wait_i = '0,

    // Chains of dropped fragments
    output logic   free_valid_o,
    input  logic   free_ready_i,
    output chain_t free_o,

    // Close requests from the timeout sweep
    input  logic    tclose_valid_i,
    output logic    tclose_ready_o,
    input  tclose_t tclose_i,

    // Slot state for the timeout sweep and the page reserve
    output logic                 open_valid_o,
    output logic [   SLOT_W-1:0] open_slot_o,
    output logic [CFG.slots-1:0] slot_open_o,
    output logic [CFG.slots-1:0] slot_cover_o,
    output logic                 oldest_valid_o,
    output logic [   SLOT_W-1:0] oldest_slot_o,
    output logic [   L1ID_W-1:0] oldest_l1id_o,

    // Closed slots to the record builder
    output logic   close_valid_o,
    input  logic   close_ready_i,
    output close_t close_o,

    input  logic                  desc_rd_i,
    input  logic  [   SLOT_W-1:0] desc_slot_i,
    output desc_t [CFG.links-1:0] desc_o,

    input  logic              release_valid_i,
    output logic              release_ready_o,
    input  logic [SLOT_W-1:0] release_slot_i,

    input  logic     [CFG.links-1:0] link_en_i,
    input  logic     [  STAMP_W-1:0] timeout_i,
    output logic     [     SLOT_W:0] slots_used_o,
    output asm_evt_t [CFG.links-1:0] evt_o,
    output rpt_t                     rpt_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned LinkBits = (Links > 1) ? $clog2(Links) : 1;
  localparam int unsigned FreeDepth = (2 * Links > 8) ? 2 * Links : 8;
  localparam int unsigned FreeCountBits = $clog2(FreeDepth + 1);
  localparam int unsigned CloseCountBits = $clog2(Slots + 1);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [LinkBits-1:0] link_t;
  typedef logic [Links-1:0] mask_t;
  typedef logic [L1ID_W-1:0] l1id_t;

  typedef struct packed {
    op_kind_e  kind;
    logic      tout;
    logic      seq;
    logic      novote;
    logic      drop;
    logic      refcand;
    logic      lapsed;
    logic      timed;
    logic      lone;
    link_t     link;
    slot_t     slot;
    l1id_t     l1id;
    own_t      place;
    desc_t     desc;
    l1id_t     own;
    rx_check_t check;
  } op_t;

  // A fragment and how it is still to be judged
  typedef struct packed {
    l1id_t     l1id;
    own_t      place;
    desc_t     desc;
    l1id_t     own;
    rx_check_t check;
    logic      seq;
    logic      novote;
    logic      drop;
    logic      refcand;
    logic      lapsed;
    logic      timed;
    logic      lone;
  } entry_t;

  // Results of a decision, applied one cycle later
  typedef struct packed {
    logic      valid;
    link_t     link;
    slot_t     slot;
    l1id_t     l1id;
    desc_t     desc;
    logic      tag_write;
    logic      stamp;
    logic      placed;
    logic      set_ptr;
    logic      set_newest;
    logic      close_push;
    close_t    close;
    logic      free_push;
    asm_evt_t  evt;
    l1id_t     own;
    rx_check_t check;
  } wb_t;

  typedef struct packed {
    logic  tag_write;
    slot_t slot;
    l1id_t l1id;
  } tag_hist_t;

  logic  active_q;
  chip_t chip_q;

  // The chip value is static outside reset. It is taken into a local
  // register to keep the register file's wiring off the compare paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      chip_q   <= CHIP_SINGLE;
    end else begin
      active_q <= 1'b1;
      chip_q   <= chip_i;
    end
  end

  // ==========================================================================
  // Pipeline registers and shared state
  // ==========================================================================

  logic                             s1_valid_q;
  op_t                              s1_q;
  logic                             s2_valid_q;
  op_t                              s2_q;
  l1id_t                            s2_tag_q;
  logic                             s2_fwd_q;
  logic                             d_valid_q;
  op_t                              d_q;
  l1id_t                            d_tag_q;
  slot_rel_t                        d_rel_q;
  slot_state_e                      d_state_q;
  mask_t                            d_present_q;
  mask_t                            d_expected_q;
  logic                             d_voted_q;
  wb_t                              wb_q;
  tag_hist_t                        hist_q;

  logic        [        SlotBits:0] open_count_q;
  logic        [          SLOT_W:0] used_count_q;
  l1id_t                            newest_q;
  logic                             newest_valid_q;
  logic                             any_open;

  logic        [         Slots-1:0] stored_open;
  logic                             table_write_valid;
  slot_t                            table_write_slot;
  logic                             table_write_open;
  slot_t                            ptr_slot;
  l1id_t                            ptr_l1id;
  logic                             ptr_step;
  logic                             ptr_settled;
  logic                             wake_pending_q;
  logic                             wake_all;

  logic                             retry_valid;
  link_t                            retry_link;
  entry_t                           retry_entry;
  mask_t                            busy;

  act_e                             act;
  logic                             evmm;
  logic                             acquire;
  logic                             tag_free;
  logic                             tag_voted;
  logic                             clear_q;
  slot_t                            clear_keep_q;
  logic                             clear_keep_valid_q;
  logic                             held_valid;
  link_t                            held_link;
  entry_t                           held_entry;
  logic                             hold_ahead;
  logic                             lone;
  logic                             lone_drop;
  logic                             open_match;
  logic                             probe_valid;
  slot_t                            probe_slot;
  logic                             take_probe;

  logic        [ FreeCountBits-1:0] free_count;
  logic        [CloseCountBits-1:0] close_count;

  assign any_open = (open_count_q != '0);

  // ==========================================================================
  // Link enables
  // ==========================================================================

  // The register's enables reach every slot's cover test and the decision
  // stage, which is too far for one cycle from the register file. They are
  // taken a cycle late, in one copy for the slot table and one for the
  // decision stage.
  mask_t link_en_q;
  mask_t link_en_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_en_q       <= '0;
      link_en_table_q <= '0;
    end else begin
      link_en_q       <= link_en_i;
      link_en_table_q <= link_en_i;
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  // A commit is issued only while the free queue has room for the chain of
  // every commit in flight, so a drop never waits for it.
  logic  [2:0] frees_in_flight;
  logic        free_room;
  logic        take_retry;
  logic        take_commit;
  logic        take_held;
  logic        s0_valid;
  op_t         s0;
  l1id_t       tag_rdata;

  assign frees_in_flight = 3'((s1_valid_q && (s1_q.kind == OP_COMMIT))) +
      3'((s2_valid_q && (s2_q.kind == OP_COMMIT))) + 3'((d_valid_q && (d_q.kind == OP_COMMIT))) +
      3'(wb_q.free_push);
  assign free_room = (32'(free_count) + 32'(frees_in_flight)) < FreeDepth;

  lrb_assemble_issue #(
      .CFG     (CFG),
      .commit_t(commit_t),
      .tclose_t(tclose_t),
      .entry_t (entry_t),
      .op_t    (op_t)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .active_i       (active_q),
      .free_room_i    (free_room),
      .hold_ahead_i   (hold_ahead),
      .tclose_valid_i (tclose_valid_i),
      .tclose_ready_o (tclose_ready_o),
      .tclose_i       (tclose_i),
      .release_valid_i(release_valid_i),
      .release_ready_o(release_ready_o),
      .release_slot_i (release_slot_i),
      .probe_valid_i  (probe_valid),
      .probe_slot_i   (probe_slot),
      .take_probe_o   (take_probe),
      .commit_valid_i (commit_valid_i),
      .commit_ready_o (commit_ready_o),
      .commit_i       (commit_i),
      .retry_valid_i  (retry_valid),
      .retry_link_i   (retry_link),
      .retry_entry_i  (retry_entry),
      .take_retry_o   (take_retry),
      .held_valid_i   (held_valid),
      .held_link_i    (held_link),
      .held_entry_i   (held_entry),
      .take_held_o    (take_held),
      .take_commit_o  (take_commit),
      .s0_valid_o     (s0_valid),
      .s0_o           (s0)
  );

  // Slot tags, written one cycle after the decision
  lrb_ram_1r1w #(
      .DEPTH(Slots),
      .WIDTH(L1ID_W)
  ) u_tag (
      .clk_i  (clk_i),
      .we_i   (wb_q.tag_write),
      .waddr_i(wb_q.slot),
      .wdata_i(wb_q.l1id),
      .re_i   (s0_valid),
      .raddr_i(s0.slot),
      .rdata_o(tag_rdata)
  );

  // ==========================================================================
  // Tag read
  // ==========================================================================

  // The RAM returns tags written up to the cycle before the issue. Tags of
  // the two latest decisions are taken here, and that of the next one at the
  // compare stage.
  l1id_t s1_tag;

  always_comb begin
    s1_tag = tag_rdata;
    if (hist_q.tag_write && (hist_q.slot == s1_q.slot)) begin
      s1_tag = hist_q.l1id;
    end
    if (wb_q.tag_write && (wb_q.slot == s1_q.slot)) begin
      s1_tag = wb_q.l1id;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= s0_valid;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q     <= s0;
    s2_q     <= s1_q;
    s2_fwd_q <= d_valid_q && (d_q.slot == s1_q.slot);
    s2_tag_q <= s1_tag;
  end

  // ==========================================================================
  // Compare
  // ==========================================================================

  // Each relation is found against the stored value and against the L1ID of
  // the decision in flight. The decision stage picks the second when that
  // decision changed the stored value.
  l1id_t       s2_tag;
  l1id_t       diff_tag;
  l1id_t       diff_prev;
  l1id_t       diff_prev_back;
  l1id_t       diff_ptr;
  l1id_t       diff_newest;
  slot_rel_t   s2_rel;
  slot_state_e rd_state;
  mask_t       rd_present;
  mask_t       rd_expected;
  logic        rd_voted;

  assign s2_tag = (s2_fwd_q && wb_q.tag_write) ? wb_q.l1id : s2_tag_q;
  assign diff_tag = l1id_sub(s2_q.l1id, s2_tag);
  assign diff_prev = l1id_sub(s2_q.l1id, d_q.l1id);
  assign diff_prev_back = l1id_sub(d_q.l1id, s2_q.l1id);
  assign diff_ptr = l1id_sub(s2_q.l1id, ptr_l1id);
  assign diff_newest = l1id_sub(newest_q, s2_q.l1id);

  always_comb begin
    s2_rel.tag_eq = (s2_q.l1id == s2_tag);
    s2_rel.tag_newer = !diff_tag[L1ID_W-1] && !s2_rel.tag_eq;
    s2_rel.prev_same = d_valid_q && (d_q.slot == s2_q.slot);
    s2_rel.prev_eq = (s2_q.l1id == d_q.l1id);
    s2_rel.prev_newer = !diff_prev[L1ID_W-1] && !s2_rel.prev_eq;
    s2_rel.prev_older = diff_prev[L1ID_W-1];
    s2_rel.prev_beyond = reach_beyond(diff_prev, chip_q.count, SlotBits);
    s2_rel.prev_far = reach_beyond(diff_prev_back, chip_q.count, SlotBits);
    s2_rel.ptr_older = diff_ptr[L1ID_W-1];
    s2_rel.ptr_beyond = reach_beyond(diff_ptr, chip_q.count, SlotBits);
    s2_rel.newest_newer = !newest_valid_q ||
        (diff_newest[L1ID_W-1] && (diff_newest[L1ID_W-2:0] != '0));
    s2_rel.newest_far = newest_valid_q && reach_beyond(diff_newest, chip_q.count, SlotBits);
  end

  // Slot state, present and expected masks
  logic        wr_valid;
  slot_state_e wr_state;
  mask_t       wr_present;
  mask_t       wr_expected;
  logic        wr_open;

  lrb_assemble_table #(
      .CFG(CFG)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .link_en_i         (link_en_table_q),
      .rd_slot_i         (s2_q.slot),
      .rd_state_o        (rd_state),
      .rd_present_o      (rd_present),
      .rd_expected_o     (rd_expected),
      .rd_voted_o        (rd_voted),
      .wr_valid_i        (wr_valid),
      .wr_slot_i         (d_q.slot),
      .wr_state_i        (wr_state),
      .wr_present_i      (wr_present),
      .wr_expected_i     (wr_expected),
      .wr_open_i         (wr_open),
      .clear_i           (clear_q),
      .clear_keep_i      (clear_keep_q),
      .clear_keep_valid_i(clear_keep_valid_q),
      .slot_open_o       (slot_open_o),
      .slot_cover_o      (slot_cover_o),
      .stored_open_o     (stored_open),
      .write_valid_o     (table_write_valid),
      .write_slot_o      (table_write_slot),
      .write_open_o      (table_write_open)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d_q          <= s2_q;
    d_tag_q      <= s2_tag;
    d_rel_q      <= s2_rel;
    d_state_q    <= rd_state;
    d_present_q  <= rd_present;
    d_expected_q <= rd_expected;
    d_voted_q    <= rd_voted;
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  l1id_t tag_value;
  logic  is_commit;
  logic  is_close;
  logic  is_release;
  logic  placed;
  logic  opened;
  logic  complete;
  logic  open_now;
  logic  set_ptr;
  logic  set_newest;
  logic  dec_wait;
  wb_t   wb_d;

  lrb_assemble_rules #(
      .CFG (CFG),
      .op_t(op_t),
      .wb_t(wb_t)
  ) u_rules (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .link_en_i        (link_en_q),
      .valid_i          (d_valid_q),
      .op_i             (d_q),
      .rel_i            (d_rel_q),
      .tag_i            (d_tag_q),
      .state_i          (d_state_q),
      .present_i        (d_present_q),
      .expected_i       (d_expected_q),
      .voted_i          (d_voted_q),
      .prev_tag_write_i (wb_q.tag_write),
      .prev_l1id_i      (wb_q.l1id),
      .prev_set_ptr_i   (wb_q.set_ptr),
      .prev_set_newest_i(wb_q.set_newest),
      .any_open_i       (any_open),
      .clear_i          (clear_q),
      .acquire_i        (acquire),
      .tag_free_i       (tag_free),
      .tag_voted_i      (tag_voted),
      .act_i            (act),
      .evmm_i           (evmm),
      .lone_i           (lone),
      .lone_drop_o      (lone_drop),
      .open_match_o     (open_match),
      .tag_value_o      (tag_value),
      .is_commit_o      (is_commit),
      .is_close_o       (is_close),
      .is_release_o     (is_release),
      .opened_o         (opened),
      .placed_o         (placed),
      .complete_o       (complete),
      .open_now_o       (open_now),
      .set_ptr_o        (set_ptr),
      .set_newest_o     (set_newest),
      .wait_o           (dec_wait),
      .wr_valid_o       (wr_valid),
      .wr_state_o       (wr_state),
      .wr_present_o     (wr_present),
      .wr_expected_o    (wr_expected),
      .wr_open_o        (wr_open),
      .wb_o             (wb_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q               <= '0;
      hist_q             <= '0;
      open_count_q       <= '0;
      used_count_q       <= '0;
      newest_q           <= '0;
      newest_valid_q     <= 1'b0;
      clear_q            <= 1'b0;
      clear_keep_q       <= '0;
      clear_keep_valid_q <= 1'b0;
    end else begin
      clear_q            <= acquire;
      clear_keep_q       <= d_q.slot;
      // A vote won by a waiting link's count, or by a fragment of another
      // chip, places nothing, so no slot is kept
      clear_keep_valid_q <= (act == ACT_SLOT) && d_q.place.owner;
      wb_q               <= wb_d;
      hist_q.tag_write   <= wb_q.tag_write;
      hist_q.slot        <= wb_q.slot;
      hist_q.l1id        <= wb_q.l1id;
      if (open_now != (is_close || (placed && !opened && complete))) begin
        open_count_q <= open_now ? open_count_q + 1'b1 : open_count_q - 1'b1;
      end
      if (opened != is_release) begin
        used_count_q <= opened ? used_count_q + 1'b1 : used_count_q - 1'b1;
      end
      if (set_newest) begin
        newest_q       <= d_q.l1id;
        newest_valid_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequence rules
  // ==========================================================================

  logic   park;
  logic   park_ready;
  logic   park_vote;
  entry_t park_entry;
  logic   aged_valid;
  mask_t  wake_vote;

  assign aged_valid = d_valid_q && (d_q.kind == OP_AGED) && (d_state_q == SLOT_OPEN);

  // A held fragment of a link is not sent while the page writer has a commit
  // of that link queued or may take its tail. The writer leaves a tail for a
  // cycle once the link's block clears and while the link's held fragment was
  // offered in the cycle before, so the held fragment gets its turn first.
  mask_t hold_block;
  logic  due_valid_q;
  link_t due_link_q;

  assign hold_block = busy | commit_wait_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_valid_q <= 1'b0;
      due_link_q  <= '0;
    end else begin
      due_valid_q <= held_valid;
      due_link_q  <= held_link;
    end
  end

  always_comb begin
    hold_due_o = '0;
    if (due_valid_q) hold_due_o[due_link_q] = 1'b1;
  end

  lrb_assemble_seq #(
      .CFG    (CFG),
      .entry_t(entry_t)
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_en_i(link_en_q),
      .link_en_next_i(link_en_i),
      .timeout_i(timeout_i),
      .pre_valid_i(s1_valid_q && (s1_q.kind == OP_COMMIT)),
      .pre_link_i(s1_q.link),
      .pre_l1id_i(s1_q.l1id),
      .cmp_link_i(s2_q.link),
      .cmp_l1id_i(s2_q.l1id),
      .cmp_tag_i(s2_tag),
      .cmp_place_i(s2_q.place),
      .dec_valid_i(is_commit),
      .dec_seq_i(d_q.seq),
      .dec_link_i(d_q.link),
      .dec_entry_i(entry_t
'{
          l1id: d_q.l1id,
          place: d_q.place,
          desc: d_q.desc,
          own: d_q.own,
          check: d_q.check,
          seq: d_q.seq,
          novote: d_q.novote,
          drop: d_q.drop,
          refcand: d_q.refcand,
          lapsed: d_q.lapsed,
          timed: d_q.timed,
          lone: d_q.lone
      }
      ),
      .dec_wait_i(dec_wait),
      .dec_lone_drop_i(lone_drop),
      .dec_opened_i(opened),
      .dec_open_match_i(open_match),
      .dec_placed_i(placed),
      .dec_foreign_i(wb_d.evt.foreign),
      .chip_i(chip_q),
      .act_o(act),
      .evmm_o(evmm),
      .lone_o(lone),
      .park_o(park),
      .park_ready_o(park_ready),
      .park_vote_o(park_vote),
      .park_entry_o(park_entry),
      .acquire_o(acquire),
      .tag_free_o(tag_free),
      .tag_voted_o(tag_voted),
      .aged_valid_i(aged_valid),
      .aged_tag_i(tag_value),
      .busy_i(hold_block),
      .offer_valid_i(commit_valid_i),
      .offer_link_i(link_t'(commit_i.link)),
      .rel_valid_o(held_valid),
      .rel_link_o(held_link),
      .rel_entry_o(held_entry),
      .rel_take_i(take_held),
      .probe_valid_o(probe_valid),
      .probe_slot_o(probe_slot),
      .probe_take_i(take_probe),
      .wake_o(wake_vote),
      .hold_ahead_o(hold_ahead)
  );

  // ==========================================================================
  // Oldest open slot and waiting commits
  // ==========================================================================

  logic was_open_q;

  lrb_assemble_oldest #(
      .CFG(CFG)
  ) u_oldest (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .chip_i       (chip_q),
      .stored_open_i(stored_open),
      .write_valid_i(table_write_valid),
      .write_slot_i (table_write_slot),
      .write_open_i (table_write_open),
      .active_i     (any_open),
      .hold_valid_i ({d_valid_q, s2_valid_q}),
      .hold_slot_i  ({d_q.slot, s2_q.slot}),
      .set_i        (set_ptr),
      .set_l1id_i   (d_q.l1id),
      .set_slot_i   (d_q.slot),
      .slot_o       (ptr_slot),
      .l1id_o       (ptr_l1id),
      .step_o       (ptr_step),
      .settled_o    (ptr_settled)
  );

  // A wait on the window ends only when the pointer moves forward or the
  // last open slot closes, so every parked commit is retried once the
  // pointer settles after such a change.
  assign wake_all = wake_pending_q && ptr_settled;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_open_q     <= 1'b0;
      wake_pending_q <= 1'b0;
    end else begin
      was_open_q     <= any_open;
      wake_pending_q <= (wake_pending_q && !wake_all) || ptr_step || (was_open_q && !any_open);
    end
  end

  lrb_assemble_park #(
      .CFG    (CFG),
      .entry_t(entry_t)
  ) u_park (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .accept_i         (take_commit || take_held),
      .accept_link_i    (take_held ? held_link : link_t'(commit_i.link)),
      .retry_valid_o    (retry_valid),
      .retry_take_i     (take_retry),
      .retry_link_o     (retry_link),
      .retry_entry_o    (retry_entry),
      .resolve_i        (is_commit),
      .resolve_link_i   (d_q.link),
      .resolve_wait_i   (park),
      .resolve_ready_i  (park_ready),
      .resolve_vote_i   (park_vote),
      .resolve_slot_i   (slot_t'(park_entry.place.slot)),
      .resolve_entry_i  (park_entry),
      .wake_all_i       (wake_all),
      .wake_slot_valid_i(is_release),
      .wake_slot_i      (d_q.slot),
      .wake_vote_i      (wake_vote),
      .busy_o           (busy)
  );

  assign commit_block_o = busy;

  // ==========================================================================
  // Descriptors, close and free queues
  // ==========================================================================

  lrb_assemble_queue #(
      .CFG       (CFG),
      .chain_t   (chain_t),
      .close_t   (close_t),
      .desc_t    (desc_t),
      .FREE_DEPTH(FreeDepth)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .placed_i     (wb_q.placed),
      .link_i       (wb_q.link),
      .slot_i       (wb_q.slot),
      .desc_i       (wb_q.desc),
      .close_push_i (wb_q.close_push),
      .close_i      (wb_q.close),
      .free_push_i  (wb_q.free_push),
      .desc_rd_i    (desc_rd_i),
      .desc_slot_i  (desc_slot_i),
      .desc_o       (desc_o),
      .close_valid_o(close_valid_o),
      .close_ready_i(close_ready_i),
      .close_o      (close_o),
      .close_count_o(close_count),
      .free_valid_o (free_valid_o),
      .free_ready_i (free_ready_i),
      .free_o       (free_o),
      .free_count_o (free_count)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign open_valid_o   = wb_q.stamp;
  assign open_slot_o    = SLOT_W'(wb_q.slot);
  assign oldest_valid_o = any_open;
  assign oldest_slot_o  = SLOT_W'(ptr_slot);
  assign oldest_l1id_o  = ptr_l1id;
  assign slots_used_o   = used_count_q;

  always_comb begin
    foreach (evt_o[k]) begin
      evt_o[k] = (wb_q.valid && (wb_q.link == link_t'(k))) ? wb_q.evt : '0;
    end
  end

  // A fragment cut for want of a page arrives with a zero status count, and
  // one that kept its status words has DOFL from them only with a non-zero
  // count, so the count tells the two apart where no receive check set DOFL.
  logic page_refused;

  assign page_refused = wb_q.evt.dofl && !wb_q.check.oversize && !wb_q.check.fifo_ovf &&
      (wb_q.desc.status_count == '0);

  // Outcome of a commit for the error log and the link counters. A foreign
  // drop is counted but is no error, so it alone makes no report.
  asm_evt_t rpt_evt;

  always_comb begin
    rpt_evt            = wb_q.evt;
    rpt_evt.foreign    = 1'b0;
    rpt_o              = '0;
    rpt_o.valid        = wb_q.valid && (rpt_evt != '0);
    rpt_o.link         = LINK_W'(wb_q.link);
    rpt_o.l1id         = wb_q.own;
    rpt_o.check        = wb_q.check;
    rpt_o.evt          = rpt_evt;
    rpt_o.page_refused = page_refused;
  end

  // Fields that this release does not use
  /* verilator lint_off UNUSED */
  logic unused;
  assign unused = ^{desc_slot_i, close_count};
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic  [Slots-1:0] queued_shadow_q;
  int                open_total;
  int                used_total;
  mask_t             in_flight;

  always_comb begin
    open_total = 0;
    used_total = 0;
    for (int s = 0; s < int'(Slots); s++) begin
      open_total += int'(u_table.state[s] == SLOT_OPEN);
      used_total += int'(u_table.state[s] inside {SLOT_OPEN, SLOT_QUEUED});
    end
    in_flight = '0;
    if (s1_valid_q && (s1_q.kind == OP_COMMIT)) in_flight[s1_q.link] = 1'b1;
    if (s2_valid_q && (s2_q.kind == OP_COMMIT)) in_flight[s2_q.link] = 1'b1;
    if (d_valid_q && (d_q.kind == OP_COMMIT)) in_flight[d_q.link] = 1'b1;
  end

  // A slot is pushed at most once between its opening and its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_shadow_q <= '0;
    end else begin
      if (wb_q.close_push) begin
        queued_shadow_q[wb_q.slot] <= 1'b1;
      end
      if (is_release) begin
        queued_shadow_q[d_q.slot] <= 1'b0;
      end
    end
  end

  a_close_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_q.close_push |-> !queued_shadow_q[wb_q.slot])
  else $error("lrb_assemble: slot %0d closed twice without a release", wb_q.slot);

  a_close_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(close_count) + 32'(wb_q.close_push) <= 32'(used_count_q))
  else $error("lrb_assemble: %0d closes queued for %0d slots in use", close_count, used_count_q);

  a_commit_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> !commit_block_o[link_t'(commit_i.link)])
  else $error("lrb_assemble: commit offered for blocked link %0d", commit_i.link);

  a_held_not_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_held |-> !commit_wait_i[held_link])
  else
    $error(
        "lrb_assemble: held fragment of link %0d sent while its next tail may be taken", held_link
    );

  a_commit_link :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_valid_i |-> (32'(commit_i.link) < Links))
  else $error("lrb_assemble: commit for link %0d past %0d links", commit_i.link, Links);

  a_commit_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_valid_i && !commit_ready_o) |=> (commit_valid_i && $stable(
      commit_i
  )))
  else $error("lrb_assemble: commit changed before it was taken");

  a_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == (u_park.parked_q | in_flight))
  else
    $error(
        "lrb_assemble: commit block %b, commits in flight %b", busy, u_park.parked_q | in_flight
    );

  a_release_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (d_valid_q && (d_q.kind == OP_RELEASE)) |-> (d_state_q == SLOT_QUEUED))
  else $error("lrb_assemble: release of slot %0d that is not queued", d_q.slot);

  a_release_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (release_valid_i && !release_ready_o) |=> (release_valid_i && $stable(
      release_slot_i
  )))
  else $error("lrb_assemble: release changed before it was taken");

  a_slot_ranges :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!tclose_valid_i || (32'(tclose_i.slot) < Slots)) &&
      (!release_valid_i || (32'(release_slot_i) < Slots)) &&
      (!desc_rd_i || (32'(desc_slot_i) < Slots)))
  else $error("lrb_assemble: slot number past %0d slots", Slots);

  a_decision_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      d_valid_q |-> (d_state_q == u_table.state[d_q.slot]))
  else $error("lrb_assemble: decision on slot %0d saw a stale state", d_q.slot);

  a_open_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(open_count_q) == open_total)
  else $error("lrb_assemble: open count %0d, %0d slots open", open_count_q, open_total);

  a_used_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(used_count_q) == used_total)
  else $error("lrb_assemble: used count %0d, %0d slots in use", used_count_q, used_total);

  a_slots_power_of_two :
  assert property (@(posedge clk_i) (Slots & (Slots - 1)) == 0)
  else $error("lrb_assemble: %0d slots is not a power of two", Slots);

  // With several chips the slot is the quotient's, which is not checked here
  a_oldest_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (oldest_valid_o && (chip_q.count == CHIP_COUNT_W'(1))) |->
      (slot_t'(oldest_l1id_o) == slot_t'(oldest_slot_o)))
  else
    $error(
        "lrb_assemble: oldest slot %0d is not its L1ID %08h modulo the slots",
        oldest_slot_o,
        oldest_l1id_o
    );
`endif

endmodule

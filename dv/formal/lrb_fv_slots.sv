// =============================================================================
// lrb_fv_slots.sv
// One record per slot and the slot closure bound
// =============================================================================

// The assembler and the timeout sweep are wired as in the top. The record
// builder is replaced by a source of descriptor reads and releases that
// takes closed slots in the order they leave. The chip count is 1 or 2, so
// that the slot of an L1ID is its quotient by N and some placements belong
// to the other chip.
module lrb_fv_slots
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FORMAL,
    // Prove the guarantees that the closure bound takes from the assembler
    // instead of the slot life cycle. The simulation checks the whole bound.
    parameter bit CloseBound = 1'b0,
    // Replace the timeout sweep by close requests of any kind, for any slot,
    // at any time. The slot life cycle then holds for every close sequence,
    // the sweep's included.
    parameter bit FreeClose = 1'b0,
    localparam int unsigned StimWidth = 256
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  chip_t                 chip_i,
    input  logic  [StimWidth-1:0] stim_i,
    output logic                  check_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned Slots = CFG.slots;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned Margin = 5;

  typedef logic [SlotBits-1:0] slot_t;

  typedef enum logic [1:0] {
    S_FREE   = 2'd0,
    S_OPEN   = 2'd1,
    S_QUEUED = 2'd2,
    S_CLOSED = 2'd3
  } life_e;

  // ===========================================================================
  // Timeout
  // ===========================================================================

  // TIMEOUT is taken while reset is asserted and held, anywhere from the slot
  // count to the specified maximum. The simulation draws small values so
  // that slots time out between its resets.
  logic [STAMP_W-1:0] timeout_q;
  logic [STAMP_W+1:0] bound;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
`ifdef FORMAL
      timeout_q <= stim_i[STAMP_W-1:0];
`else
      timeout_q <= STAMP_W'(Slots) + STAMP_W'(stim_i[7:0]);
`endif
    end
  end

  assign bound = (STAMP_W + 2)'(timeout_q) + (STAMP_W + 2)'(2 * Slots) + (STAMP_W + 2)'(Margin);

  // ===========================================================================
  // Chip count and index
  // ===========================================================================

  // Taken while reset is asserted and held after it, as the register block
  // holds the value in effect. The assumptions keep N at 1 or 2 and the index
  // below N.
  chip_t chip_q;
  logic  split;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chip_q <= chip_i;
    end
  end

  assign split = (chip_q.count == CHIP_COUNT_W'(2));

  // Owner, remainder and slot of an L1ID, as the link receiver gives them.
  // With N at most 2 the quotient is a shift.
  function automatic own_t own_of(logic [L1ID_W-1:0] l1id, chip_t chip);
    own_t              own;
    logic              halve;
    logic [L1ID_W-1:0] quotient;

    halve     = (chip.count == CHIP_COUNT_W'(2));
    quotient  = halve ? (l1id >> 1) : l1id;
    own       = '0;
    own.rem   = CHIP_INDEX_W'(halve && l1id[0]);
    own.slot  = SLOT_W'(slot_t'(quotient));
    own.owner = (own.rem == chip.index);
    return own;
  endfunction

  function automatic slot_t slot_of(logic [L1ID_W-1:0] l1id, chip_t chip);
    own_t own;
    own = own_of(l1id, chip);
    return slot_t'(own.slot);
  endfunction

  function automatic logic owned(logic [L1ID_W-1:0] l1id, chip_t chip);
    own_t own;
    own = own_of(l1id, chip);
    return own.owner;
  endfunction

  // ===========================================================================
  // Commit source
  // ===========================================================================

  // L1IDs are drawn from a window of eight so that fragments meet in slots,
  // repeat, arrive late and run ahead, and of sixteen with two chips, which
  // keeps two L1IDs of this chip on each slot. A commit is held until taken,
  // and is offered only while its link is not blocked, as the page writer
  // does. Its ownership is computed from the L1ID on the way out, so it
  // always agrees with the chip value.
  logic                     commit_valid_q;
  frag_commit_t             commit_q;
  frag_commit_t             commit;
  frag_commit_t             offer;
  logic                     commit_ready;
  logic         [Links-1:0] link_en_q;
  logic                     commit_valid;
  logic         [Links-1:0] commit_block_mask;

  assign commit_valid = commit_valid_q && !commit_block_mask[commit_q.link[0]];

  always_comb begin
    commit     = commit_q;
    commit.own = own_of(commit_q.l1id, chip_q);
  end

  always_comb begin
    offer          = '0;
    offer.link     = LINK_W'(stim_i[8]);
    offer.l1id     = L1ID_W'({split && stim_i[37], stim_i[11:9]});
    offer.bcid     = BCID_W'(stim_i[12]);
    offer.head     = PAGE_W'(stim_i[15:13]);
    offer.pages    = FRAG_PAGES_W'(stim_i[16]);
    offer.words    = WCNT_W'(stim_i[17]) + WCNT_W'(FRAG_MIN_STORED);
    offer.err.dofl = stim_i[18] && stim_i[19];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_valid_q <= 1'b0;
      commit_q       <= '0;
      link_en_q      <= '1;
    end else begin
      if (!commit_valid_q || (commit_valid && commit_ready)) begin
        commit_valid_q <= stim_i[20] | stim_i[21];
        commit_q       <= offer;
      end
      // A link is masked or enabled now and then
      if (stim_i[27:22] == '0) begin
        link_en_q <= stim_i[29:28];
      end
    end
  end

  // ===========================================================================
  // Record builder stand-in
  // ===========================================================================

  logic  close_valid;
  logic  close_ready;
  close_t close;
  logic  close_take;
  logic  release_valid_q;
  slot_t release_slot_q;
  logic  release_ready;
  logic  release_take;

  // Closed slots wait in order for their release
  slot_t [Slots-1:0]    order_q;
  logic  [SlotBits:0]   order_count_q;

  assign close_ready  = stim_i[32] | stim_i[33];
  assign close_take   = close_valid && close_ready;
  assign release_take = release_valid_q && release_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q         <= '0;
      order_count_q   <= '0;
      release_valid_q <= 1'b0;
      release_slot_q  <= '0;
    end else begin
      if (!release_valid_q && (order_count_q != '0) && stim_i[34]) begin
        release_valid_q <= 1'b1;
        release_slot_q  <= order_q[0];
        for (int i = 0; i < int'(Slots) - 1; i++) begin
          order_q[i] <= order_q[i+1];
        end
        order_count_q <= order_count_q - 1'b1 + (SlotBits + 1)'(close_take);
        if (close_take) begin
          order_q[order_count_q-1'b1] <= slot_t'(close.slot);
        end
      end else begin
        if (release_take) begin
          release_valid_q <= 1'b0;
        end
        if (close_take) begin
          order_q[order_count_q[SlotBits-1:0]] <= slot_t'(close.slot);
          order_count_q <= order_count_q + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic                  free_valid;
  chain_t                free;
  logic                  tclose_valid;
  logic                  tclose_ready;
  tclose_t               tclose;
  logic                  open_valid;
  logic     [SLOT_W-1:0] open_slot;
  logic     [ Slots-1:0] slot_open;
  logic     [ Slots-1:0] slot_cover;
  logic                  oldest_valid;
  logic     [SLOT_W-1:0] oldest_slot;
  logic     [L1ID_W-1:0] oldest_l1id;
  desc_t    [ Links-1:0] desc;
  logic     [  SLOT_W:0] slots_used;
  asm_evt_t [ Links-1:0] evt;
  asm_rpt_t              rpt;

  lrb_assemble #(
      .CFG(CFG)
  ) u_assemble (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chip_i         (chip_q),
      .commit_valid_i (commit_valid),
      .commit_ready_o (commit_ready),
      .commit_i       (commit),
      .commit_block_o (commit_block_mask),
      .free_valid_o   (free_valid),
      .free_ready_i   (stim_i[35]),
      .free_o         (free),
      .tclose_valid_i (tclose_valid),
      .tclose_ready_o (tclose_ready),
      .tclose_i       (tclose),
      .open_valid_o   (open_valid),
      .open_slot_o    (open_slot),
      .slot_open_o    (slot_open),
      .slot_cover_o   (slot_cover),
      .oldest_valid_o (oldest_valid),
      .oldest_slot_o  (oldest_slot),
      .oldest_l1id_o  (oldest_l1id),
      .close_valid_o  (close_valid),
      .close_ready_i  (close_ready),
      .close_o        (close),
      .desc_rd_i      (stim_i[36] && (order_count_q != '0)),
      .desc_slot_i    (SLOT_W'(order_q[0])),
      .desc_o         (desc),
      .release_valid_i(release_valid_q),
      .release_ready_o(release_ready),
      .release_slot_i (SLOT_W'(release_slot_q)),
      .link_en_i      (link_en_q),
      .timeout_i      (timeout_q),
      .slots_used_o   (slots_used),
      .evt_o          (evt),
      .rpt_o          (rpt)
  );

  if (FreeClose) begin : g_free_close
    logic    request_valid_q;
    tclose_t request_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        request_valid_q <= 1'b0;
        request_q       <= '0;
      end else if (!request_valid_q || tclose_ready) begin
        request_valid_q <= stim_i[40];
        request_q.slot  <= SLOT_W'(stim_i[41+:SlotBits]);
        request_q.kind  <= close_kind_e'(stim_i[50:49]);
      end
    end

    assign tclose_valid = request_valid_q;
    assign tclose       = request_q;
  end else begin : g_sweep
    lrb_timeout #(
        .CFG(CFG)
    ) u_timeout (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .timeout_i     (timeout_q),
        .open_valid_i  (open_valid),
        .open_slot_i   (open_slot),
        .slot_open_i   (slot_open),
        .slot_cover_i  (slot_cover),
        .oldest_valid_i(oldest_valid),
        .oldest_slot_i (oldest_slot),
        .tclose_valid_o(tclose_valid),
        .tclose_ready_i(tclose_ready),
        .tclose_o      (tclose)
    );
  end

  // ===========================================================================
  // Slot life from the port traffic
  // ===========================================================================

  life_e [Slots-1:0] life_q;
  logic  [Slots-1:0] seen_open_q;
  slot_t             opened;
  slot_t             closed;
  slot_t             released;
  logic              one_pass;
  slot_t             pushed;

  assign opened = slot_t'(open_slot);
  assign closed = slot_t'(close.slot);
  assign released = release_slot_q;

  // A slot whose first fragment completes it opens and closes in one pass
  // without open_valid_o. Such an opening is taken from the close queue's
  // push of a placed fragment on a slot that is free in the port view.
  assign pushed = slot_t'(u_assemble.wb_q.slot);
  assign one_pass = u_assemble.wb_q.close_push && u_assemble.wb_q.placed &&
      (life_q[pushed] == S_FREE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      life_q      <= {Slots{S_FREE}};
      seen_open_q <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        if (life_q[s] == S_OPEN) begin
          seen_open_q[s] <= seen_open_q[s] | slot_open[s];
          if (seen_open_q[s] && !slot_open[s]) begin
            life_q[s] <= S_QUEUED;
          end
        end
      end
      if (open_valid) begin
        life_q[opened]      <= S_OPEN;
        seen_open_q[opened] <= slot_open[opened];
      end
      if (one_pass) begin
        life_q[pushed] <= S_QUEUED;
      end
      if (close_take) begin
        life_q[closed] <= S_CLOSED;
      end
      if (release_take) begin
        life_q[released] <= S_FREE;
      end
    end
  end

  // ===========================================================================
  // Slot age
  // ===========================================================================

  // Cycles since the last opening of each slot, less one. The open time that
  // the sweep keeps for a slot is the cycle count of its opening, which ties
  // the age to the sweep's own state.
  logic [Slots-1:0]              stamped_q;
  logic [Slots-1:0][STAMP_W-1:0] open_age_q;
  logic [Slots-1:0]              stamp_agrees;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamped_q  <= '0;
      open_age_q <= '0;
    end else begin
      for (int s = 0; s < int'(Slots); s++) begin
        open_age_q[s] <= open_age_q[s] + 1'b1;
      end
      if (open_valid) begin
        stamped_q[opened]  <= 1'b1;
        open_age_q[opened] <= '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      stamp_agrees[s] = !stamped_q[s] ||
          (STAMP_W'(g_sweep.u_timeout.now_q - g_sweep.u_timeout.u_stamp.g_flops.mem_q[s]) ==
           open_age_q[s] + 1'b1);
    end
  end

  // ===========================================================================
  // Guarantees to the timeout sweep
  // ===========================================================================

  // A close request is taken at once and has closed whatever opening its
  // slot holds CloseLatency cycles later, counting from the cycle it is
  // offered. A new opening in the last two of those cycles may survive it.
  // A slot shows open only from a cycle with open_valid_o, which names a
  // slot that was not open.
  localparam int unsigned CloseLatency = 4;

  logic  [Slots-1:0]      prev_open_q;
  logic                   prev_open_valid_q;
  slot_t                  prev_opened_q;
  logic  [Slots-1:0][2:0] close_wait_q;
  logic                   close_request;
  slot_t                  request_slot;
  logic                   close_taken;
  logic                   close_done;
  logic                   open_rise;
  logic                   open_fresh;
  logic                   oldest_named;

  assign request_slot = slot_t'(tclose.slot);
  assign close_request = tclose_valid && tclose_ready &&
      (tclose.kind != close_kind_e'(lrb_assemble_pkg::CLOSE_AGED));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_open_q       <= '0;
      prev_open_valid_q <= 1'b0;
      prev_opened_q     <= '0;
      close_wait_q      <= '0;
    end else begin
      prev_open_q       <= slot_open;
      prev_open_valid_q <= open_valid;
      prev_opened_q     <= opened;
      for (int s = 0; s < int'(Slots); s++) begin
        if (close_wait_q[s] != '0) begin
          close_wait_q[s] <= close_wait_q[s] - 1'b1;
        end
      end
      if (close_request && (close_wait_q[request_slot] == '0)) begin
        close_wait_q[request_slot] <= 3'(CloseLatency);
      end
    end
  end

  always_comb begin
    close_done = 1'b1;
    open_rise  = 1'b1;
    for (int s = 0; s < int'(Slots); s++) begin
      if ((close_wait_q[s] == 3'd1) && slot_open[s] && !(open_valid && (opened == slot_t'(s))) &&
          !(prev_open_valid_q && (prev_opened_q == slot_t'(s)))) begin
        close_done = 1'b0;
      end
      if (slot_open[s] && !prev_open_q[s] && !(open_valid && (opened == slot_t'(s)))) begin
        open_rise = 1'b0;
      end
    end
  end

  own_t oldest_own;

  assign close_taken = !tclose_valid || tclose_ready;
  assign open_fresh = !open_valid || !prev_open_q[opened];
  assign oldest_own = own_of(oldest_l1id, chip_q);
  assign oldest_named = !oldest_valid ||
      (oldest_own.owner && (slot_t'(oldest_own.slot) == slot_t'(oldest_slot)));

  // The pointer keeps the L1ID of the first slot of its group, which lies N
  // times the slot offset behind its own L1ID. Its owner is this chip once
  // the pointer has been set since reset, which it is whenever a slot is open.
  localparam int unsigned GroupSize = (Slots < 16) ? Slots : 16;

  logic        pointer_set_q;
  logic        pointer_agrees;
  own_t        base_own;
  int unsigned offset;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_set_q <= 1'b0;
    end else if (u_assemble.u_oldest.set_i) begin
      pointer_set_q <= 1'b1;
    end
  end

  always_comb begin
    base_own = own_of(u_assemble.u_oldest.base_q, chip_q);
    offset = 32'(u_assemble.u_oldest.slot_q) % GroupSize;
    pointer_agrees = (u_assemble.u_oldest.l1id_q ==
                      u_assemble.u_oldest.base_q + L1ID_W'(u_assemble.u_oldest.multiple_q[offset])) &&
        (32'(base_own.slot) % GroupSize == 0) && (!pointer_set_q || base_own.owner) &&
        (pointer_set_q || ((slot_open == '0) && !oldest_valid));
  end

  // ===========================================================================
  // Slot state of the assembler
  // ===========================================================================

  // These tie the port view to the slot table, the close queue, the release
  // path and the slot tags, so that the slot properties are inductive. They
  // are asserted like the properties.
  localparam int unsigned CloseDepth = Slots;

  typedef lrb_assemble_pkg::slot_state_e table_state_e;

  table_state_e [     Slots-1:0] table_state;
  logic         [     Slots-1:0] table_free;
  logic         [     Slots-1:0] pushing;
  logic         [     Slots-1:0] stamping;
  logic         [     Slots-1:0] was_open_q;
  int unsigned                   queued_count       [Slots];
  int unsigned                   held_count         [Slots];
  int unsigned                   release_count      [Slots];
  logic         [     Slots-1:0] life_agrees;
  logic         [     Slots-1:0] queue_agrees;
  logic         [     Slots-1:0] held_agrees;
  logic         [     Slots-1:0] release_agrees;
  logic         [     Slots-1:0] tag_agrees;
  logic                          close_queue_agrees;
  logic                          push_agrees;

  // Close queue records from the oldest on
  int unsigned                   close_count;
  close_t       [CloseDepth-1:0] close_entry;

  always_comb begin
    close_count = int'(u_assemble.u_queue.u_close.count_q);
    for (int i = 0; i < int'(CloseDepth); i++) begin
      close_entry[i] = u_assemble.u_queue.u_close.g_flops.mem_q[
          slot_t'(u_assemble.u_queue.u_close.g_flops.rd_ptr_q + i)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_open_q <= '0;
    end else begin
      was_open_q <= slot_open;
    end
  end

  // Close records queued, slots held by the record builder and releases on
  // their way through the slot pipeline, counted for each slot
  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      table_state[s] = u_assemble.u_table.state[s];
      table_free[s]  = (table_state[s] inside {lrb_assemble_pkg::SLOT_FREE,
                                               lrb_assemble_pkg::SLOT_RELEASED});
      pushing[s] = u_assemble.wb_q.close_push && (pushed == slot_t'(s));
      stamping[s] = open_valid && (opened == slot_t'(s));

      queued_count[s] = 0;
      for (int i = 0; i < int'(CloseDepth); i++) begin
        if ((i < close_count) && (close_entry[i].slot == SLOT_W'(s))) begin
          queued_count[s]++;
        end
      end

      held_count[s] = (release_valid_q && (release_slot_q == slot_t'(s))) ? 1 : 0;
      for (int i = 0; i < int'(Slots); i++) begin
        if ((i < int'(order_count_q)) && (order_q[i] == slot_t'(s))) begin
          held_count[s]++;
        end
      end

      release_count[s] = 0;
      if (u_assemble.s1_valid_q && (u_assemble.s1_q.kind == lrb_assemble_pkg::OP_RELEASE) &&
          (u_assemble.s1_q.slot == slot_t'(s))) begin
        release_count[s]++;
      end
      if (u_assemble.s2_valid_q && (u_assemble.s2_q.kind == lrb_assemble_pkg::OP_RELEASE) &&
          (u_assemble.s2_q.slot == slot_t'(s))) begin
        release_count[s]++;
      end
      if (u_assemble.d_valid_q && (u_assemble.d_q.kind == lrb_assemble_pkg::OP_RELEASE) &&
          (u_assemble.d_q.slot == slot_t'(s))) begin
        release_count[s]++;
      end
    end
  end

  // Slot life against the table, with the close record and the release
  // that each state of the port view expects
  always_comb begin
    for (int s = 0; s < int'(Slots); s++) begin
      case (life_q[s])
        S_FREE: begin
          life_agrees[s] =
              (stamping[s] && slot_open[s] && (release_count[s] == 0) && (queued_count[s] == 0)) ||
              (table_state[s] == lrb_assemble_pkg::SLOT_QUEUED && pushing[s] &&
               u_assemble.wb_q.placed && (release_count[s] == 0) && (queued_count[s] == 0)) ||
              (table_state[s] == lrb_assemble_pkg::SLOT_QUEUED && !pushing[s] &&
               (release_count[s] == 1) && (queued_count[s] == 0)) ||
              (table_free[s] && !pushing[s] && (release_count[s] == 0) && (queued_count[s] == 0));
        end
        S_OPEN: begin
          life_agrees[s] = seen_open_q[s] && !stamping[s] && (release_count[s] == 0) &&
              (queued_count[s] == 0) &&
              ((slot_open[s] && !pushing[s]) ||
               ((table_state[s] == lrb_assemble_pkg::SLOT_QUEUED) && pushing[s] && was_open_q[s]));
        end
        S_QUEUED: begin
          life_agrees[s] = (table_state[s] == lrb_assemble_pkg::SLOT_QUEUED) && !pushing[s] &&
              !stamping[s] && (release_count[s] == 0) && (queued_count[s] == 1);
        end
        default: begin
          life_agrees[s] = (table_state[s] == lrb_assemble_pkg::SLOT_QUEUED) && !pushing[s] &&
              !stamping[s] && (release_count[s] == 0) && (queued_count[s] == 0);
        end
      endcase
      held_agrees[s] = (held_count[s] == ((life_q[s] == S_CLOSED) ? 1 : 0));
      release_agrees[s] = (release_count[s] <= 1);
      queue_agrees[s] = (queued_count[s] <= 1);

      // Every tag written to a slot is an L1ID of this chip and that slot
      tag_agrees[s] = table_free[s] ||
          ((slot_of(u_assemble.u_tag.g_flops.mem_q[s], chip_q) == slot_t'(s)) &&
           owned(u_assemble.u_tag.g_flops.mem_q[s], chip_q)) ||
          (u_assemble.wb_q.tag_write && (pushed == slot_t'(s)));
    end
  end

  // Close records carry an L1ID of this chip and of their own slot
  always_comb begin
    close_queue_agrees = (close_count <= CloseDepth) &&
        (slot_t'(u_assemble.u_queue.u_close.g_flops.rd_ptr_q + close_count) ==
         slot_t'(u_assemble.u_queue.u_close.g_flops.wr_ptr_q));
    for (int i = 0; i < int'(CloseDepth); i++) begin
      if ((i < close_count) && ((slot_of(
              close_entry[i].l1id, chip_q
          ) != slot_t'(close_entry[i].slot)) || !owned(
              close_entry[i].l1id, chip_q
          ) || (32'(close_entry[i].slot) >= Slots))) begin
        close_queue_agrees = 1'b0;
      end
    end
  end

  assign push_agrees = (!u_assemble.wb_q.close_push || ((slot_of(
      u_assemble.wb_q.close.l1id, chip_q
  ) == pushed) && owned(
      u_assemble.wb_q.close.l1id, chip_q
  ) && (u_assemble.wb_q.close.slot == SLOT_W'(pushed)))) &&
      (!u_assemble.wb_q.tag_write || ((slot_of(
      u_assemble.wb_q.l1id, chip_q
  ) == pushed) && owned(
      u_assemble.wb_q.l1id, chip_q
  ))) && (32'(order_count_q) <= Slots);

  // ===========================================================================
  // Placements of this chip and of the other
  // ===========================================================================

  // A placement is a commit that reaches the slot rules, at its own L1ID or
  // at L + 1 of its link. Its owner, remainder and slot must be those of
  // that L1ID, whichever way the sequence rules found them.
  logic placing;
  own_t place_own;
  logic place_foreign;
  logic place_agrees;
  logic foreign_untouched;
  logic foreign_freed;
  logic placed_tag;

  assign placing = u_assemble.d_valid_q &&
      (u_assemble.d_q.kind == lrb_assemble_pkg::OP_COMMIT) &&
      (u_assemble.act == lrb_assemble_pkg::ACT_SLOT);
  assign place_own = own_of(u_assemble.d_q.l1id, chip_q);
  assign place_foreign = placing && !place_own.owner;

  assign place_agrees = !placing || ((u_assemble.d_q.place == place_own) &&
                                     (slot_t'(u_assemble.d_q.slot) == slot_t'(place_own.slot)));

  // The assembler works with the chip value of the harness from the second
  // cycle after reset, and the oldest-slot pointer with its multiples of N
  // from the third
  logic [1:0] chip_age_q;
  logic       chip_agrees;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chip_age_q <= '0;
    end else if (chip_age_q != 2'd2) begin
      chip_age_q <= chip_age_q + 1'b1;
    end
  end

  // In the first two cycles nothing is open and the pointer is at its reset
  // value, and the assembler takes commits from the second.
  always_comb begin
    chip_agrees = (chip_age_q != 2'd3) && (u_assemble.active_q == (chip_age_q != '0)) &&
        (u_assemble.chip_q == ((chip_age_q == '0) ? CHIP_SINGLE : chip_q));
    for (int b = 0; b <= int'(GroupSize); b++) begin
      chip_agrees &= (32'(u_assemble.u_oldest.multiple_q[b]) ==
                      b * ((chip_age_q == 2'd2) ? 32'(chip_q.count) : 1));
    end
    if (chip_age_q != 2'd2) begin
      chip_agrees &= (slot_open == '0) && !pointer_set_q && (u_assemble.u_oldest.slot_q == '0) &&
          (u_assemble.u_oldest.l1id_q == '0) && (u_assemble.u_oldest.base_q == '0);
    end
  end

  // Fragments on their way to a placement, and each link's L with the owner
  // and slot kept for it, carry those of their L1ID. The owner bit kept with
  // L is not compared, because it is found again for L + 1.
  function automatic logic own_agrees(own_t own, logic [L1ID_W-1:0] l1id, logic with_owner,
                                      chip_t chip);
    own_t wanted;
    wanted = own_of(l1id, chip);
    return (own.rem == wanted.rem) && (own.slot == wanted.slot) &&
        (!with_owner || (own.owner == wanted.owner));
  endfunction

  logic [ Links-1:0] link_own_agrees;
  logic              write_own_agrees;
  logic              op_own_agrees;
  own_t              park_own         [Links];
  logic [L1ID_W-1:0] park_l1id        [Links];

  always_comb begin
    for (int k = 0; k < int'(Links); k++) begin
      park_own[k]  = u_assemble.u_park.entry_q[k].place;
      park_l1id[k] = u_assemble.u_park.entry_q[k].l1id;
      if (u_assemble.u_park.stage_hit_q[k]) begin
        park_own[k]  = u_assemble.u_park.stage_entry_q.place;
        park_l1id[k] = u_assemble.u_park.stage_entry_q.l1id;
      end

      link_own_agrees[k] =
          own_agrees(u_assemble.u_seq.last_own_q[k], u_assemble.u_seq.last_q[k], 1'b0, chip_q);
      if (u_assemble.u_seq.hold_kind_q[k] != lrb_assemble_pkg::HOLD_NONE) begin
        link_own_agrees[k] &= own_agrees(u_assemble.u_seq.hold_q[k].place,
                                         u_assemble.u_seq.hold_q[k].l1id, 1'b1, chip_q);
      end
      // A candidate of the vote is the link's held fragment
      if (u_assemble.u_seq.u_vote.cand_q[k]) begin
        link_own_agrees[k] &= (u_assemble.u_seq.hold_kind_q[k] == lrb_assemble_pkg::HOLD_VOTE);
      end
      if (u_assemble.u_park.parked_q[k]) begin
        link_own_agrees[k] &= own_agrees(park_own[k], park_l1id[k], 1'b1, chip_q);
      end
    end

    write_own_agrees = 1'b1;
    if (u_assemble.u_seq.last_write_q) begin
      write_own_agrees &= own_agrees(u_assemble.u_seq.last_write_own_q,
                                     u_assemble.u_seq.last_write_value_q, 1'b0, chip_q);
    end
    if (u_assemble.u_seq.release_write_q) begin
      write_own_agrees &= own_agrees(u_assemble.u_seq.release_write_own_q,
                                     u_assemble.u_seq.release_write_value_q, 1'b0, chip_q);
    end

    // Commits in the slot pipeline
    op_own_agrees = 1'b1;
    if (u_assemble.s1_valid_q && (u_assemble.s1_q.kind == lrb_assemble_pkg::OP_COMMIT)) begin
      op_own_agrees &= own_agrees(u_assemble.s1_q.place, u_assemble.s1_q.l1id, 1'b1, chip_q) &&
          (SLOT_W'(u_assemble.s1_q.slot) == u_assemble.s1_q.place.slot);
    end
    if (u_assemble.s2_valid_q && (u_assemble.s2_q.kind == lrb_assemble_pkg::OP_COMMIT)) begin
      op_own_agrees &= own_agrees(u_assemble.s2_q.place, u_assemble.s2_q.l1id, 1'b1, chip_q) &&
          (SLOT_W'(u_assemble.s2_q.slot) == u_assemble.s2_q.place.slot);
    end
    if (u_assemble.d_valid_q && (u_assemble.d_q.kind == lrb_assemble_pkg::OP_COMMIT)) begin
      op_own_agrees &= own_agrees(u_assemble.d_q.place, u_assemble.d_q.l1id, 1'b1, chip_q) &&
          (SLOT_W'(u_assemble.d_q.slot) == u_assemble.d_q.place.slot);
    end
  end
  // A placement of the other chip writes no slot state, waits for nothing and
  // is counted as foreign. Every placement of this chip is not.
  assign foreign_untouched = (!place_foreign || (!u_assemble.wr_valid && !u_assemble.opened &&
      !u_assemble.placed && !u_assemble.dec_wait && !u_assemble.set_ptr &&
      !u_assemble.set_newest && !u_assemble.wb_d.tag_write && !u_assemble.wb_d.stamp &&
      !u_assemble.wb_d.close_push)) &&
      (!u_assemble.d_valid_q || (u_assemble.wb_d.evt.foreign == place_foreign));

  // and frees its own chain
  assign foreign_freed = !place_foreign ||
      ((u_assemble.wb_d.free_push == (u_assemble.d_q.desc.pages != '0)) &&
       (u_assemble.wb_d.desc.head == u_assemble.d_q.desc.head) &&
       (u_assemble.wb_d.desc.pages == u_assemble.d_q.desc.pages));

  // A placed fragment joins or opens the slot of its quotient, whose tag is
  // its L1ID
  assign placed_tag = !u_assemble.wb_q.placed || (owned(
      u_assemble.wb_q.l1id, chip_q
  ) && (slot_of(
      u_assemble.wb_q.l1id, chip_q
  ) == pushed) && (u_assemble.wb_q.tag_write ||
                   (u_assemble.u_tag.g_flops.mem_q[pushed] == u_assemble.wb_q.l1id)));

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic        open_from_free;
  logic        close_once;
  logic        close_slot_tag;
  logic        release_closed;
  logic        open_state_known;
  logic        within_bound;

  int unsigned in_use;

  always_comb begin
    in_use = 0;
    for (int s = 0; s < int'(Slots); s++) begin
      in_use += (life_q[s] != S_FREE) ? 1 : 0;
    end
  end

  // A slot opens only when free or released, and closes once per opening
  assign open_from_free = (life_q[opened] == S_FREE);
  assign close_once = (life_q[closed] == S_OPEN) || (life_q[closed] == S_QUEUED);
  assign close_slot_tag = (slot_of(
      close.l1id, chip_q
  ) == closed) && owned(
      close.l1id, chip_q
  ) && (32'(close.slot) < Slots);
  assign release_closed = (life_q[released] == S_CLOSED);

  // A slot shown open is open in the port view, and is closed within
  // TIMEOUT + 2 x slots + 5 cycles of the cycle it opened in. The slot shows
  // open from the cycle of open_valid_o.
  always_comb begin
    open_state_known = 1'b1;
    within_bound     = 1'b1;
    for (int s = 0; s < int'(Slots); s++) begin
      if (open_valid && (opened == slot_t'(s))) begin
        continue;
      end
      if (slot_open[s] && (life_q[s] != S_OPEN)) begin
        open_state_known = 1'b0;
      end
      if (slot_open[s] && (!stamped_q[s] || ((STAMP_W + 2)'(open_age_q[s]) + 1'b1 >= bound))) begin
        within_bound = 1'b0;
      end
    end
  end

  assign check_o = rst_ni && (CloseBound ? (|slot_open) : (open_valid || close_take));

  // Reached cases: every slot in use at once, a slot opened and completed in
  // one pass, and a released slot opened and closed again
  logic [Slots-1:0] released_once_q;
  logic             reopened;
  logic             reclosed;
  logic             all_in_use;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_once_q <= '0;
    end else if (release_take) begin
      released_once_q[released] <= 1'b1;
    end
  end

  assign reopened   = open_valid && released_once_q[opened];
  assign reclosed   = close_take && released_once_q[closed];
  assign all_in_use = (in_use == Slots);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  f_reset_first :
  assume property (@(posedge clk_i) !init_q || !rst_ni);

  f_chip_count :
  assume property (@(posedge clk_i) (chip_q.count == CHIP_COUNT_W'(1)) || split);
  f_chip_index :
  assume property (@(posedge clk_i) 32'(chip_q.index) < 32'(chip_q.count));

  f_chip_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni || chip_agrees);
  f_own_agrees :
  assert property (@(posedge clk_i) init_q || !rst_ni ||
                   ((&link_own_agrees) && write_own_agrees && op_own_agrees));

  if (!CloseBound) begin : g_life
    f_open_from_free :
    assert property (@(posedge clk_i) init_q || !rst_ni || !open_valid || open_from_free);
    f_close_once :
    assert property (@(posedge clk_i) init_q || !rst_ni || !close_take || close_once);
    f_close_slot_tag :
    assert property (@(posedge clk_i) init_q || !rst_ni || !close_take || close_slot_tag);
    f_release_closed :
    assert property (@(posedge clk_i) init_q || !rst_ni || !release_take || release_closed);
    f_open_state_known :
    assert property (@(posedge clk_i) init_q || !rst_ni || open_state_known);
    f_life_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || (&life_agrees));
    f_held_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || (&held_agrees));
    f_release_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || (&release_agrees));
    f_queue_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || ((&queue_agrees) && close_queue_agrees));
    f_tag_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || (&tag_agrees));
    f_push_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || push_agrees);
    f_place_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || place_agrees);
    f_foreign_untouched :
    assert property (@(posedge clk_i) init_q || !rst_ni || foreign_untouched);
    f_foreign_freed :
    assert property (@(posedge clk_i) init_q || !rst_ni || foreign_freed);
    f_placed_tag :
    assert property (@(posedge clk_i) init_q || !rst_ni || placed_tag);

    c_reopened :
    cover property (@(posedge clk_i) !init_q && rst_ni && reopened);
    c_all_in_use :
    cover property (@(posedge clk_i) !init_q && rst_ni && all_in_use);
    c_one_pass :
    cover property (@(posedge clk_i) !init_q && rst_ni && one_pass);
    c_reclosed :
    cover property (@(posedge clk_i) !init_q && rst_ni && reclosed);
    c_foreign :
    cover property (@(posedge clk_i) !init_q && rst_ni && place_foreign);
    c_reopened_split :
    cover property (@(posedge clk_i) !init_q && rst_ni && split && reopened);
  end else begin : g_bound
    f_timeout_range :
    assume property (@(posedge clk_i) (timeout_q >= STAMP_W'(Slots)) && (timeout_q <= MAX_TIMEOUT));
    f_close_taken :
    assert property (@(posedge clk_i) init_q || !rst_ni || close_taken);
    f_close_done :
    assert property (@(posedge clk_i) init_q || !rst_ni || close_done);
    f_open_rise :
    assert property (@(posedge clk_i) init_q || !rst_ni || open_rise);
    f_open_fresh :
    assert property (@(posedge clk_i) init_q || !rst_ni || open_fresh);
    f_oldest_named :
    assert property (@(posedge clk_i) init_q || !rst_ni || oldest_named);
    f_pointer_agrees :
    assert property (@(posedge clk_i) init_q || !rst_ni || pointer_agrees);
  end
`else
  a_chip_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chip_agrees)
  else $error("lrb_fv_slots: assembler works with another chip value than the harness");

  a_own_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (&link_own_agrees) && write_own_agrees && op_own_agrees)
  else $error("lrb_fv_slots: owner or slot kept with an L1ID disagrees with it");

  if (!CloseBound) begin : g_life
    a_open_from_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_valid |-> open_from_free)
    else $error("lrb_fv_slots: slot %0d opened while in use", opened);

    a_close_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) close_take |-> close_once)
    else $error("lrb_fv_slots: slot %0d closed while not open", closed);

    a_close_slot_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) close_take |-> close_slot_tag)
    else $error("lrb_fv_slots: slot %0d closed with L1ID %08h", closed, close.l1id);

    a_release_closed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) release_take |-> release_closed)
    else $error("lrb_fv_slots: harness released slot %0d while not closed", released);

    a_open_state_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_state_known)
    else $error("lrb_fv_slots: slot shown open without an opening");

    a_life_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &life_agrees)
    else $error("lrb_fv_slots: slot table disagrees with the slot life, slots %b", ~life_agrees);

    a_held_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &held_agrees)
    else $error("lrb_fv_slots: closed slots %b not held once", ~held_agrees);

    a_release_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &release_agrees)
    else $error("lrb_fv_slots: two releases in flight for slots %b", ~release_agrees);

    a_queue_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (&queue_agrees) && close_queue_agrees)
    else $error("lrb_fv_slots: close queue holds a slot twice or a record of another slot");

    a_tag_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &tag_agrees)
    else $error("lrb_fv_slots: tag of slots %b is not an L1ID of the slot", ~tag_agrees);

    a_push_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) push_agrees)
    else $error("lrb_fv_slots: close record pushed with an L1ID of another slot");

    a_place_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) place_agrees)
    else
      $error(
          "lrb_fv_slots: placement of L1ID %08h with owner and slot of another L1ID",
          u_assemble.d_q.l1id
      );

    a_foreign_untouched :
    assert property (@(posedge clk_i) disable iff (!rst_ni) foreign_untouched)
    else
      $error(
          "lrb_fv_slots: placement of L1ID %08h touched a slot or was miscounted, N %0d k %0d",
          u_assemble.d_q.l1id,
          chip_q.count,
          chip_q.index
      );

    a_foreign_freed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) foreign_freed)
    else
      $error(
          "lrb_fv_slots: placement of the other chip kept its pages, L1ID %08h", u_assemble.d_q.l1id
      );

    a_placed_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni) placed_tag)
    else
      $error(
          "lrb_fv_slots: fragment of L1ID %08h placed in slot %0d", u_assemble.wb_q.l1id, pushed
      );
  end else begin : g_bound
    a_close_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) close_taken)
    else $error("lrb_fv_slots: close request for slot %0d not taken", request_slot);

    a_close_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni) close_done)
    else $error("lrb_fv_slots: slot still open %0d cycles after its close request", CloseLatency);

    a_open_rise :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_rise)
    else $error("lrb_fv_slots: slot shown open without open_valid_o");

    a_open_fresh :
    assert property (@(posedge clk_i) disable iff (!rst_ni) open_fresh)
    else $error("lrb_fv_slots: slot %0d opened while open", opened);

    a_oldest_named :
    assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_named)
    else $error("lrb_fv_slots: oldest slot %0d is not its L1ID modulo the slots", oldest_slot);

    a_pointer_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pointer_agrees)
    else $error("lrb_fv_slots: oldest-slot pointer L1ID disagrees with its group base");

    a_stamp_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni) &stamp_agrees)
    else $error("lrb_fv_slots: open time of the sweep disagrees with the slot age");

    a_within_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) within_bound)
    else
      $error("lrb_fv_slots: slot open past TIMEOUT + 2 x slots + 5 cycles, TIMEOUT %0d", timeout_q);
  end
`endif

endmodule

// =============================================================================
// lrb_decide.sv
// Decision table, handle allocation and decision filter
// =============================================================================

module lrb_decide
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type alloc_req_t = lrb_pkg::alloc_req_t,
    parameter type alloc_rsp_t = lrb_pkg::alloc_rsp_t,
    parameter type dec_word_t = lrb_pkg::dec_word_t,
    parameter type notice_t = lrb_pkg::notice_t
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  dec_cfg_t                    cfg_i,
    input  logic                        alloc_valid_i,
    output logic                        alloc_ready_o,
    input  alloc_req_t                  alloc_req_i,
    output alloc_rsp_t                  alloc_rsp_o,
    input  logic                        dec_in_tvalid_i,
    output logic                        dec_in_tready_o,
    input  logic       [DEC_DATA_W-1:0] dec_in_tdata_i,
    output logic                        dec_out_tvalid_o,
    input  logic                        dec_out_tready_i,
    output logic       [DEC_DATA_W-1:0] dec_out_tdata_o,
    output logic                        credit_ret_valid_o,
    output logic       [    NODE_W-1:0] credit_ret_node_o,
    output logic                        credit_ret_miss_o,
    output logic                        reassign_req_o,
    input  logic                        reassign_ready_i,
    input  logic                        reassign_best_valid_i,
    input  logic       [    NODE_W-1:0] reassign_best_i,
    input  logic                        reassign_second_valid_i,
    input  logic       [    NODE_W-1:0] reassign_second_i,
    output logic                        move_valid_o,
    output logic       [    NODE_W-1:0] move_node_o,
    output logic                        notice_valid_o,
    input  logic                        notice_ready_i,
    output notice_t                     notice_o,
    input  logic                        quiesce_i,
    output logic                        quiet_o,
    output logic       [    HANDLE_W:0] used_o,
    output dec_evt_t                    evt_o,
    output dec_rpt_t                    rpt_o
);

  localparam int unsigned Handles = CFG.handles;
  localparam int unsigned AddrWidth = (Handles > 1) ? $clog2(Handles) : 1;
  localparam int unsigned BankDepth = Handles / 2;
  localparam int unsigned BankAddrWidth = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned StageDepth = 2;
  localparam int unsigned NoticeDepth = 2;
  localparam int unsigned QueueDepth = 32;
  localparam int unsigned NoticeCountWidth = $clog2(NoticeDepth + 1);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned ClockWidth = DEC_TIME_SHIFT + DEC_TIME_W;
  localparam int unsigned ReassignWidth = 4;
  localparam int unsigned SweepLagLimit = 512;

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [HANDLE_W:0] count_t;
  typedef logic [BankAddrWidth-1:0] pair_t;

  // Due and queued are kept in the entry, so an overdue entry is never lost
  // while the queue is full and never queued twice.
  typedef struct packed {
    logic                     valid;
    logic                     queued;
    logic                     due;
    logic [ReassignWidth-1:0] reassigns;
    logic [DEC_TIME_W-1:0]    stamp;
    logic [EPOCH_W-1:0]       epoch;
    logic [GEN_W-1:0]         gen;
    logic [NODE_W-1:0]        node;
    logic [L1ID_W-1:0]        l1id;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  typedef struct packed {
    logic [NODE_W-1:0]        node;
    logic [ReassignWidth-1:0] reassigns;
  } queued_t;

  // Retries are sweep operations on a single entry
  typedef enum logic [1:0] {
    OP_ALLOC  = 2'd0,
    OP_DECIDE = 2'd1,
    OP_SWEEP  = 2'd2
  } op_kind_e;

  typedef enum logic [2:0] {
    RES_NONE       = 3'd0,
    RES_FORWARD    = 3'd1,
    RES_UNKNOWN    = 3'd2,
    RES_DUPLICATE  = 3'd3,
    RES_STALE      = 3'd4,
    RES_WRONG_NODE = 3'd5,
    RES_REASSIGN   = 3'd6,
    RES_FORCE      = 3'd7
  } result_e;

  typedef struct packed {
    op_kind_e              kind;
    logic                  retry;
    logic                  unknown;
    logic [1:0]            banks;
    handle_t               handle;
    logic [L1ID_W-1:0]     l1id;
    logic [NODE_W-1:0]     node;
    logic [GEN_W-1:0]      gen;
    logic [EPOCH_W-1:0]    epoch;
    logic [DECISION_W-1:0] decision;
  } op_t;

  // One entry per bank, so that a sweep read writes back both of its pair
  typedef struct packed {
    op_kind_e              kind;
    result_e               result;
    logic [1:0]            we;
    handle_t               handle;
    entry_t [1:0]          entry;
    logic [NODE_W-1:0]     old_node;
    logic [L1ID_W-1:0]     word_l1id;
    logic [NODE_W-1:0]     word_node;
    logic [DECISION_W-1:0] decision;
  } write_t;

  // ===========================================================================
  // Handle allocation
  // ===========================================================================

  count_t  fresh_q;
  logic    free_push;
  handle_t free_push_handle;
  logic    alloc_take;
  handle_t alloc_handle;

  lrb_decide_handles #(
      .CFG        (CFG),
      .alloc_rsp_t(alloc_rsp_t)
  ) u_handles (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (alloc_valid_i),
      .alloc_ready_o (alloc_ready_o),
      .alloc_rsp_o   (alloc_rsp_o),
      .alloc_take_o  (alloc_take),
      .alloc_handle_o(alloc_handle),
      .free_push_i   (free_push),
      .free_handle_i (free_push_handle),
      .fresh_o       (fresh_q),
      .used_o        (used_o)
  );

  // ===========================================================================
  // Accept
  // ===========================================================================

  logic                            dec_take;
  logic                            out_room;
  logic      [  OutCountWidth-1:0] out_count;
  logic      [                1:0] in_flight;
  dec_word_t                       dec_in;

  logic                            sweep_issue;
  logic                            retry_issue;
  logic                            retry_busy;
  logic                            retry_done;
  logic                            retry_redo;
  handle_t                         issue_handle;
  logic                            dec_hold;
  logic                            notice_room;
  logic                            pass_start;
  logic      [                1:0] issue_banks;
  handle_t                         odd_issue;

  logic                            head_valid;
  logic                            head_live;
  handle_t                         head_handle;
  queued_t                         head_data;
  logic                            head_pop;
  logic      [QueueCountWidth-1:0] queue_free;

  logic                            read_valid_q;
  op_t                             read_q;
  logic                            check_valid_q;
  op_t                             check_q;
  logic                            write_valid_q;
  write_t                          write_q;

  assign dec_in = dec_word_t'(dec_in_tdata_i);

  // Every decision or retry in the pipeline may still need an output entry.
  // The last entries are kept for the decisions that a flush finds in the
  // input stage, which are still checked and counted under quiesce.
  assign in_flight = 2'(read_valid_q && ((read_q.kind == OP_DECIDE) || read_q.retry)) +
      2'(check_valid_q && ((check_q.kind == OP_DECIDE) || check_q.retry)) +
      2'(write_valid_q && ((write_q.kind == OP_DECIDE) || (write_q.result == RES_FORCE)));
  assign out_room = (32'(out_count) + 32'(in_flight)) <
      (quiesce_i ? OutDepth : (OutDepth - StageDepth));

  // Allocations win the pipeline entry, as they come at most once a record.
  // Quiesce holds the sweep and retries, so the stage drains behind it.
  assign dec_in_tready_o = !alloc_take && out_room && !dec_hold;
  assign dec_take = dec_in_tvalid_i && dec_in_tready_o;

  lrb_decide_sweep #(
      .LAG_LIMIT(SweepLagLimit)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .quiesce_i       (quiesce_i),
      .out_room_i      (out_room),
      .alloc_take_i    (alloc_take),
      .dec_valid_i     (dec_in_tvalid_i),
      .dec_take_i      (dec_take),
      .fresh_i         (fresh_q),
      .mode_force_i    (cfg_i.mode == MODE_FORCE),
      .reassign_ready_i(reassign_ready_i),
      .head_live_i     (head_live),
      .head_handle_i   (head_handle),
      .retry_done_i    (retry_done || retry_redo),
      .dec_hold_o      (dec_hold),
      .sweep_issue_o   (sweep_issue),
      .retry_issue_o   (retry_issue),
      .retry_busy_o    (retry_busy),
      .issue_handle_o  (issue_handle),
      .pass_start_o    (pass_start)
  );

  // A retry reads its own entry alone
  assign odd_issue = {issue_handle[HANDLE_W-1:1], 1'b1};
  always_comb begin
    if (retry_issue) begin
      issue_banks = issue_handle[0] ? 2'b10 : 2'b01;
    end else begin
      issue_banks = {count_t'(odd_issue) < fresh_q, 1'b1};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= alloc_take || dec_take || sweep_issue || retry_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take) begin
      read_q.kind     <= OP_ALLOC;
      read_q.retry    <= 1'b0;
      read_q.unknown  <= 1'b0;
      read_q.banks    <= '0;
      read_q.handle   <= alloc_handle;
      read_q.l1id     <= alloc_req_i.l1id;
      read_q.node     <= alloc_req_i.node;
      read_q.gen      <= '0;
      read_q.epoch    <= cfg_i.epoch;
      read_q.decision <= '0;
    end else if (dec_take) begin
      read_q.kind     <= OP_DECIDE;
      read_q.retry    <= 1'b0;
      read_q.unknown  <= (count_t'(dec_in.handle) >= fresh_q);
      read_q.banks    <= dec_in.handle[0] ? 2'b10 : 2'b01;
      read_q.handle   <= dec_in.handle;
      read_q.l1id     <= dec_in.l1id;
      read_q.node     <= dec_in.node;
      read_q.gen      <= dec_in.gen;
      read_q.epoch    <= dec_in.epoch;
      read_q.decision <= dec_in.decision;
    end else begin
      read_q.kind     <= OP_SWEEP;
      read_q.retry    <= retry_issue;
      read_q.unknown  <= 1'b0;
      read_q.banks    <= issue_banks;
      read_q.handle   <= issue_handle;
      read_q.l1id     <= '0;
      read_q.node     <= '0;
      read_q.gen      <= '0;
      read_q.epoch    <= '0;
      read_q.decision <= '0;
    end
  end

  // ===========================================================================
  // Table read
  // ===========================================================================

  logic                   table_re;
  logic                   even_re;
  logic                   odd_re;
  pair_t                  table_raddr;
  logic  [EntryWidth-1:0] even_rdata;
  logic  [EntryWidth-1:0] odd_rdata;
  logic  [           1:0] table_we;
  pair_t                  table_waddr;

  // Entries are banked by handle parity, so that one sweep read takes a
  // pair. Handles at or above the fresh counter were never written since
  // reset and are left out by the bank bits.
  assign table_re    = read_valid_q && (read_q.kind != OP_ALLOC) && !read_q.unknown;
  assign even_re     = table_re && read_q.banks[0];
  assign odd_re      = table_re && read_q.banks[1];
  assign table_raddr = pair_t'(read_q.handle >> 1);
  assign table_we    = write_valid_q ? write_q.we : 2'b00;
  assign table_waddr = pair_t'(write_q.handle >> 1);

  lrb_ram_1r1w #(
      .DEPTH(BankDepth),
      .WIDTH(EntryWidth)
  ) u_table_even (
      .clk_i  (clk_i),
      .we_i   (table_we[0]),
      .waddr_i(table_waddr),
      .wdata_i(write_q.entry[0]),
      .re_i   (even_re),
      .raddr_i(table_raddr),
      .rdata_o(even_rdata)
  );

  lrb_ram_1r1w #(
      .DEPTH(BankDepth),
      .WIDTH(EntryWidth)
  ) u_table_odd (
      .clk_i  (clk_i),
      .we_i   (table_we[1]),
      .waddr_i(table_waddr),
      .wdata_i(write_q.entry[1]),
      .re_i   (odd_re),
      .raddr_i(table_raddr),
      .rdata_o(odd_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      check_q <= read_q;
    end
  end

  // ===========================================================================
  // Check and update
  // ===========================================================================

  logic    [   ClockWidth-1:0] clock_q;
  logic    [              1:0] last_valid_q;
  pair_t                       last_pair_q       [2];
  entry_t                      last_entry_q      [2];
  pair_t                       check_pair;
  entry_t                      even_entry;
  entry_t                      odd_entry;
  logic    [   DEC_TIME_W-1:0] now;
  logic    [   DEC_TIME_W-1:0] even_age;
  logic    [   DEC_TIME_W-1:0] odd_age;
  logic                        sweeping;
  logic                        even_mark;
  logic                        odd_mark;
  logic                        even_push;
  logic                        odd_push;
  entry_t                      even_marked;
  entry_t                      odd_marked;
  entry_t                      current;
  entry_t                      updated;
  result_e                     result;
  logic                        match_key;
  logic                        retry_check;
  logic                        retry_live_q;
  handle_t                     retry_handle_q;
  logic    [       NODE_W-1:0] retry_node_q;
  logic    [ReassignWidth-1:0] retry_reassigns_q;
  logic                        kill;
  logic                        retry_gone;
  logic                        retry_live;
  logic                        retry_want_move;
  logic                        best_other;
  logic                        second_other;
  logic    [       NODE_W-1:0] target;
  logic                        move;
  logic                        force_accept;
  logic                        write_own;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
    end else begin
      clock_q <= clock_q + 1'b1;
    end
  end

  // The read missed the writes of the two operations ahead, in each bank:
  // the one now writing and the one that wrote in the read cycle.
  assign check_pair = pair_t'(check_q.handle >> 1);

  always_comb begin
    if (write_valid_q && write_q.we[0] && (table_waddr == check_pair)) begin
      even_entry = write_q.entry[0];
    end else if (last_valid_q[0] && (last_pair_q[0] == check_pair)) begin
      even_entry = last_entry_q[0];
    end else begin
      even_entry = entry_t'(even_rdata);
    end

    if (write_valid_q && write_q.we[1] && (table_waddr == check_pair)) begin
      odd_entry = write_q.entry[1];
    end else if (last_valid_q[1] && (last_pair_q[1] == check_pair)) begin
      odd_entry = last_entry_q[1];
    end else begin
      odd_entry = entry_t'(odd_rdata);
    end
  end

  // Overdue test of both entries of a sweep read. An entry already due
  // stays due whatever its age, so the age wrap cannot hide it.
  assign now = clock_q[ClockWidth-1:DEC_TIME_SHIFT];
  assign even_age = now - even_entry.stamp;
  assign odd_age = now - odd_entry.stamp;
  assign sweeping = check_valid_q && (check_q.kind == OP_SWEEP) && !check_q.retry;
  assign even_mark = sweeping && check_q.banks[0] && even_entry.valid && !even_entry.queued &&
      (even_entry.due || (even_age >= cfg_i.overdue));
  assign odd_mark = sweeping && check_q.banks[1] && odd_entry.valid && !odd_entry.queued &&
      (odd_entry.due || (odd_age >= cfg_i.overdue));
  assign even_push = even_mark && (queue_free != '0);
  assign odd_push = odd_mark && (queue_free > QueueCountWidth'(even_push));

  always_comb begin
    even_marked        = even_entry;
    even_marked.due    = 1'b1;
    even_marked.queued = even_push;
    odd_marked         = odd_entry;
    odd_marked.due     = 1'b1;
    odd_marked.queued  = odd_push;
  end

  assign current = check_q.handle[0] ? odd_entry : even_entry;
  assign match_key = (current.l1id == check_q.l1id) && (current.gen == check_q.gen) &&
      (current.epoch == check_q.epoch);

  // The retry decides its move from flops only: the queue head taken at
  // issue and a compare with the write stage. The dispatcher charges the
  // new node in this same cycle, so the table read stays off that path.
  assign retry_check = check_valid_q && check_q.retry;
  assign kill = write_valid_q && (write_q.result == RES_FORWARD);
  assign retry_gone = kill && (write_q.handle == retry_handle_q);
  assign retry_live = retry_live_q && !retry_gone;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_live_q      <= 1'b0;
      retry_handle_q    <= '0;
      retry_node_q      <= '0;
      retry_reassigns_q <= '0;
    end else if (retry_issue) begin
      retry_live_q      <= !(kill && (write_q.handle == head_handle));
      retry_handle_q    <= head_handle;
      retry_node_q      <= head_data.node;
      retry_reassigns_q <= head_data.reassigns;
    end else if (retry_gone) begin
      retry_live_q <= 1'b0;
    end
  end

  // The lowest eligible node other than the entry's own, from candidates
  // that have counted every earlier move and miss
  assign retry_want_move = (cfg_i.mode == MODE_REASSIGN) &&
      (retry_reassigns_q < cfg_i.max_reassign);
  assign best_other = reassign_best_valid_i && (reassign_best_i != retry_node_q);
  assign second_other = reassign_second_valid_i && (reassign_second_i != retry_node_q);
  assign target = best_other ? reassign_best_i : reassign_second_i;

  // Stale candidates, or a move with no room for its notice, change
  // nothing and the same entry is retried
  assign retry_redo = retry_check && retry_live && retry_want_move &&
      (!reassign_ready_i || ((best_other || second_other) && !notice_room));
  assign move = retry_check && retry_live && retry_want_move && reassign_ready_i &&
      notice_room && (best_other || second_other);
  assign force_accept = retry_check && retry_live && !move && !retry_redo;
  assign retry_done = retry_check && !retry_redo;

  always_comb begin
    updated = current;
    result  = RES_NONE;
    if (check_q.kind == OP_ALLOC) begin
      updated.valid     = 1'b1;
      updated.queued    = 1'b0;
      updated.due       = 1'b0;
      updated.reassigns = '0;
      updated.stamp     = now;
      updated.epoch     = check_q.epoch;
      updated.gen       = '0;
      updated.node      = check_q.node;
      updated.l1id      = check_q.l1id;
    end else if (check_q.kind == OP_SWEEP) begin
      if (move) begin
        result            = RES_REASSIGN;
        updated.queued    = 1'b0;
        updated.due       = 1'b0;
        updated.reassigns = current.reassigns + 1'b1;
        updated.stamp     = now;
        updated.gen       = current.gen + 1'b1;
        updated.node      = target;
      end else if (force_accept) begin
        result         = RES_FORCE;
        updated.valid  = 1'b0;
        updated.queued = 1'b0;
        updated.due    = 1'b0;
      end
    end else if (check_q.unknown) begin
      result = RES_UNKNOWN;
    end else if (!current.valid) begin
      result = RES_DUPLICATE;
    end else if (!match_key) begin
      result = RES_STALE;
    end else if (current.node != check_q.node) begin
      result = RES_WRONG_NODE;
    end else begin
      result         = RES_FORWARD;
      updated.valid  = 1'b0;
      updated.queued = 1'b0;
      updated.due    = 1'b0;
    end
  end

  assign write_own = (check_q.kind == OP_ALLOC) || (result == RES_FORWARD) ||
      (result == RES_REASSIGN) || (result == RES_FORCE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      last_valid_q  <= '0;
    end else begin
      write_valid_q <= check_valid_q;
      last_valid_q  <= table_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      write_q.kind      <= check_q.kind;
      write_q.result    <= result;
      write_q.handle    <= check_q.handle;
      write_q.old_node  <= current.node;
      write_q.word_l1id <= check_q.l1id;
      write_q.word_node <= check_q.node;
      write_q.decision  <= (result == RES_FORCE) ? DECISION_W'(1) : check_q.decision;
      if (sweeping) begin
        write_q.we       <= {odd_mark, even_mark};
        write_q.entry[0] <= even_marked;
        write_q.entry[1] <= odd_marked;
      end else begin
        write_q.we       <= check_q.handle[0] ? {write_own, 1'b0} : {1'b0, write_own};
        write_q.entry[0] <= updated;
        write_q.entry[1] <= updated;
      end
    end
    for (int b = 0; b < 2; b++) begin
      if (table_we[b]) begin
        last_pair_q[b]  <= table_waddr;
        last_entry_q[b] <= write_q.entry[b];
      end
    end
  end

  // ===========================================================================
  // Overdue queue
  // ===========================================================================

  logic    [1:0] queue_push;
  handle_t [1:0] queue_push_handle;
  queued_t [1:0] queue_push_data;

  assign queue_push           = {odd_push, even_push};
  assign queue_push_handle[0] = {check_q.handle[HANDLE_W-1:1], 1'b0};
  assign queue_push_handle[1] = {check_q.handle[HANDLE_W-1:1], 1'b1};
  assign queue_push_data[0]   = '{node: even_entry.node, reassigns: even_entry.reassigns};
  assign queue_push_data[1]   = '{node: odd_entry.node, reassigns: odd_entry.reassigns};

  // A dead head leaves without a table cycle, unless its retry is in flight
  assign head_pop             = retry_done || (head_valid && !head_live && !retry_busy);

  lrb_decide_queue #(
      .DEPTH (QueueDepth),
      .data_t(queued_t)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (queue_push),
      .push_handle_i(queue_push_handle),
      .push_data_i  (queue_push_data),
      .kill_i       (kill),
      .kill_handle_i(write_q.handle),
      .head_valid_o (head_valid),
      .head_live_o  (head_live),
      .head_handle_o(head_handle),
      .head_data_o  (head_data),
      .pop_i        (head_pop),
      .free_o       (queue_free)
  );

  // A reassignment is pending while the head may still be moved
  assign reassign_req_o = head_live && (cfg_i.mode == MODE_REASSIGN);

  // ===========================================================================
  // Forward and free
  // ===========================================================================

  logic      forward;
  logic      forced;
  logic      reassigned;
  logic      out_push;
  logic      out_push_ready;
  dec_word_t out_word;
  logic      out_pop_valid;
  dec_word_t out_head;
  logic      out_held_q;
  entry_t    acted;

  assign acted              = write_q.entry[write_q.handle[0]];

  assign forward            = write_valid_q && (write_q.result == RES_FORWARD);
  assign forced             = write_valid_q && (write_q.result == RES_FORCE);
  assign reassigned         = write_valid_q && (write_q.result == RES_REASSIGN);

  assign free_push          = forward || forced;
  assign free_push_handle   = write_q.handle;

  // A reassignment returns the old node's credit and takes one on the new
  assign credit_ret_valid_o = forward || forced || reassigned;
  assign credit_ret_node_o  = write_q.old_node;
  assign credit_ret_miss_o  = forced || reassigned;
  assign move_valid_o       = check_valid_q && move;
  assign move_node_o        = target;

  always_comb begin
    out_word          = '0;
    out_word.forced   = forced;
    out_word.epoch    = acted.epoch;
    out_word.decision = write_q.decision;
    out_word.gen      = acted.gen;
    out_word.node     = acted.node;
    out_word.handle   = write_q.handle;
    out_word.l1id     = acted.l1id;
  end

  assign out_push = forward || forced;

  lrb_fifo #(
      .DEPTH (OutDepth),
      .data_t(dec_word_t)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_ready_o(out_push_ready),
      .push_data_i (out_word),
      .pop_valid_o (out_pop_valid),
      .pop_ready_i (dec_out_tready_i && dec_out_tvalid_o),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  // A beat already presented stays until taken, even under quiesce. Quiet
  // looks one cycle back, by when an operation in the write stage is done.
  assign dec_out_tvalid_o = out_pop_valid && (!quiesce_i || out_held_q);
  assign dec_out_tdata_o  = DEC_DATA_W'(out_head);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_held_q <= 1'b0;
      quiet_o    <= 1'b0;
    end else begin
      out_held_q <= dec_out_tvalid_o && !dec_out_tready_i;
      quiet_o <= !(read_valid_q || check_valid_q || alloc_take || dec_in_tvalid_i ||
          dec_out_tvalid_o);
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    evt_o            = '0;
    evt_o.dec_in     = write_valid_q && (write_q.kind == OP_DECIDE);
    evt_o.forwarded  = forward;
    evt_o.forced     = forced;
    evt_o.reassigned = reassigned;
    evt_o.unknown    = write_valid_q && (write_q.result == RES_UNKNOWN);
    evt_o.stale      = write_valid_q && (write_q.result == RES_STALE);
    evt_o.duplicate  = write_valid_q && (write_q.result == RES_DUPLICATE);
    evt_o.wrong_node = write_valid_q && (write_q.result == RES_WRONG_NODE);
  end

  // Decisions report the word as received, sweep results the entry
  always_comb begin
    rpt_o     = '0;
    rpt_o.evt = evt_o;
    if (!write_valid_q) begin
      rpt_o.l1id = '0;
    end else if (write_q.kind == OP_DECIDE) begin
      rpt_o.l1id = write_q.word_l1id;
      rpt_o.node = write_q.word_node;
    end else begin
      rpt_o.l1id = acted.l1id;
      rpt_o.node = write_q.old_node;
    end
    if (reassigned) begin
      rpt_o.new_node = acted.node;
    end
  end

  // ===========================================================================
  // Reassignment notices
  // ===========================================================================

  notice_t                        notice_word;
  logic                           notice_push_ready;
  logic    [NoticeCountWidth-1:0] notice_count;

  always_comb begin
    notice_word        = '0;
    notice_word.l1id   = acted.l1id;
    notice_word.handle = write_q.handle;
    notice_word.gen    = acted.gen;
    notice_word.epoch  = acted.epoch;
    notice_word.node   = acted.node;
  end

  // Room is checked when the retry enters, and it is the only notice in flight.
  assign notice_room = notice_push_ready;

  lrb_fifo #(
      .DEPTH (NoticeDepth),
      .data_t(notice_t)
  ) u_notice (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(reassigned),
      .push_ready_o(notice_push_ready),
      .push_data_i (notice_word),
      .pop_valid_o (notice_valid_o),
      .pop_ready_i (notice_ready_i),
      .pop_data_o  (notice_o),
      .count_o     (notice_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Node health is kept by the dispatcher
  logic unused_config;
  assign unused_config = ^cfg_i.dead_misses;

  // Read only by the assertions, and the forced bit of an input word is ignored
  logic unused_checks;
  assign unused_checks = out_push_ready ^ dec_in.forced ^ (^notice_count) ^ pass_start;

  // Outputs take the fields of the acted entry, not its flags or time
  logic unused_acted;
  assign unused_acted = ^{acted.valid, acted.queued, acted.due, acted.reassigns, acted.stamp};
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dec_out_tvalid_o && !dec_out_tready_i |=>
      dec_out_tvalid_o && $stable(
      dec_out_tdata_o
  ))
  else $error("lrb_decide: output beat dropped or changed before it was taken");

  a_quiesce_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiesce_i |-> !dec_hold && !sweep_issue && !retry_issue)
  else $error("lrb_decide: sweep or retry under quiesce");

  // Outside a flush the input stage always finds its room in the output FIFO
  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !quiesce_i && (dec_take || retry_issue) |->
      (32'(out_count) + 32'(in_flight) + StageDepth) < OutDepth)
  else $error("lrb_decide: table entry with no room kept for the input stage");

  a_quiet_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i && $past(
      quiesce_i
  ) && quiet_o |-> !read_valid_q && !check_valid_q)
  else $error("lrb_decide: quiet with an operation in the table pipeline");

  a_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_take && dec_take))
  else $error("lrb_decide: allocation and decision entered together");

  a_credit_per_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (credit_ret_valid_o == (evt_o.forwarded || evt_o.forced || evt_o.reassigned)) &&
      (out_push == (evt_o.forwarded || evt_o.forced)) &&
      (free_push == (evt_o.forwarded || evt_o.forced)) &&
      (credit_ret_miss_o == (evt_o.forced || evt_o.reassigned)) && $onehot0(
      {evt_o.forwarded, evt_o.forced, evt_o.reassigned}
  ))
  else $error("lrb_decide: credit return, output, free push and events disagree");

  // The new node is charged in the check cycle, the old one returned a cycle later
  a_move_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> ($past(
      move_valid_o
  ) == evt_o.reassigned) && (!evt_o.reassigned || (acted.node == $past(
      move_node_o
  ))))
  else $error("lrb_decide: reassignment without its move, or to another node");

  a_move_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_valid_o |-> (move_node_o != retry_node_q) && notice_push_ready)
  else $error("lrb_decide: reassignment to its own node %0d or without notice room", move_node_o);

  a_retry_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_check && retry_live |-> current.valid && current.queued && current.due &&
      (check_q.handle == retry_handle_q) && (current.node == retry_node_q) &&
      (current.reassigns == retry_reassigns_q))
  else $error("lrb_decide: retry of handle %0d found its entry changed", check_q.handle);

  // Shadow of the entries in use: every allocation is closed exactly once,
  // by a forwarded decision or a forced accept.
  logic live_q[Handles];
  int live_count;
  int allocs_in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < int'(Handles); h++) begin
        live_q[h] <= 1'b0;
      end
      live_count <= 0;
    end else begin
      if (write_valid_q && (write_q.kind == OP_ALLOC)) begin
        live_q[AddrWidth'(write_q.handle)] <= 1'b1;
      end
      if (free_push) begin
        live_q[AddrWidth'(free_push_handle)] <= 1'b0;
      end
      live_count <= live_count + int'(write_valid_q && (write_q.kind == OP_ALLOC)) -
          int'(free_push);
    end
  end

  assign allocs_in_flight = int'(read_valid_q && (read_q.kind == OP_ALLOC)) +
      int'(check_valid_q && (check_q.kind == OP_ALLOC)) +
      int'(write_valid_q && (write_q.kind == OP_ALLOC));

  a_alloc_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_valid_q && (write_q.kind == OP_ALLOC) |-> !live_q[AddrWidth'(write_q.handle)])
  else $error("lrb_decide: handle %0d allocated while in use", write_q.handle);

  a_close_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (free_push || reassigned) |-> live_q[AddrWidth'(write_q.handle)])
  else $error("lrb_decide: handle %0d closed or moved while not in use", write_q.handle);

  a_live_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      live_count + allocs_in_flight == int'(used_o))
  else
    $error(
        "lrb_decide: %0d entries live and %0d allocating, used %0d",
        live_count,
        allocs_in_flight,
        used_o
    );

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_push_ready)
  else $error("lrb_decide: output FIFO overflow");

  a_read_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!even_re || (count_t'({read_q.handle[HANDLE_W-1:1], 1'b0}) < fresh_q)) &&
      (!odd_re || (count_t'({read_q.handle[HANDLE_W-1:1], 1'b1}) < fresh_q)) &&
      (!table_re || (count_t'(read_q.handle) < fresh_q)))
  else $error("lrb_decide: table read of handle %0d, never issued", read_q.handle);

  a_own_half :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid_q && !((read_q.kind == OP_SWEEP) && !read_q.retry) |->
      (read_q.banks == (read_q.handle[0] ? 2'b10 : 2'b01)) || (read_q.kind == OP_ALLOC))
  else $error("lrb_decide: single read of handle %0d covers the wrong bank", read_q.handle);

  a_write_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!table_we[0] || (count_t'({write_q.handle[HANDLE_W-1:1], 1'b0}) < fresh_q)) &&
      (!table_we[1] || (count_t'({write_q.handle[HANDLE_W-1:1], 1'b1}) < fresh_q)))
  else $error("lrb_decide: table write of pair %0d, never issued", write_q.handle >> 1);

  a_sweep_marks_own_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (even_mark || odd_mark) |-> ((check_q.banks & {odd_mark, even_mark}) == {odd_mark, even_mark}))
  else $error("lrb_decide: sweep marked pair %0d outside its read", check_pair);

  // Shadow of the queued entries: each overdue entry is queued once and
  // acted on once, and only a queued entry is reassigned or forced.
  logic queued_q[Handles];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < int'(Handles); h++) begin
        queued_q[h] <= 1'b0;
      end
    end else begin
      if (forward || forced || reassigned) begin
        queued_q[AddrWidth'(write_q.handle)] <= 1'b0;
      end
      for (int b = 0; b < 2; b++) begin
        if (queue_push[b]) begin
          queued_q[AddrWidth'(queue_push_handle[b])] <= 1'b1;
        end
      end
    end
  end

  // An entry moved in the write stage may be queued again at once
  logic [1:0] queued_before;

  for (genvar b = 0; b < 2; b++) begin : g_queued_before
    assign queued_before[b] = queued_q[AddrWidth'(queue_push_handle[b])] &&
        !((forward || forced || reassigned) && (write_q.handle == queue_push_handle[b]));
  end

  a_queue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (queue_push & queued_before) == 2'b00)
  else $error("lrb_decide: pair %0d queued while already queued", check_pair);

  a_act_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (forced || reassigned) |-> queued_q[AddrWidth'(write_q.handle)])
  else $error("lrb_decide: handle %0d forced or moved without being queued", write_q.handle);

  a_retry_acts_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (move || force_accept) |-> queued_q[AddrWidth'(retry_handle_q)])
  else $error("lrb_decide: retry of handle %0d, not queued", retry_handle_q);

  // A retry that makes no move and no forced accept leaves only an entry
  // freed by a forwarded decision, never a stranded queued one
  a_drop_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (retry_done && !move && !force_accept) |->
      !queued_q[AddrWidth'(retry_handle_q)] || (kill && (write_q.handle == retry_handle_q)))
  else $error("lrb_decide: retry of queued handle %0d dropped", retry_handle_q);

  // Every queued entry has exactly one live queue entry. An acted entry
  // leaves the queue in its check cycle and the shadow one cycle later.
  int queued_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_count <= 0;
    end else begin
      queued_count <= queued_count + int'(queue_push[0]) + int'(queue_push[1]) -
          int'((forward || forced || reassigned) && queued_q[AddrWidth'(write_q.handle)]);
    end
  end

  a_queued_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queued_count == $countones(
      u_queue.live_q
  ) + int'(forced || reassigned))
  else
    $error(
        "lrb_decide: %0d queued entries, %0d live in the queue",
        queued_count,
        $countones(
            u_queue.live_q
        )
    );

  a_redo_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_redo |-> !move && !force_accept && !head_pop)
  else $error("lrb_decide: retry of handle %0d acted while redone", retry_handle_q);
`endif

endmodule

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
    output dec_evt_t                    evt_o
);

  localparam int unsigned Handles = CFG.handles;
  localparam int unsigned AddrWidth = (Handles > 1) ? $clog2(Handles) : 1;
  localparam int unsigned OutDepth = 8;
  localparam int unsigned NoticeDepth = 2;
  localparam int unsigned NoticeCountWidth = $clog2(NoticeDepth + 1);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned ClockWidth = DEC_TIME_SHIFT + DEC_TIME_W;
  localparam int unsigned ReassignWidth = 4;
  localparam int unsigned FreeCountWidth = $clog2(Handles + 1);

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [HANDLE_W:0] count_t;

  typedef struct packed {
    logic                     valid;
    logic [ReassignWidth-1:0] reassigns;
    logic [DEC_TIME_W-1:0]    stamp;
    logic [EPOCH_W-1:0]       epoch;
    logic [GEN_W-1:0]         gen;
    logic [NODE_W-1:0]        node;
    logic [L1ID_W-1:0]        l1id;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  // The sweep shares the pipeline with allocations and decisions.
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
    logic                  kill;
    logic                  unknown;
    handle_t               handle;
    logic [L1ID_W-1:0]     l1id;
    logic [NODE_W-1:0]     node;
    logic [GEN_W-1:0]      gen;
    logic [EPOCH_W-1:0]    epoch;
    logic [DECISION_W-1:0] decision;
  } op_t;

  typedef struct packed {
    op_kind_e              kind;
    result_e               result;
    logic                  we;
    handle_t               handle;
    entry_t                entry;
    logic [NODE_W-1:0]     old_node;
    logic [DECISION_W-1:0] decision;
  } write_t;

  // ===========================================================================
  // Handle allocation
  // ===========================================================================

  count_t                       fresh_q;
  count_t                       used_q;
  logic                         fresh_avail;
  logic                         free_push;
  logic                         free_push_ready;
  handle_t                      free_push_handle;
  logic                         free_pop_valid;
  logic                         free_pop;
  handle_t                      free_head;
  logic    [FreeCountWidth-1:0] free_count;
  logic                         alloc_take;
  handle_t                      alloc_handle;

  // Never-used handles go first, so nothing depends on the table contents
  // after reset. Recycled handles follow in the order they were freed.
  assign fresh_avail = (fresh_q < count_t'(Handles));
  assign alloc_handle = fresh_avail ? handle_t'(fresh_q) : free_head;
  assign alloc_ready_o = fresh_avail || free_pop_valid;
  assign alloc_take = alloc_valid_i && alloc_ready_o;
  assign free_pop = alloc_take && !fresh_avail;

  always_comb begin
    alloc_rsp_o        = '0;
    alloc_rsp_o.handle = alloc_handle;
  end

  lrb_fifo #(
      .DEPTH (Handles),
      .data_t(handle_t)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_push),
      .push_ready_o(free_push_ready),
      .push_data_i (free_push_handle),
      .pop_valid_o (free_pop_valid),
      .pop_ready_i (free_pop),
      .pop_data_o  (free_head),
      .count_o     (free_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
      used_q  <= '0;
    end else begin
      if (alloc_take && fresh_avail) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (alloc_take != free_push) begin
        used_q <= alloc_take ? used_q + 1'b1 : used_q - 1'b1;
      end
    end
  end

  assign used_o = used_q;

  // ===========================================================================
  // Accept
  // ===========================================================================

  logic                          dec_take;
  logic                          out_room;
  logic      [OutCountWidth-1:0] out_count;
  logic      [              1:0] in_flight;
  dec_word_t                     dec_in;

  logic                          sweep_issue;
  logic                          retry_issue;
  handle_t                       sweep_handle;
  count_t                        sweep_next_q;
  logic                          retry_q;
  logic                          retry_issued_q;
  handle_t                       retry_handle_q;
  logic                          defer;
  logic                          notice_room;

  logic                          read_valid_q;
  op_t                           read_q;
  logic                          check_valid_q;
  op_t                           check_q;
  logic                          write_valid_q;
  write_t                        write_q;

  assign dec_in = dec_word_t'(dec_in_tdata_i);

  // Every decision or sweep in the pipeline may still need an output entry.
  assign in_flight = 2'(read_valid_q && (read_q.kind != OP_ALLOC)) +
      2'(check_valid_q && (check_q.kind != OP_ALLOC)) +
      2'(write_valid_q && (write_q.kind != OP_ALLOC));
  assign out_room = (32'(out_count) + 32'(in_flight)) < OutDepth;

  // Allocations win the pipeline entry, as they come at most once a record.
  assign dec_in_tready_o = !quiesce_i && !alloc_take && out_room;
  assign dec_take = dec_in_tvalid_i && dec_in_tready_o;

  // The sweep takes only cycles that neither allocations nor decisions use.
  // It covers handles below the fresh counter, because the entries above
  // were never written since reset.
  assign sweep_handle = (sweep_next_q < fresh_q) ? handle_t'(sweep_next_q) : '0;
  assign sweep_issue = !alloc_take && !dec_in_tvalid_i && !quiesce_i && out_room &&
      (fresh_q != '0) && !retry_q;

  // An overdue entry that needs a new node is read again once the
  // dispatcher holds a fresh view for it. Only one is pending at a time.
  assign retry_issue = !alloc_take && !dec_in_tvalid_i && !quiesce_i && out_room && retry_q &&
      !retry_issued_q && reassign_ready_i && notice_room;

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
      read_q.kill     <= 1'b0;
      read_q.unknown  <= 1'b0;
      read_q.handle   <= alloc_handle;
      read_q.l1id     <= alloc_req_i.l1id;
      read_q.node     <= alloc_req_i.node;
      read_q.gen      <= '0;
      read_q.epoch    <= cfg_i.epoch;
      read_q.decision <= '0;
    end else if (dec_take) begin
      read_q.kind     <= OP_DECIDE;
      read_q.retry    <= 1'b0;
      read_q.kill     <= 1'b0;
      read_q.unknown  <= (count_t'(dec_in.handle) >= fresh_q);
      read_q.handle   <= dec_in.handle;
      read_q.l1id     <= dec_in.l1id;
      read_q.node     <= dec_in.node;
      read_q.gen      <= dec_in.gen;
      read_q.epoch    <= dec_in.epoch;
      read_q.decision <= dec_in.decision;
    end else begin
      read_q.kind     <= OP_SWEEP;
      read_q.retry    <= retry_issue;
      read_q.kill     <= defer;
      read_q.unknown  <= 1'b0;
      read_q.handle   <= retry_issue ? retry_handle_q : sweep_handle;
      read_q.l1id     <= '0;
      read_q.node     <= '0;
      read_q.gen      <= '0;
      read_q.epoch    <= '0;
      read_q.decision <= '0;
    end
  end

  // A deferred entry cancels the sweep reads behind it, and the sweep
  // starts again after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_next_q   <= '0;
      retry_q        <= 1'b0;
      retry_issued_q <= 1'b0;
      retry_handle_q <= '0;
    end else begin
      if (defer) begin
        sweep_next_q <= count_t'(check_q.handle) + 1'b1;
      end else if (sweep_issue) begin
        sweep_next_q <= count_t'(sweep_handle) + 1'b1;
      end

      if (defer) begin
        retry_q        <= 1'b1;
        retry_handle_q <= check_q.handle;
      end else if (check_valid_q && check_q.retry) begin
        retry_q <= 1'b0;
      end

      if (retry_issue) begin
        retry_issued_q <= 1'b1;
      end else if (check_valid_q && check_q.retry) begin
        retry_issued_q <= 1'b0;
      end
    end
  end

  assign reassign_req_o = retry_q;

  // ===========================================================================
  // Table read
  // ===========================================================================

  logic                  table_re;
  logic [ AddrWidth-1:0] table_raddr;
  logic [EntryWidth-1:0] table_rdata;
  logic                  table_we;
  logic [ AddrWidth-1:0] table_waddr;

  // Handles at or above the fresh counter were never written since reset
  assign table_re    = read_valid_q && (read_q.kind != OP_ALLOC) && !read_q.unknown;
  assign table_raddr = AddrWidth'(read_q.handle);
  assign table_we    = write_valid_q && write_q.we;
  assign table_waddr = AddrWidth'(write_q.handle);

  lrb_ram_1r1w #(
      .DEPTH(Handles),
      .WIDTH(EntryWidth)
  ) u_table (
      .clk_i  (clk_i),
      .we_i   (table_we),
      .waddr_i(table_waddr),
      .wdata_i(write_q.entry),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_rdata)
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
      check_q      <= read_q;
      check_q.kill <= read_q.kill || (defer && (read_q.kind == OP_SWEEP));
    end
  end

  // ===========================================================================
  // Check and update
  // ===========================================================================

  logic    [ClockWidth-1:0] clock_q;
  logic                     last_valid_q;
  handle_t                  last_handle_q;
  entry_t                   last_entry_q;
  entry_t                   current;
  entry_t                   updated;
  result_e                  result;
  logic                     match_key;
  logic    [DEC_TIME_W-1:0] now;
  logic    [DEC_TIME_W-1:0] age;
  logic                     overdue;
  logic                     want_move;
  logic                     best_other;
  logic                     second_other;
  logic    [    NODE_W-1:0] target;
  logic                     write_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clock_q <= '0;
    end else begin
      clock_q <= clock_q + 1'b1;
    end
  end

  // The read missed the writes of the two operations ahead: the one now
  // writing and the one that wrote in the read cycle.
  always_comb begin
    if (write_valid_q && write_q.we && (write_q.handle == check_q.handle)) begin
      current = write_q.entry;
    end else if (last_valid_q && (last_handle_q == check_q.handle)) begin
      current = last_entry_q;
    end else begin
      current = entry_t'(table_rdata);
    end
  end

  assign match_key = (current.l1id == check_q.l1id) && (current.gen == check_q.gen) &&
      (current.epoch == check_q.epoch);

  // Overdue test and the lowest eligible node other than the entry's own
  assign now = clock_q[ClockWidth-1:DEC_TIME_SHIFT];
  assign age = now - current.stamp;
  assign overdue = (check_q.kind == OP_SWEEP) && !check_q.kill && current.valid &&
      (age >= cfg_i.overdue);
  assign want_move = (cfg_i.mode == MODE_REASSIGN) && (current.reassigns < cfg_i.max_reassign);
  assign best_other = reassign_best_valid_i && (reassign_best_i != current.node);
  assign second_other = reassign_second_valid_i && (reassign_second_i != current.node);
  assign target = best_other ? reassign_best_i : reassign_second_i;

  // Only a retried entry may use the candidates, because only then are
  // record picks held off and the view known to be fresh.
  assign defer = check_valid_q && overdue && want_move && !(check_q.retry && reassign_ready_i);

  always_comb begin
    updated = current;
    result  = RES_NONE;
    if (check_q.kind == OP_ALLOC) begin
      updated.valid     = 1'b1;
      updated.reassigns = '0;
      updated.stamp     = now;
      updated.epoch     = check_q.epoch;
      updated.gen       = '0;
      updated.node      = check_q.node;
      updated.l1id      = check_q.l1id;
    end else if (check_q.kind == OP_SWEEP) begin
      if (overdue && want_move && check_q.retry && reassign_ready_i && (best_other || second_other))
      begin
        result            = RES_REASSIGN;
        updated.reassigns = current.reassigns + 1'b1;
        updated.stamp     = now;
        updated.gen       = current.gen + 1'b1;
        updated.node      = target;
      end else if (overdue && !defer) begin
        result        = RES_FORCE;
        updated.valid = 1'b0;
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
      result        = RES_FORWARD;
      updated.valid = 1'b0;
    end
  end

  assign write_entry = (check_q.kind == OP_ALLOC) || (result == RES_FORWARD) ||
      (result == RES_REASSIGN) || (result == RES_FORCE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      write_valid_q <= check_valid_q;
      last_valid_q  <= table_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q) begin
      write_q.kind     <= check_q.kind;
      write_q.result   <= result;
      write_q.we       <= write_entry;
      write_q.handle   <= check_q.handle;
      write_q.entry    <= updated;
      write_q.old_node <= current.node;
      write_q.decision <= (result == RES_FORCE) ? DECISION_W'(1) : check_q.decision;
    end
    if (table_we) begin
      last_handle_q <= write_q.handle;
      last_entry_q  <= write_q.entry;
    end
  end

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

  assign forward            = write_valid_q && (write_q.result == RES_FORWARD);
  assign forced             = write_valid_q && (write_q.result == RES_FORCE);
  assign reassigned         = write_valid_q && (write_q.result == RES_REASSIGN);

  assign free_push          = forward || forced;
  assign free_push_handle   = write_q.handle;

  // A reassignment returns the old node's credit and takes one on the new
  assign credit_ret_valid_o = forward || forced || reassigned;
  assign credit_ret_node_o  = write_q.old_node;
  assign credit_ret_miss_o  = forced || reassigned;
  assign move_valid_o       = reassigned;
  assign move_node_o        = write_q.entry.node;

  always_comb begin
    out_word          = '0;
    out_word.forced   = forced;
    out_word.epoch    = write_q.entry.epoch;
    out_word.decision = write_q.decision;
    out_word.gen      = write_q.entry.gen;
    out_word.node     = write_q.entry.node;
    out_word.handle   = write_q.handle;
    out_word.l1id     = write_q.entry.l1id;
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
      quiet_o <= !(read_valid_q || check_valid_q || alloc_take || dec_take || dec_out_tvalid_o);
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

  // ===========================================================================
  // Reassignment notices
  // ===========================================================================

  notice_t                        notice_word;
  logic                           notice_push_ready;
  logic    [NoticeCountWidth-1:0] notice_count;

  always_comb begin
    notice_word        = '0;
    notice_word.l1id   = write_q.entry.l1id;
    notice_word.handle = write_q.handle;
    notice_word.gen    = write_q.entry.gen;
    notice_word.epoch  = write_q.entry.epoch;
    notice_word.node   = write_q.entry.node;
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
  assign unused_checks = (^free_count) ^ out_push_ready ^ free_push_ready ^ dec_in.forced ^
      (^notice_count);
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

  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_ready_o && !alloc_valid_i |=> alloc_ready_o && $stable(
      alloc_rsp_o
  ))
  else $error("lrb_decide: offered handle withdrawn or changed");

  a_quiesce_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i |-> !dec_in_tready_o)
  else $error("lrb_decide: decision accepted under quiesce");

  a_one_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(alloc_take && dec_take))
  else $error("lrb_decide: allocation and decision entered together");

  a_credit_per_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (credit_ret_valid_o == (evt_o.forwarded || evt_o.forced || evt_o.reassigned)) &&
      (out_push == (evt_o.forwarded || evt_o.forced)) &&
      (free_push == (evt_o.forwarded || evt_o.forced)) &&
      (credit_ret_miss_o == (evt_o.forced || evt_o.reassigned)) &&
      (move_valid_o == evt_o.reassigned) && $onehot0(
      {evt_o.forwarded, evt_o.forced, evt_o.reassigned}
  ))
  else $error("lrb_decide: credit return, output, free push and events disagree");

  a_move_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      move_valid_o |-> (move_node_o != credit_ret_node_o) && notice_push_ready)
  else $error("lrb_decide: reassignment to its own node %0d or without notice room", move_node_o);

  a_retry_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(retry_issue && (sweep_issue || retry_issued_q)) && !(sweep_issue && retry_q) &&
      !(defer && check_q.kill))
  else $error("lrb_decide: sweep and retry entered together");

  a_retry_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_issued_q |-> retry_q && reassign_req_o)
  else $error("lrb_decide: retry in flight without its request");

  a_sweep_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_issue |-> (count_t'(sweep_handle) < fresh_q))
  else $error("lrb_decide: sweep of handle %0d, never issued", sweep_handle);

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
      live_count + allocs_in_flight == int'(used_q))
  else
    $error(
        "lrb_decide: %0d entries live and %0d allocating, used %0d",
        live_count,
        allocs_in_flight,
        used_q
    );

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_push |-> out_push_ready)
  else $error("lrb_decide: output FIFO overflow");

  a_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push |-> free_push_ready)
  else $error("lrb_decide: free list overflow");

  a_free_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fresh_q <= count_t'(Handles)) && (32'(used_q) + 32'(free_count) == 32'(fresh_q)))
  else $error("lrb_decide: fresh %0d, used %0d and free %0d disagree", fresh_q, used_q, free_count);

  a_read_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_re |-> (count_t'(read_q.handle) < fresh_q))
  else $error("lrb_decide: table read of handle %0d, never issued", read_q.handle);

  a_write_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      table_we |-> (count_t'(write_q.handle) < fresh_q))
  else $error("lrb_decide: table write of handle %0d, never issued", write_q.handle);
`endif

endmodule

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
    RES_WRONG_NODE = 3'd5
  } result_e;

  typedef struct packed {
    op_kind_e              kind;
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

  logic                          read_valid_q;
  op_t                           read_q;
  logic                          check_valid_q;
  op_t                           check_q;
  logic                          write_valid_q;
  write_t                        write_q;

  assign dec_in = dec_word_t'(dec_in_tdata_i);

  // Every decision in the pipeline may still need an output entry.
  assign in_flight = 2'(read_valid_q && (read_q.kind == OP_DECIDE)) +
      2'(check_valid_q && (check_q.kind == OP_DECIDE)) +
      2'(write_valid_q && (write_q.kind == OP_DECIDE));
  assign out_room = (32'(out_count) + 32'(in_flight)) < OutDepth;

  // Allocations win the pipeline entry, as they come at most once a record.
  assign dec_in_tready_o = !quiesce_i && !alloc_take && out_room;
  assign dec_take = dec_in_tvalid_i && dec_in_tready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= alloc_take || dec_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take) begin
      read_q.kind     <= OP_ALLOC;
      read_q.unknown  <= 1'b0;
      read_q.handle   <= alloc_handle;
      read_q.l1id     <= alloc_req_i.l1id;
      read_q.node     <= alloc_req_i.node;
      read_q.gen      <= '0;
      read_q.epoch    <= cfg_i.epoch;
      read_q.decision <= '0;
    end else if (dec_take) begin
      read_q.kind     <= OP_DECIDE;
      read_q.unknown  <= (count_t'(dec_in.handle) >= fresh_q);
      read_q.handle   <= dec_in.handle;
      read_q.l1id     <= dec_in.l1id;
      read_q.node     <= dec_in.node;
      read_q.gen      <= dec_in.gen;
      read_q.epoch    <= dec_in.epoch;
      read_q.decision <= dec_in.decision;
    end
  end

  // ===========================================================================
  // Table read
  // ===========================================================================

  logic                  table_re;
  logic [ AddrWidth-1:0] table_raddr;
  logic [EntryWidth-1:0] table_rdata;
  logic                  table_we;
  logic [ AddrWidth-1:0] table_waddr;

  // Handles at or above the fresh counter were never written since reset
  assign table_re    = read_valid_q && (read_q.kind == OP_DECIDE) && !read_q.unknown;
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
      check_q <= read_q;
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

  always_comb begin
    updated = current;
    result  = RES_NONE;
    if (check_q.kind == OP_ALLOC) begin
      updated.valid     = 1'b1;
      updated.reassigns = '0;
      updated.stamp     = clock_q[ClockWidth-1:DEC_TIME_SHIFT];
      updated.epoch     = check_q.epoch;
      updated.gen       = '0;
      updated.node      = check_q.node;
      updated.l1id      = check_q.l1id;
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
      write_q.we       <= (check_q.kind == OP_ALLOC) || (result == RES_FORWARD);
      write_q.handle   <= check_q.handle;
      write_q.entry    <= updated;
      write_q.decision <= check_q.decision;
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
  logic      out_push;
  logic      out_push_ready;
  dec_word_t out_word;
  logic      out_pop_valid;
  dec_word_t out_head;
  logic      out_held_q;

  assign forward            = write_valid_q && (write_q.result == RES_FORWARD);

  assign free_push          = forward;
  assign free_push_handle   = write_q.handle;

  assign credit_ret_valid_o = forward;
  assign credit_ret_node_o  = write_q.entry.node;

  always_comb begin
    out_word          = '0;
    out_word.forced   = 1'b0;
    out_word.epoch    = write_q.entry.epoch;
    out_word.decision = write_q.decision;
    out_word.gen      = write_q.entry.gen;
    out_word.node     = write_q.entry.node;
    out_word.handle   = write_q.handle;
    out_word.l1id     = write_q.entry.l1id;
  end

  assign out_push = forward;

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
    evt_o.unknown    = write_valid_q && (write_q.result == RES_UNKNOWN);
    evt_o.stale      = write_valid_q && (write_q.result == RES_STALE);
    evt_o.duplicate  = write_valid_q && (write_q.result == RES_DUPLICATE);
    evt_o.wrong_node = write_valid_q && (write_q.result == RES_WRONG_NODE);
  end

  // ===========================================================================
  // Overdue sweep
  // ===========================================================================

  // The sweep is not part of this release. No notice is sent and the sweep
  // fields of the configuration are not read.
  assign notice_valid_o = 1'b0;
  assign notice_o       = '0;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the overdue sweep
  logic unused_sweep;
  assign unused_sweep = notice_ready_i ^ cfg_i.mode ^ (^cfg_i.overdue) ^ (^cfg_i.max_reassign) ^
      (^cfg_i.dead_misses);

  // Read only by the assertions, and the forced bit of an input word is ignored
  logic unused_checks;
  assign unused_checks = (^free_count) ^ out_push_ready ^ free_push_ready ^ dec_in.forced;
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

  a_credit_per_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (credit_ret_valid_o == evt_o.forwarded) && (out_push == evt_o.forwarded) &&
      (free_push == evt_o.forwarded))
  else $error("lrb_decide: credit return, output and free push disagree");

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

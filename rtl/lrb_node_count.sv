// ============================================================================
// lrb_node_count.sv
// One group of per-node counters in RAM
// ============================================================================

module lrb_node_count
  import lrb_pkg::*;
#(
    parameter int unsigned NODES    = 256,
    parameter int unsigned COUNTERS = 1,
    localparam int unsigned SelW = (COUNTERS > 1) ? $clog2(COUNTERS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Clears the counters while high, the pass starts when it falls
    input  logic hold_i,
    output logic pass_done_o,

    // Increments, one node per cycle
    input logic                inc_valid_i,
    input logic [  NODE_W-1:0] inc_node_i,
    input logic [COUNTERS-1:0] inc_mask_i,

    // Read, a level held until done
    input  logic                  rd_valid_i,
    input  logic [    NODE_W-1:0] rd_node_i,
    input  logic [      SelW-1:0] rd_sel_i,
    output logic                  rd_done_o,
    output logic [APB_DATA_W-1:0] rd_data_o
);

  localparam int unsigned CountW = 32;
  localparam int unsigned WordW = CountW * COUNTERS;
  localparam int unsigned AddrW = (NODES > 1) ? $clog2(NODES) : 1;
  localparam int unsigned PassW = $clog2(NODES + 1);
  localparam int unsigned DeltaW = 2;
  localparam logic [PassW-1:0] PassEnd = PassW'(NODES);

  typedef logic [COUNTERS-1:0][CountW-1:0] word_t;
  typedef logic [COUNTERS-1:0][DeltaW-1:0] delta_t;

  typedef struct packed {
    logic                valid;
    logic [AddrW-1:0]    node;
    logic [COUNTERS-1:0] mask;
  } inc_t;

  typedef struct packed {
    logic             valid;
    logic             read;
    logic [AddrW-1:0] node;
    delta_t           delta;
  } op_t;

  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] node;
    word_t            value;
  } write_t;

  typedef struct packed {
    logic                valid;
    logic [AddrW-1:0]    node;
    logic [COUNTERS-1:0] bits;
  } defer_t;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  inc_t inc_q;

  // Increments for nodes beyond the node count are not counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q.valid <= inc_valid_i && (inc_mask_i != '0) && (32'(inc_node_i) < NODES) && !hold_i;
      inc_q.node  <= inc_node_i[AddrW-1:0];
      inc_q.mask  <= inc_mask_i;
    end
  end

  // ==========================================================================
  // Read stage and slot sharing
  // ==========================================================================

  // The clearing pass and a software read take the RAM slot from an
  // increment, which is then deferred: its mask is set in the node's deferred
  // bits and added by the next increment of that node, or by a read of it.
  // A slot is not taken when the increment finds one of its counters already
  // deferred. It then carries the deferred bits along and clears them, so
  // every refused slot empties one node and a read waits at most one cycle
  // per node.
  logic   [   PassW-1:0]               pass_q;
  logic                                pass_done;
  logic                                read_busy_q;
  logic                                read_wait;
  logic                                read_take;
  logic                                clash;
  logic                                steal;
  logic   [    SelW-1:0]               sel_q;
  logic   [   NODES-1:0][COUNTERS-1:0] deferred_q;
  logic   [COUNTERS-1:0]               inc_deferred;
  defer_t                              defer_q;
  op_t                                 op_r;
  op_t                                 op_x_q;
  op_t                                 op_y_q;

  assign pass_done = (pass_q == PassEnd);
  assign read_wait = rd_valid_i && (32'(rd_node_i) < NODES) && !read_busy_q && pass_done && !hold_i;

  // The deferred bits of a node are written one cycle after the slot is
  // decided, from defer_q, so the slot decision does not drive every node's
  // bits. An increment looks up its bits as it enters, and the pending write
  // is forwarded at both steps.
  logic [COUNTERS-1:0] inc_lookup_q;

  always_ff @(posedge clk_i) begin
    inc_lookup_q <= (defer_q.valid && defer_q.node == inc_node_i[AddrW-1:0]) ? defer_q.bits :
        deferred_q[inc_node_i[AddrW-1:0]];
  end

  assign inc_deferred = (defer_q.valid && defer_q.node == inc_q.node) ? defer_q.bits : inc_lookup_q;
  assign clash = inc_q.valid && ((inc_deferred & inc_q.mask) != '0);
  assign steal = (read_wait || !pass_done) && !clash && !hold_i;
  assign read_take = read_wait && steal;

  always_comb begin
    op_r = '0;
    if (read_take) begin
      op_r.valid = 1'b1;
      op_r.read  = 1'b1;
      op_r.node  = rd_node_i[AddrW-1:0];
    end else if (inc_q.valid && !steal) begin
      op_r.valid = 1'b1;
      op_r.node  = inc_q.node;
      for (int c = 0; c < int'(COUNTERS); c++) begin
        op_r.delta[c] = DeltaW'(inc_q.mask[c]) + DeltaW'(inc_deferred[c]);
      end
    end
    if (hold_i) begin
      op_r.valid = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deferred_q  <= '0;
      defer_q     <= '0;
      read_busy_q <= 1'b0;
      sel_q       <= '0;
    end else if (hold_i) begin
      deferred_q  <= '0;
      defer_q     <= '0;
      read_busy_q <= 1'b0;
    end else begin
      defer_q.valid <= inc_q.valid;
      defer_q.node  <= inc_q.node;
      defer_q.bits  <= steal ? (inc_deferred | inc_q.mask) : '0;
      if (defer_q.valid) begin
        deferred_q[defer_q.node] <= defer_q.bits;
      end
      if (!rd_valid_i) begin
        read_busy_q <= 1'b0;
      end else if (read_take) begin
        read_busy_q <= 1'b1;
        sel_q       <= rd_sel_i;
      end
    end
  end

  // ==========================================================================
  // RAM
  // ==========================================================================

  logic              ram_we;
  logic  [AddrW-1:0] ram_waddr;
  word_t             ram_wdata;
  word_t             ram_rdata;

  lrb_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (op_r.valid),
      .raddr_i(op_r.node),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Source stage
  // ==========================================================================

  // A node not yet reached by the pass and not written since the reset reads
  // as zero. The three writes still in flight when the RAM was read are
  // forwarded, the newest first. The source is registered before the add,
  // so the RAM output and the adder never share a cycle.
  logic   [   NODES-1:0] cleared_q;
  write_t                write_q;
  word_t                 last_value_q;
  word_t                 value_q;
  word_t                 updated;
  word_t                 source;
  logic                  from_update;
  logic                  from_write;
  logic                  from_last;
  logic                  from_zero;
  logic                  from_update_q;
  logic                  from_write_q;
  logic                  from_last_q;
  logic                  from_zero_q;
  logic   [COUNTERS-1:0] read_deferred_q;
  logic                  read_update_q;
  logic                  read_write_q;
  logic                  read_last_q;
  logic                  read_zero_q;

  // In the next cycle the op now in the source stage is in the add stage,
  // the op now in the add stage is in the write register, and this cycle's
  // write is the last one.
  // Both candidate nodes are compared and looked up while the slot is still
  // being decided, and the slot decision only selects.
  logic   [   AddrW-1:0] read_node;
  logic   [         1:0] hit_update;
  logic   [         1:0] hit_write;
  logic   [         1:0] hit_last;
  logic   [         1:0] hit_zero;

  assign read_node     = rd_node_i[AddrW-1:0];

  assign hit_update[0] = op_x_q.valid && !op_x_q.read && (op_x_q.node == inc_q.node);
  assign hit_update[1] = op_x_q.valid && !op_x_q.read && (op_x_q.node == read_node);
  assign hit_write[0]  = op_y_q.valid && !op_y_q.read && (op_y_q.node == inc_q.node);
  assign hit_write[1]  = op_y_q.valid && !op_y_q.read && (op_y_q.node == read_node);
  assign hit_last[0]   = ram_we && (ram_waddr == inc_q.node);
  assign hit_last[1]   = ram_we && (ram_waddr == read_node);
  assign hit_zero[0]   = !cleared_q[inc_q.node];
  assign hit_zero[1]   = !cleared_q[read_node];

  assign from_update   = hit_update[read_take];
  assign from_write    = hit_write[read_take];
  assign from_last     = hit_last[read_take];
  assign from_zero     = hit_zero[read_take];

  always_comb begin
    if (from_update_q) begin
      source = updated;
    end else if (from_write_q) begin
      source = write_q.value;
    end else if (from_last_q) begin
      source = last_value_q;
    end else if (from_zero_q) begin
      source = '0;
    end else begin
      source = ram_rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_x_q        <= '0;
      op_y_q        <= '0;
      from_update_q <= 1'b0;
      from_write_q  <= 1'b0;
      from_last_q   <= 1'b0;
      from_zero_q   <= 1'b0;
      read_update_q <= 1'b0;
      read_write_q  <= 1'b0;
      read_last_q   <= 1'b0;
      read_zero_q   <= 1'b0;
    end else if (hold_i) begin
      op_x_q <= '0;
      op_y_q <= '0;
    end else begin
      op_x_q        <= op_r;
      op_y_q        <= op_x_q;
      from_update_q <= from_update;
      from_write_q  <= from_write;
      from_last_q   <= from_last;
      from_zero_q   <= from_zero;
      read_update_q <= from_update && read_take;
      read_write_q  <= from_write && read_take;
      read_last_q   <= from_last && read_take;
      read_zero_q   <= from_zero && read_take;
    end
  end

  // The deferred bits are sampled one cycle after the read took its slot.
  // Increments deferred up to then are in them, and those carried along
  // since are in the forwarded value.
  // A read picks its counter here, so only the add of the deferred bit
  // follows in the next stage. The counter is picked from each candidate
  // first, and the read has its own copy of the forwarding flags, because
  // the flags of the update path each drive every bit of the word.
  logic [CountW-1:0] read_value_q;
  logic [CountW-1:0] read_source;
  logic [CountW-1:0] read_updated;
  logic [CountW-1:0] read_written;
  logic [CountW-1:0] read_last;
  logic [CountW-1:0] read_ram;

  always_comb begin
    read_updated = '0;
    read_written = '0;
    read_last    = '0;
    read_ram     = '0;
    for (int c = 0; c < int'(COUNTERS); c++) begin
      read_updated |= updated[c] & {CountW{32'(sel_q) == c}};
      read_written |= write_q.value[c] & {CountW{32'(sel_q) == c}};
      read_last |= last_value_q[c] & {CountW{32'(sel_q) == c}};
      read_ram |= ram_rdata[c] & {CountW{32'(sel_q) == c}};
    end
    if (read_update_q) begin
      read_source = read_updated;
    end else if (read_write_q) begin
      read_source = read_written;
    end else if (read_last_q) begin
      read_source = read_last;
    end else if (read_zero_q) begin
      read_source = '0;
    end else begin
      read_source = read_ram;
    end
  end

  always_ff @(posedge clk_i) begin
    value_q <= source;
    if (op_x_q.valid && op_x_q.read) begin
      read_value_q <= read_source;
      read_deferred_q <= (defer_q.valid && defer_q.node == op_x_q.node) ? defer_q.bits :
          deferred_q[op_x_q.node];
    end
  end

  // ==========================================================================
  // Add stage
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < int'(COUNTERS); c++) begin
      updated[c] = value_q[c] + CountW'(op_y_q.delta[c]);
    end
  end

  // ==========================================================================
  // Write stage and clearing pass
  // ==========================================================================

  // The pass writes zero in cycles without an update to write, and skips a
  // node that an update has already written.
  logic pass_write;
  logic pass_step;

  assign pass_step  = !pass_done && !write_q.valid && !hold_i;
  assign pass_write = pass_step && !cleared_q[AddrW'(pass_q)];

  assign ram_we     = (write_q.valid && !hold_i) || pass_write;
  assign ram_waddr  = write_q.valid ? write_q.node : AddrW'(pass_q);
  assign ram_wdata  = write_q.valid ? write_q.value : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q      <= '0;
      last_value_q <= '0;
      cleared_q    <= '0;
      pass_q       <= '0;
    end else if (hold_i) begin
      write_q      <= '0;
      last_value_q <= '0;
      cleared_q    <= '0;
      pass_q       <= '0;
    end else begin
      write_q.valid <= op_y_q.valid && !op_y_q.read;
      write_q.node  <= op_y_q.node;
      write_q.value <= updated;
      last_value_q  <= ram_wdata;
      if (ram_we) begin
        cleared_q[ram_waddr] <= 1'b1;
      end
      if (pass_step) begin
        pass_q <= pass_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read result
  // ==========================================================================

  logic                  rd_done_q;
  logic [APB_DATA_W-1:0] rd_data_q;
  logic                  selected_deferred;

  always_comb begin
    selected_deferred = 1'b0;
    for (int c = 0; c < int'(COUNTERS); c++) begin
      selected_deferred |= read_deferred_q[c] && (32'(sel_q) == c);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_done_q <= 1'b0;
      rd_data_q <= '0;
    end else begin
      rd_done_q <= op_y_q.valid && op_y_q.read && !hold_i;
      if (op_y_q.valid && op_y_q.read) begin
        rd_data_q <= read_value_q + CountW'(selected_deferred);
      end
    end
  end

  assign rd_done_o   = rd_done_q;
  assign rd_data_o   = rd_data_q;
  assign pass_done_o = pass_done;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pass_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_q <= PassEnd)
  else $error("lrb_node_count: pass past the last node");

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_q.valid && pass_write))
  else $error("lrb_node_count: pass and update write in one cycle");

  a_read_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_take |-> pass_done)
  else $error("lrb_node_count: read started before the pass ended");

  a_read_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_done_q |=> !rd_done_q)
  else $error("lrb_node_count: two read results in a row");

  a_node_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_x_q.valid |-> (32'(op_x_q.node) < NODES))
  else $error("lrb_node_count: node %0d beyond the node count", op_x_q.node);

  a_written_is_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni || hold_i)
      write_q.valid |=> cleared_q[$past(
      write_q.node
  )])
  else $error("lrb_node_count: written node not marked");

  a_increment_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inc_q.valid && !hold_i |-> steal || (op_r.valid && !op_r.read && op_r.node == inc_q.node))
  else $error("lrb_node_count: increment neither issued nor deferred");

  a_sources_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_r.valid |-> from_update == (op_x_q.valid && !op_x_q.read && op_x_q.node == op_r.node) &&
      from_write == (op_y_q.valid && !op_y_q.read && op_y_q.node == op_r.node) &&
      from_last == (ram_we && ram_waddr == op_r.node) && from_zero == !cleared_q[op_r.node])
  else $error("lrb_node_count: forwarding flags do not match the issued node");

  a_deferred_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inc_q.valid && steal |=> defer_q.valid && defer_q.node == $past(
      inc_q.node
  ) && ((defer_q.bits & $past(
      inc_q.mask
  )) == $past(
      inc_q.mask
  )))
  else $error("lrb_node_count: deferred increment not recorded");

  // Slot bounds: the pass ends within two cycles per node of the datapath
  // becoming active, and a read waits at most one cycle per node.
  int unsigned active_cycles;
  int unsigned read_wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_cycles    <= 0;
      read_wait_cycles <= 0;
    end else begin
      active_cycles    <= hold_i ? 0 : active_cycles + 1;
      read_wait_cycles <= (read_wait && !read_take) ? read_wait_cycles + 1 : 0;
    end
  end

  a_pass_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !pass_done && !hold_i |-> active_cycles < 2 * NODES + 4)
  else $error("lrb_node_count: pass still running %0d cycles after the reset", active_cycles);

  a_read_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_wait_cycles <= NODES)
  else $error("lrb_node_count: read refused a slot for %0d cycles", read_wait_cycles);
`endif

endmodule

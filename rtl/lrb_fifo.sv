// =============================================================================
// lrb_fifo.sv
// First-word-fall-through FIFO
// =============================================================================

module lrb_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter type data_t = logic [7:0],
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_valid_i,
    output logic                   push_ready_o,
    input  data_t                  push_data_i,
    output logic                   pop_valid_o,
    input  logic                   pop_ready_i,
    output data_t                  pop_data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam int unsigned DataWidth = $bits(data_t);
  localparam int unsigned FlopLimit = 4096;
  localparam int unsigned PtrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(DEPTH - 1);

  // A word spends three cycles passing the RAM, so fewer than four entries
  // cannot pop every cycle. Short wide FIFOs stay in flops for that reason.
  localparam bit UseRam = (DEPTH * DataWidth > FlopLimit) && (DEPTH >= 4);

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] count_q;
  logic                  full;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  assign full = (count_q == CountWidth'(DEPTH));
  // Ready ignores a pop in the same cycle, so DEPTH 1 passes a word every other cycle.
  assign push_ready_o = !full;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  if (!UseRam) begin : g_flops

    // ---------------------------------------------------------------------------
    // Storage in flops
    // ---------------------------------------------------------------------------

    data_t                mem_q    [DEPTH];
    logic  [PtrWidth-1:0] wr_ptr_q;
    logic  [PtrWidth-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= (wr_ptr_q == LastEntry) ? '0 : wr_ptr_q + 1'b1;
        end
        if (pop) begin
          rd_ptr_q <= (rd_ptr_q == LastEntry) ? '0 : rd_ptr_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= push_data_i;
      end
    end

    assign pop_valid_o = (count_q != '0);
    assign pop_data_o  = mem_q[rd_ptr_q];

  end else begin : g_ram

    // ---------------------------------------------------------------------------
    // RAM with a two-entry output stage
    // ---------------------------------------------------------------------------

    // The RAM read takes a cycle, so two output registers are needed to pop
    // every cycle. A push that finds the RAM empty goes straight to the output
    // stage, behind the read data if a read is in flight. Sent to the RAM
    // instead, it would leave the head empty for a cycle once the stage drains.
    logic  [  PtrWidth-1:0] wr_ptr_q;
    logic  [  PtrWidth-1:0] rd_ptr_q;
    logic  [CountWidth-1:0] ram_count_q;
    logic                   read_pending_q;
    logic  [           1:0] out_count_q;
    data_t                  out_q                [2];

    logic  [           1:0] out_after_pop;
    logic  [           1:0] bypass_slot;
    logic                   ram_empty;
    logic                   room_after_pop;
    logic                   room_kept;
    logic                   room;
    logic                   bypass;
    logic                   ram_write;
    logic                   ram_read;
    logic  [CountWidth-1:0] ram_count_after_read;
    logic  [CountWidth-1:0] ram_count_kept;
    logic  [ DataWidth-1:0] ram_rdata;

    // Room in the output stage for one more word, counting the read in flight.
    // The pop arrives late, so both cases are formed ahead and the pop selects.
    assign out_after_pop = out_count_q - 2'(pop);
    assign bypass_slot = out_after_pop + 2'(read_pending_q);
    assign ram_empty = (ram_count_q == '0);
    assign room_after_pop = (3'(out_count_q) + 3'(read_pending_q)) < 3'd3;
    assign room_kept = (3'(out_count_q) + 3'(read_pending_q)) < 3'd2;
    assign room = pop ? room_after_pop : room_kept;

    assign bypass = push && ram_empty && room;
    assign ram_write = push && !bypass;
    assign ram_read = !ram_empty && room;

    assign ram_count_kept = ram_count_q + CountWidth'(push);
    assign ram_count_after_read = ram_empty ? '0 : ram_count_q + CountWidth'(push) - 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q       <= '0;
        rd_ptr_q       <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_q <= (wr_ptr_q == LastEntry) ? '0 : wr_ptr_q + 1'b1;
        end
        if (ram_read) begin
          rd_ptr_q <= (rd_ptr_q == LastEntry) ? '0 : rd_ptr_q + 1'b1;
        end
        ram_count_q    <= room ? ram_count_after_read : ram_count_kept;
        read_pending_q <= ram_read;
      end
    end

    lrb_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(DataWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .waddr_i(wr_ptr_q),
        .wdata_i(push_data_i),
        .re_i   (ram_read),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    // Output stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_count_q <= '0;
      end else begin
        out_count_q <= bypass_slot + 2'(bypass);
      end
    end

    always_ff @(posedge clk_i) begin
      if (pop) begin
        out_q[0] <= out_q[1];
      end
      if (read_pending_q) begin
        out_q[out_after_pop[0]] <= data_t'(ram_rdata);
      end
      if (bypass) begin
        out_q[bypass_slot[0]] <= push_data_i;
      end
    end

    assign pop_valid_o = (out_count_q != '0);
    assign pop_data_o  = out_q[0];

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH)
  else $error("lrb_fifo: count %0d past depth %0d", count_q, DEPTH);

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full |-> !push)
  else $error("lrb_fifo: push while full");

  a_no_pop_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == '0) |-> !pop)
  else $error("lrb_fifo: pop while empty");

  if (UseRam) begin : g_ram_checks
    a_ram_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(g_ram.ram_count_q) + 32'(g_ram.out_count_q) + 32'(g_ram.read_pending_q) == 32'(count_q))
    else $error("lrb_fifo: RAM and output stage disagree with count");

    a_out_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) g_ram.out_count_q <= 2'd2)
    else $error("lrb_fifo: output stage overflow");

    a_ram_behind_full_stage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (g_ram.ram_count_q != '0) |-> (32'(g_ram.out_count_q) + 32'(g_ram.read_pending_q) == 2))
    else $error("lrb_fifo: RAM holds words while the output stage has room");
  end

  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_o != '0))
  else $error("lrb_fifo: head empty while the FIFO holds a word");
`endif

endmodule

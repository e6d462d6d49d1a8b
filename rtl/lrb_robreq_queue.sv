// ============================================================================
// lrb_robreq_queue.sv
// Record beat queue whose head never idles
// ============================================================================

module lrb_robreq_queue #(
    parameter int unsigned DEPTH = 128,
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
  localparam int unsigned PtrWidth = $clog2(DEPTH);
  localparam logic [PtrWidth-1:0] LastEntry = PtrWidth'(DEPTH - 1);

  logic                   push;
  logic                   pop;
  logic  [CountWidth-1:0] count_q;
  logic  [  PtrWidth-1:0] wr_ptr_q;
  logic  [  PtrWidth-1:0] rd_ptr_q;
  logic  [CountWidth-1:0] ram_count_q;
  logic                   read_pending_q;
  logic  [           1:0] out_count_q;
  data_t                  out_q               [2];

  logic  [           1:0] out_after_pop;
  logic  [           1:0] bypass_slot;
  logic                   ram_empty;
  logic                   room_after_pop;
  logic                   room_kept;
  logic                   room;
  logic                   bypass;
  logic                   ram_write;
  logic                   ram_read;
  logic  [CountWidth-1:0] ram_count_after_pop;
  logic  [CountWidth-1:0] ram_count_kept;
  logic  [ DataWidth-1:0] ram_rdata;

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  assign push_ready_o = (count_q != CountWidth'(DEPTH));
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

  // ==========================================================================
  // RAM
  // ==========================================================================

  // A push that finds the RAM empty goes to the output stage even while a
  // read is in flight, landing behind the read data. Sent to the RAM, it
  // would leave the head empty for a cycle once the output stage drains.
  // The pop comes late from the map, so each choice is formed for both of
  // its values and selected by it last.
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
  assign ram_count_after_pop = ram_empty ? '0 : ram_count_q + CountWidth'(push) - 1'b1;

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
      ram_count_q    <= room ? ram_count_after_pop : ram_count_kept;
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

  // ==========================================================================
  // Output stage
  // ==========================================================================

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

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH)
  else $error("lrb_robreq_queue: count %0d past depth %0d", count_q, DEPTH);

  a_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !push_ready_o |-> !push)
  else $error("lrb_robreq_queue: push while full");

  a_parts_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(ram_count_q) + 32'(out_count_q) + 32'(read_pending_q) == 32'(count_q))
  else $error("lrb_robreq_queue: RAM and output stage disagree with count");

  a_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_count_q <= 2'd2)
  else $error("lrb_robreq_queue: output stage overflow");

  a_head_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o == (count_q != '0))
  else $error("lrb_robreq_queue: head empty while the queue holds a beat");
`endif

endmodule

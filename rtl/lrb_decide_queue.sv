// =============================================================================
// lrb_decide_queue.sv
// Overdue queue of the decision sweep
// =============================================================================

module lrb_decide_queue
  import lrb_pkg::*;
#(
    parameter int unsigned DEPTH = 32,
    parameter type data_t = logic [7:0],
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic  [           1:0]               push_i,
    input  logic  [           1:0][HANDLE_W-1:0] push_handle_i,
    input  data_t [           1:0]               push_data_i,
    input  logic                                 kill_i,
    input  logic  [  HANDLE_W-1:0]               kill_handle_i,
    output logic                                 head_valid_o,
    output logic                                 head_live_o,
    output logic  [  HANDLE_W-1:0]               head_handle_o,
    output data_t                                head_data_o,
    input  logic                                 pop_i,
    output logic  [CountWidth-1:0]               free_o
);

  localparam int unsigned PtrWidth = $clog2(DEPTH);

  typedef logic [PtrWidth-1:0] ptr_t;

  logic  [CountWidth-1:0] count_q;
  ptr_t                   wr_ptr_q;
  ptr_t                   rd_ptr_q;
  ptr_t                   second_ptr;
  logic  [CountWidth-1:0] pushes;
  logic  [  HANDLE_W-1:0] handle_q   [DEPTH];
  data_t                  data_q     [DEPTH];
  logic  [     DEPTH-1:0] live_q;
  logic                   pop;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // Both pushes land in order, the odd one behind the even one
  assign pushes = CountWidth'(push_i[0]) + CountWidth'(push_i[1]);
  assign second_ptr = wr_ptr_q + ptr_t'(push_i[0]);
  assign pop = pop_i && head_valid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      count_q  <= count_q + pushes - CountWidth'(pop);
      wr_ptr_q <= wr_ptr_q + ptr_t'(pushes);
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  assign free_o        = CountWidth'(DEPTH) - count_q;
  assign head_valid_o  = (count_q != '0);
  assign head_live_o   = head_valid_o && live_q[rd_ptr_q];
  assign head_handle_o = handle_q[rd_ptr_q];
  assign head_data_o   = data_q[rd_ptr_q];

  // ===========================================================================
  // Storage and kill
  // ===========================================================================

  // A freed entry leaves its queue slot in place, marked dead, so that the
  // order of the others is kept and no search is needed to remove it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      for (int s = 0; s < int'(DEPTH); s++) begin
        if (kill_i && (handle_q[s] == kill_handle_i)) begin
          live_q[s] <= 1'b0;
        end
      end
      if (pop) begin
        live_q[rd_ptr_q] <= 1'b0;
      end
      if (push_i[0]) begin
        live_q[wr_ptr_q] <= 1'b1;
      end
      if (push_i[1]) begin
        live_q[second_ptr] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i[0]) begin
      handle_q[wr_ptr_q] <= push_handle_i[0];
      data_q[wr_ptr_q]   <= push_data_i[0];
    end
    if (push_i[1]) begin
      handle_q[second_ptr] <= push_handle_i[1];
      data_q[second_ptr]   <= push_data_i[1];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_depth_pow2 :
  assert property (@(posedge clk_i) (1 << PtrWidth) == DEPTH)
  else $error("lrb_decide_queue: depth %0d is not a power of two", DEPTH);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(pushes) <= 32'(free_o))
  else $error("lrb_decide_queue: %0d pushes with room for %0d", pushes, free_o);

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH)
  else $error("lrb_decide_queue: %0d entries in a queue of %0d", count_q, DEPTH);

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o)
  else $error("lrb_decide_queue: pop of an empty queue");

  // An entry pushed is live, and the kill never meets the push of its handle
  a_kill_not_pushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kill_i |-> !(push_i[0] && (push_handle_i[0] == kill_handle_i)) &&
      !(push_i[1] && (push_handle_i[1] == kill_handle_i)))
  else $error("lrb_decide_queue: handle %0d pushed and killed together", kill_handle_i);

  a_pair_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      &push_i |-> (push_handle_i[1] == (push_handle_i[0] | HANDLE_W'(1))) &&
      !push_handle_i[0][0])
  else $error("lrb_decide_queue: two pushes that are not one handle pair");
`endif

endmodule

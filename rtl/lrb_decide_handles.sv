// =============================================================================
// lrb_decide_handles.sv
// Decision handle allocation: fresh counter and free list
// =============================================================================

module lrb_decide_handles
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type alloc_rsp_t = lrb_pkg::alloc_rsp_t
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      alloc_valid_i,
    output logic                      alloc_ready_o,
    output alloc_rsp_t                alloc_rsp_o,
    output logic                      alloc_take_o,
    output logic       [HANDLE_W-1:0] alloc_handle_o,
    input  logic                      free_push_i,
    input  logic       [HANDLE_W-1:0] free_handle_i,
    output logic       [  HANDLE_W:0] fresh_o,
    output logic       [  HANDLE_W:0] used_o
);

  localparam int unsigned Handles = CFG.handles;
  localparam int unsigned FreeCountWidth = $clog2(Handles + 1);

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [HANDLE_W:0] count_t;

  count_t                       fresh_q;
  count_t                       used_q;
  logic                         fresh_avail;
  logic                         free_push_ready;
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
      .push_valid_i(free_push_i),
      .push_ready_o(free_push_ready),
      .push_data_i (free_handle_i),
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
      if (alloc_take != free_push_i) begin
        used_q <= alloc_take ? used_q + 1'b1 : used_q - 1'b1;
      end
    end
  end

  assign alloc_take_o   = alloc_take;
  assign alloc_handle_o = alloc_handle;
  assign fresh_o        = fresh_q;
  assign used_o         = used_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_alloc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_ready_o && !alloc_valid_i |=> alloc_ready_o && $stable(
      alloc_rsp_o
  ))
  else $error("lrb_decide_handles: offered handle withdrawn or changed");

  a_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push_i |-> free_push_ready)
  else $error("lrb_decide_handles: free list overflow");

  a_free_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fresh_q <= count_t'(Handles)) && (32'(used_q) + 32'(free_count) == 32'(fresh_q)))
  else
    $error(
        "lrb_decide_handles: fresh %0d, used %0d and free %0d disagree", fresh_q, used_q, free_count
    );
`endif

endmodule

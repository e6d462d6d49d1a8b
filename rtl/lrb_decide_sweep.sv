// =============================================================================
// lrb_decide_sweep.sv
// Sweep pointer, retry state and table cycle share
// =============================================================================

module lrb_decide_sweep
  import lrb_pkg::*;
#(
    parameter int unsigned LAG_LIMIT = 256
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                quiesce_i,
    input  logic                out_room_i,
    input  logic                alloc_take_i,
    input  logic                dec_valid_i,
    input  logic [  HANDLE_W:0] fresh_i,
    input  logic                reassign_ready_i,
    input  logic                notice_room_i,
    input  logic                defer_i,
    input  logic                restart_i,
    input  logic [HANDLE_W-1:0] restart_handle_i,
    input  logic [  HANDLE_W:0] restart_next_i,
    input  logic                retry_done_i,
    output logic                dec_hold_o,
    output logic                sweep_issue_o,
    output logic                retry_issue_o,
    output logic [HANDLE_W-1:0] issue_handle_o,
    output logic                retry_pending_o,
    output logic [HANDLE_W-1:0] retry_handle_o
);

  localparam int unsigned LagWidth = $clog2(LAG_LIMIT + 1);

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [HANDLE_W:0] count_t;

  count_t                 next_q;
  handle_t                sweep_handle;
  logic                   retry_q;
  logic                   retry_issued_q;
  handle_t                retry_handle_q;
  logic    [LagWidth-1:0] lag_q;
  logic                   lag_full;
  logic                   sweep_ready;
  logic                   retry_ready;
  logic                   dec_take;

  // ===========================================================================
  // Readiness
  // ===========================================================================

  // Only handles below the fresh counter are swept, because the entries
  // above were never written since reset.
  assign sweep_handle = (next_q < fresh_i) ? handle_t'(next_q) : '0;
  assign sweep_ready = !quiesce_i && out_room_i && (fresh_i != '0) && !retry_q;

  // One pending reassignment at a time, read again once the dispatcher
  // holds a fresh view and a notice can be queued
  assign retry_ready = !quiesce_i && out_room_i && retry_q && !retry_issued_q &&
      reassign_ready_i && notice_room_i;

  // ===========================================================================
  // Table cycle share
  // ===========================================================================

  // Allocations always win. A ready retry goes ahead of decisions, and the
  // sweep goes ahead of them once its lag has reached the limit.
  assign lag_full = (lag_q == LagWidth'(LAG_LIMIT));
  assign dec_hold_o = retry_ready || (sweep_ready && lag_full);
  assign dec_take = dec_valid_i && !dec_hold_o && !alloc_take_i;

  assign retry_issue_o = retry_ready && !alloc_take_i;
  assign sweep_issue_o = sweep_ready && !alloc_take_i && (!dec_valid_i || lag_full);
  assign issue_handle_o = retry_issue_o ? retry_handle_q : sweep_handle;

  // The lag counts cycles the ready sweep lost to a decision, less the
  // cycles it took. Allocations come at most once a record and are left out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_q <= '0;
    end else if (sweep_issue_o) begin
      if (lag_q != '0) begin
        lag_q <= lag_q - 1'b1;
      end
    end else if (sweep_ready && dec_take && !lag_full) begin
      lag_q <= lag_q + 1'b1;
    end
  end

  // ===========================================================================
  // Sweep pointer and retry
  // ===========================================================================

  // Each read takes a handle pair, from its start handle on. A restart
  // (a deferred entry, or the first of two overdue entries of a pair)
  // cancels the sweep reads behind it, and the sweep starts again after it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q         <= '0;
      retry_q        <= 1'b0;
      retry_issued_q <= 1'b0;
      retry_handle_q <= '0;
    end else begin
      if (restart_i) begin
        next_q <= restart_next_i;
      end else if (sweep_issue_o) begin
        next_q <= count_t'({sweep_handle[HANDLE_W-1:1], 1'b0}) + count_t'(2);
      end

      if (defer_i) begin
        retry_q        <= 1'b1;
        retry_handle_q <= restart_handle_i;
      end else if (retry_done_i) begin
        retry_q <= 1'b0;
      end

      if (retry_issue_o) begin
        retry_issued_q <= 1'b1;
      end else if (retry_done_i) begin
        retry_issued_q <= 1'b0;
      end
    end
  end

  assign retry_pending_o = retry_q;
  assign retry_handle_o  = retry_handle_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_issue_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(retry_issue_o && (sweep_issue_o || retry_issued_q)) && !(sweep_issue_o && retry_q) &&
      !((sweep_issue_o || retry_issue_o) && (alloc_take_i || dec_take)))
  else $error("lrb_decide_sweep: two operations entered the table together");

  a_retry_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retry_issued_q |-> retry_q)
  else $error("lrb_decide_sweep: retry in flight without its request");

  a_sweep_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_issue_o |-> (count_t'(sweep_handle) < fresh_i))
  else $error("lrb_decide_sweep: sweep of handle %0d, never issued", sweep_handle);

  a_lag_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(lag_q) <= LAG_LIMIT)
  else $error("lrb_decide_sweep: lag %0d above its limit", lag_q);

  // Every second cycle at most goes to decisions once the lag is full
  a_lag_share :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_ready && lag_full && !alloc_take_i |-> sweep_issue_o)
  else $error("lrb_decide_sweep: sweep refused a cycle with its lag full");

  a_restart_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |-> (restart_next_i == count_t'(restart_handle_i) + 1'b1))
  else $error("lrb_decide_sweep: restart does not resume after handle %0d", restart_handle_i);

  a_defer_restarts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) defer_i |-> restart_i)
  else $error("lrb_decide_sweep: deferred entry without a restart");

  a_retry_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_ready && !alloc_take_i |-> retry_issue_o && dec_hold_o)
  else $error("lrb_decide_sweep: ready retry passed over");
`endif

endmodule

// =============================================================================
// lrb_decide_sweep.sv
// Sweep pointer, retry issue and table cycle share
// =============================================================================

module lrb_decide_sweep
  import lrb_pkg::*;
#(
    parameter int unsigned LAG_LIMIT = 512
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                quiesce_i,
    input  logic                out_room_i,
    input  logic                alloc_take_i,
    input  logic                dec_valid_i,
    input  logic                dec_take_i,
    input  logic [  HANDLE_W:0] fresh_i,
    input  logic                mode_force_i,
    input  logic                reassign_ready_i,
    input  logic                head_live_i,
    input  logic [HANDLE_W-1:0] head_handle_i,
    input  logic                retry_done_i,
    output logic                dec_hold_o,
    output logic                sweep_issue_o,
    output logic                retry_issue_o,
    output logic                retry_busy_o,
    output logic [HANDLE_W-1:0] issue_handle_o,
    output logic                pass_start_o
);

  localparam int unsigned LagWidth = $clog2(LAG_LIMIT + 2);

  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [HANDLE_W:0] count_t;

  count_t                 next_q;
  handle_t                sweep_handle;
  logic                   retry_issued_q;
  logic                   retry_turn_q;
  logic    [LagWidth-1:0] lag_q;
  logic                   lag_full;
  logic                   sweep_ready;
  logic                   sweep_first;
  logic                   retry_ready;

  // ===========================================================================
  // Readiness
  // ===========================================================================

  // Only handles below the fresh counter are swept, because the entries
  // above were never written since reset. The sweep needs nothing else.
  assign sweep_handle = (next_q < fresh_i) ? handle_t'(next_q) : '0;
  assign sweep_ready = !quiesce_i && (fresh_i != '0);

  // Notice room is tested in the check cycle, so that a forced accept
  // never waits for the record stream
  assign retry_ready = !quiesce_i && out_room_i && head_live_i && !retry_issued_q &&
      (mode_force_i || reassign_ready_i);

  // ===========================================================================
  // Table cycle share
  // ===========================================================================

  // Allocations always win. Retries and decisions go ahead of the sweep
  // until its lag is full, and take their cycles in turn.
  assign lag_full = (lag_q >= LagWidth'(LAG_LIMIT));
  assign sweep_first = sweep_ready && lag_full;

  assign retry_issue_o = retry_ready && !alloc_take_i && !sweep_first &&
      (retry_turn_q || !dec_valid_i);
  assign dec_hold_o = sweep_first || (retry_ready && retry_turn_q);
  assign sweep_issue_o = sweep_ready && !alloc_take_i && !retry_issue_o && !dec_take_i;
  assign issue_handle_o = retry_issue_o ? head_handle_i : sweep_handle;
  assign pass_start_o = sweep_issue_o && (sweep_handle == '0);
  assign retry_busy_o = retry_issued_q;

  // Two lag steps per lost cycle give the sweep two cycles in three once
  // the lag is full, which keeps a pass under 16,320 cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lag_q        <= '0;
      retry_turn_q <= 1'b1;
    end else begin
      if (sweep_issue_o) begin
        if (lag_q != '0) begin
          lag_q <= lag_q - 1'b1;
        end
      end else if (sweep_ready && (retry_issue_o || dec_take_i)) begin
        lag_q <= lag_q + LagWidth'(2);
      end

      if (retry_issue_o) begin
        retry_turn_q <= 1'b0;
      end else if (dec_take_i) begin
        retry_turn_q <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Sweep pointer and retry
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q         <= '0;
      retry_issued_q <= 1'b0;
    end else begin
      if (sweep_issue_o) begin
        next_q <= count_t'(sweep_handle) + count_t'(2);
      end

      if (retry_issue_o) begin
        retry_issued_q <= 1'b1;
      end else if (retry_done_i) begin
        retry_issued_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_issue_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sweep_issue_o, retry_issue_o, dec_take_i, alloc_take_i}
  ))
  else $error("lrb_decide_sweep: two operations entered the table together");

  // The sweep never stalls for an action once its lag is full
  a_sweep_no_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_first && !alloc_take_i |-> sweep_issue_o)
  else $error("lrb_decide_sweep: sweep refused a cycle with its lag full");

  a_sweep_even :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_issue_o |-> (count_t'(sweep_handle) < fresh_i) && !sweep_handle[0])
  else $error("lrb_decide_sweep: sweep of handle %0d, odd or never issued", sweep_handle);

  a_lag_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(lag_q) <= LAG_LIMIT + 1)
  else $error("lrb_decide_sweep: lag %0d above its limit", lag_q);

  a_retry_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_done_i |-> retry_issued_q && !retry_issue_o)
  else $error("lrb_decide_sweep: retry done without one in flight");

  a_hold_quiesce :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiesce_i |-> !sweep_issue_o && !retry_issue_o)
  else $error("lrb_decide_sweep: table operation issued under quiesce");
`endif

endmodule

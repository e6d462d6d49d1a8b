// ============================================================================
// lrb_flush.sv
// Quiesce and datapath reset sequence
// ============================================================================

module lrb_flush
  import lrb_pkg::*;
#(
    parameter int unsigned RESET_CYCLES  = 4,
    parameter int unsigned SETTLE_CYCLES = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic start_i,
    output logic busy_o,
    output logic done_o,

    output logic quiesce_o,
    input  logic rec_quiet_i,
    input  logic dec_quiet_i,
    output logic dp_rst_req_o,
    input  logic dp_active_i
);

  localparam int unsigned CountWidth = $clog2(RESET_CYCLES + SETTLE_CYCLES + 1);

  typedef enum logic [1:0] {
    FLUSH_IDLE,
    FLUSH_QUIESCE,
    FLUSH_RESET,
    FLUSH_WAIT
  } flush_state_e;

  flush_state_e                  state_q;
  logic         [CountWidth-1:0] count_q;
  logic                          seen_reset_q;
  logic                          quiesce_q;
  logic                          rst_req_q;
  logic                          done_q;

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  // The quiet inputs are sampled only after quiesce has been out for a few
  // cycles, so a unit may register its quiet flag once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= FLUSH_IDLE;
      count_q      <= '0;
      seen_reset_q <= 1'b0;
      quiesce_q    <= 1'b0;
      rst_req_q    <= 1'b0;
      done_q       <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        FLUSH_IDLE: begin
          if (start_i) begin
            state_q   <= FLUSH_QUIESCE;
            count_q   <= CountWidth'(SETTLE_CYCLES);
            quiesce_q <= 1'b1;
          end
        end

        FLUSH_QUIESCE: begin
          if (count_q != '0) begin
            count_q <= count_q - 1'b1;
          end else if (rec_quiet_i && dec_quiet_i) begin
            state_q   <= FLUSH_RESET;
            count_q   <= CountWidth'(RESET_CYCLES - 1);
            rst_req_q <= 1'b1;
          end
        end

        // Quiesce is held until the reset request ends, when the datapath is
        // already in reset, so no unit sees it fall while it can still move.
        FLUSH_RESET: begin
          if (count_q != '0) begin
            count_q <= count_q - 1'b1;
          end else begin
            state_q   <= FLUSH_WAIT;
            rst_req_q <= 1'b0;
            quiesce_q <= 1'b0;
          end
        end

        // The datapath is seen in reset before it is seen active again
        FLUSH_WAIT: begin
          if (!dp_active_i) begin
            seen_reset_q <= 1'b1;
          end else if (seen_reset_q) begin
            state_q      <= FLUSH_IDLE;
            seen_reset_q <= 1'b0;
            done_q       <= 1'b1;
          end
        end

        default: state_q <= FLUSH_IDLE;
      endcase
    end
  end

  assign busy_o       = (state_q != FLUSH_IDLE);
  assign done_o       = done_q;
  assign quiesce_o    = quiesce_q;
  assign dp_rst_req_o = rst_req_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_reset_needs_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      dp_rst_req_o
  ) |-> $past(
      quiesce_o && rec_quiet_i && dec_quiet_i
  ))
  else $error("lrb_flush: datapath reset before the outputs were quiet");

  a_reset_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      dp_rst_req_o
  ) |-> dp_rst_req_o [* RESET_CYCLES] ##1 !dp_rst_req_o)
  else $error("lrb_flush: datapath reset request not %0d cycles", RESET_CYCLES);

  a_quiesce_through_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_rst_req_o |-> quiesce_o)
  else $error("lrb_flush: quiesce dropped during the reset request");

  a_done_after_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> $past(dp_active_i))
  else $error("lrb_flush: done before the datapath left reset");
`endif

endmodule

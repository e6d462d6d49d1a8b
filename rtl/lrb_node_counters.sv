// ============================================================================
// lrb_node_counters.sv
// Per-node counter groups and their read select
// ============================================================================

module lrb_node_counters
  import lrb_pkg::*;
#(
    parameter cfg_t CFG       = CFG_FULL,
    parameter type  rec_rpt_t = lrb_pkg::rec_rpt_t,
    parameter type  dec_rpt_t = lrb_pkg::dec_rpt_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic dp_active_i,
    output logic pass_done_o,

    // Events
    input rec_rpt_t              rec_rpt_i,
    input dec_rpt_t              dec_rpt_i,
    input logic                  credit_ret_valid_i,
    input logic     [NODE_W-1:0] credit_ret_node_i,
    input logic                  credit_ret_miss_i,

    // Read, a level held until done
    input  logic                  rd_valid_i,
    input  logic [    NODE_W-1:0] rd_node_i,
    input  logic [           3:0] rd_counter_i,
    output logic                  rd_done_o,
    output logic [APB_DATA_W-1:0] rd_data_o
);

  localparam int unsigned NODES = CFG.nodes;
  localparam int unsigned DecCounters = 7;

  // Counter index within a node
  localparam logic [3:0] NC_RECORDS = 4'd0;
  localparam logic [3:0] NC_FORCED = 4'd7;
  localparam logic [3:0] NC_MISSES = 4'd8;

  logic                   hold;
  logic [DecCounters-1:0] dec_mask;
  logic [            2:0] pass_done;
  logic [            2:0] rd_done;
  logic [ APB_DATA_W-1:0] rd_data      [3];
  logic                   rd_records;
  logic                   rd_decisions;
  logic                   rd_misses;
  logic [            2:0] dec_sel;

  assign hold = !dp_active_i;

  // Decision counters in the order FORWARDED to FORCED
  assign dec_mask = {
    dec_rpt_i.evt.forced,
    dec_rpt_i.evt.reassigned,
    dec_rpt_i.evt.wrong_node,
    dec_rpt_i.evt.duplicate,
    dec_rpt_i.evt.stale,
    dec_rpt_i.evt.unknown,
    dec_rpt_i.evt.forwarded
  };

  assign rd_records = rd_valid_i && (rd_counter_i == NC_RECORDS);
  assign rd_decisions = rd_valid_i && (rd_counter_i > NC_RECORDS) && (rd_counter_i <= NC_FORCED);
  assign rd_misses = rd_valid_i && (rd_counter_i == NC_MISSES);
  assign dec_sel = 3'(rd_counter_i - 1'b1);

  // ==========================================================================
  // Groups
  // ==========================================================================

  lrb_node_count #(
      .NODES   (NODES),
      .COUNTERS(1)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (hold),
      .pass_done_o(pass_done[0]),
      .inc_valid_i(rec_rpt_i.valid),
      .inc_node_i (rec_rpt_i.node),
      .inc_mask_i (1'b1),
      .rd_valid_i (rd_records),
      .rd_node_i  (rd_node_i),
      .rd_sel_i   (1'b0),
      .rd_done_o  (rd_done[0]),
      .rd_data_o  (rd_data[0])
  );

  lrb_node_count #(
      .NODES   (NODES),
      .COUNTERS(DecCounters)
  ) u_decisions (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (hold),
      .pass_done_o(pass_done[1]),
      .inc_valid_i(dec_mask != '0),
      .inc_node_i (dec_rpt_i.node),
      .inc_mask_i (dec_mask),
      .rd_valid_i (rd_decisions),
      .rd_node_i  (rd_node_i),
      .rd_sel_i   (dec_sel),
      .rd_done_o  (rd_done[1]),
      .rd_data_o  (rd_data[1])
  );

  lrb_node_count #(
      .NODES   (NODES),
      .COUNTERS(1)
  ) u_misses (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .hold_i     (hold),
      .pass_done_o(pass_done[2]),
      .inc_valid_i(credit_ret_valid_i && credit_ret_miss_i),
      .inc_node_i (credit_ret_node_i),
      .inc_mask_i (1'b1),
      .rd_valid_i (rd_misses),
      .rd_node_i  (rd_node_i),
      .rd_sel_i   (1'b0),
      .rd_done_o  (rd_done[2]),
      .rd_data_o  (rd_data[2])
  );

  // ==========================================================================
  // Read select
  // ==========================================================================

  // Reads wait for every group's pass, so a read never shows a group that is
  // still being cleared next to one that is not.
  assign pass_done_o = &pass_done;
  assign rd_done_o   = |rd_done;
  assign rd_data_o   = rd_done[0] ? rd_data[0] : rd_done[1] ? rd_data[1] : rd_data[2];

  /* verilator lint_off UNUSED */
  // Record reports also carry the L1ID and error bitmaps for the error log
  logic unused_rpt;
  assign unused_rpt = (^rec_rpt_i.l1id) ^ rec_rpt_i.tout ^ (^rec_rpt_i.missing) ^
      (^rec_rpt_i.bcmm) ^ (^dec_rpt_i.l1id) ^ (^dec_rpt_i.new_node) ^ dec_rpt_i.evt.dec_in;
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(rd_done))
  else $error("lrb_node_counters: two groups answered one read");

  a_counter_mapped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> (rd_counter_i <= NC_MISSES))
  else $error("lrb_node_counters: read of counter %0d", rd_counter_i);
`endif

endmodule

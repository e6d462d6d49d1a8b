// ============================================================================
// lrb_robreq.sv
// RoI-guided data request builder of RoIB-R
// ============================================================================

module lrb_robreq
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD,
    parameter type side_t = lrb_pkg::roi_side_t,
    parameter type beat_t = lrb_pkg::roi_beat_t,
    parameter type req_t = lrb_pkg::req_beat_t,
    parameter type win_req_t = lrb_pkg::win_req_t,
    parameter type win_rsp_t = lrb_pkg::win_rsp_t
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // Both resets are read synchronously only by the disable iff of assertions
    input logic core_rst_ni,
    input logic dp_rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Accepted record beats
    input  logic               side_valid_i,
    input  side_t              side_i,
    input  logic  [BEAT_W-1:0] rec_data_i,
    output logic               rec_ready_o,

    input  logic quiesce_i,
    output logic quiet_o,

    // Requests to the readout servers
    output logic                req_tvalid_o,
    input  logic                req_tready_i,
    output logic [  BEAT_W-1:0] req_tdata_o,
    output logic                req_tlast_o,
    output logic [SERVER_W-1:0] req_tdest_o,

    // Register window
    input  logic     win_valid_i,
    input  win_req_t win_i,
    output logic     win_rsp_valid_o,
    output win_rsp_t win_rsp_o
);

  localparam int unsigned Robs = CFG.rob_space;
  localparam int unsigned RobWords = Robs / PIECE_ROBS;
  localparam int unsigned WordIdxW = $clog2(RobWords);

  // A record can outrun the mapping by two to one, so the queue holds about
  // half a maximum record before the record stream is held.
  localparam int unsigned InDepth = 128;

  // ==========================================================================
  // Input queue
  // ==========================================================================

  logic                          active_q;
  logic                          in_push;
  beat_t                         in_beat;
  logic                          in_valid;
  logic                          in_pop;
  beat_t                         in_head;
  logic  [$clog2(InDepth+1)-1:0] in_count;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Beats without RoI words matter only as record boundaries
  assign in_push = side_valid_i && ((side_i.roi != '0) || side_i.first || side_i.last);

  always_comb begin
    in_beat       = '0;
    in_beat.data  = rec_data_i;
    in_beat.roi   = side_i.roi;
    in_beat.link  = side_i.link;
    in_beat.first = side_i.first;
    in_beat.last  = side_i.last;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lrb_robreq_queue #(
      .DEPTH (InDepth),
      .data_t(beat_t)
  ) u_in_queue (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_ni),
      .push_valid_i(in_push),
      .push_ready_o(),
      .push_data_i (in_beat),
      .pop_valid_o (in_valid),
      .pop_ready_i (in_pop),
      .pop_data_o  (in_head),
      .count_o     (in_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The ready falls only after an accepted beat has filled the queue
  assign rec_ready_o = active_q && (32'(in_count) < InDepth);

  // ==========================================================================
  // Registers and tables
  // ==========================================================================

  robreq_cfg_t                                cfg;
  link_sel_t   [CFG.links-1:0]                link_sel;
  logic                                       span_err;
  logic                                       map_rd;
  logic        [          1:0][MAP_IDX_W-1:0] map_idx;
  map_entry_t  [          1:0]                map_entry;
  logic                                       map_busy;
  logic                                       srv_rd;
  logic        [    ROB_W-1:0]                srv_rob;
  logic        [ SERVER_W-1:0]                srv_server;
  logic                                       srv_busy;
  logic        [     Robs-1:0]                span_start;
  logic        [ RobWords-1:0][          5:0] prev_start;
  logic                                       walk_hold;
  logic                                       walk_idle;

  lrb_robreq_regs #(
      .CFG        (CFG),
      .win_req_t  (win_req_t),
      .win_rsp_t  (win_rsp_t),
      .map_entry_t(map_entry_t),
      .link_sel_t (link_sel_t)
  ) u_regs (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_ni),
      .win_valid_i    (win_valid_i),
      .win_i          (win_i),
      .win_rsp_valid_o(win_rsp_valid_o),
      .win_rsp_o      (win_rsp_o),
      .cfg_o          (cfg),
      .link_sel_o     (link_sel),
      .span_err_i     (span_err),
      .map_rd_i       (map_rd),
      .map_idx_i      (map_idx),
      .map_entry_o    (map_entry),
      .map_busy_o     (map_busy),
      .srv_rd_i       (srv_rd),
      .srv_rob_i      (srv_rob),
      .srv_server_o   (srv_server),
      .srv_busy_o     (srv_busy),
      .span_start_o   (span_start),
      .prev_start_o   (prev_start),
      .walk_hold_o    (walk_hold),
      .walk_idle_i    (walk_idle)
  );

  // ==========================================================================
  // Mapping
  // ==========================================================================

  logic       [1:0]                   vec_free;
  logic                               fill_start;
  logic                               fill_vec;
  req_event_t                         fill_event;
  logic                               fill_lrs;
  logic                               lrs_vec;
  logic       [1:0]                   set_valid;
  logic       [1:0][    WordIdxW-1:0] set_word;
  logic       [1:0][2*PIECE_ROBS-1:0] set_low;
  logic       [1:0][  PIECE_ROBS-1:0] set_wrap;
  logic                               set_last;
  logic                               set_vec;

  lrb_robreq_map #(
      .CFG        (CFG),
      .beat_t     (beat_t),
      .event_t    (req_event_t),
      .map_entry_t(map_entry_t),
      .link_sel_t (link_sel_t)
  ) u_map (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_ni),
      .beat_valid_i(in_valid),
      .beat_i      (in_head),
      .beat_pop_o  (in_pop),
      .cfg_i       (cfg),
      .link_sel_i  (link_sel),
      .map_rd_o    (map_rd),
      .map_idx_o   (map_idx),
      .map_entry_i (map_entry),
      .map_busy_i  (map_busy),
      .vec_free_i  (vec_free),
      .fill_start_o(fill_start),
      .fill_vec_o  (fill_vec),
      .fill_event_o(fill_event),
      .fill_lrs_o  (fill_lrs),
      .lrs_vec_o   (lrs_vec),
      .set_valid_o (set_valid),
      .set_word_o  (set_word),
      .set_low_o   (set_low),
      .set_wrap_o  (set_wrap),
      .set_last_o  (set_last),
      .set_vec_o   (set_vec)
  );

  // ==========================================================================
  // Merge vectors
  // ==========================================================================

  logic       [             1:0]               vec_ready;
  logic       [             1:0][RobWords-1:0] nonempty;
  req_event_t [             1:0]               vec_event;
  logic                                        walk_start;
  logic                                        walk_done;
  logic                                        walk_vec;
  logic                                        fetch;
  logic       [    WordIdxW-1:0]               fetch_word;
  logic       [2*PIECE_ROBS-1:0]               fetch_data;

  lrb_robreq_merge #(
      .CFG    (CFG),
      .event_t(req_event_t)
  ) u_merge (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_ni),
      .fill_start_i(fill_start),
      .fill_vec_i  (fill_vec),
      .fill_event_i(fill_event),
      .fill_lrs_i  (fill_lrs),
      .lrs_vec_i   (lrs_vec),
      .set_valid_i (set_valid),
      .set_word_i  (set_word),
      .set_low_i   (set_low),
      .set_wrap_i  (set_wrap),
      .set_last_i  (set_last),
      .set_vec_i   (set_vec),
      .vec_free_o  (vec_free),
      .vec_ready_o (vec_ready),
      .nonempty_o  (nonempty),
      .event_o     (vec_event),
      .walk_start_i(walk_start),
      .walk_done_i (walk_done),
      .walk_vec_i  (walk_vec),
      .fetch_i     (fetch),
      .fetch_word_i(fetch_word),
      .fetch_data_o(fetch_data)
  );

  // ==========================================================================
  // Walk and requests
  // ==========================================================================

  req_t req;

  lrb_robreq_walk #(
      .CFG    (CFG),
      .event_t(req_event_t),
      .req_t  (req_t)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (dp_rst_ni),
      .quiesce_i   (quiesce_i),
      .vec_ready_i (vec_ready),
      .nonempty_i  (nonempty),
      .event_i     (vec_event),
      .walk_start_o(walk_start),
      .walk_done_o (walk_done),
      .walk_vec_o  (walk_vec),
      .fetch_o     (fetch),
      .fetch_word_o(fetch_word),
      .fetch_data_i(fetch_data),
      .span_start_i(span_start),
      .prev_start_i(prev_start),
      .hold_i      (walk_hold),
      .idle_o      (walk_idle),
      .srv_rd_o    (srv_rd),
      .srv_rob_o   (srv_rob),
      .srv_server_i(srv_server),
      .srv_busy_i  (srv_busy),
      .span_err_o  (span_err),
      .req_valid_o (req_tvalid_o),
      .req_ready_i (req_tready_i),
      .req_o       (req),
      .req_dest_o  (req_tdest_o),
      .quiet_o     (quiet_o)
  );

  assign req_tdata_o = BEAT_W'(req);
  assign req_tlast_o = 1'b1;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_accept_ready :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) side_valid_i |-> rec_ready_o)
  else $error("lrb_robreq: record beat accepted while the builder was not ready");

  a_ready_falls_after_accept :
  assert property (@(posedge clk_i) disable iff (!dp_rst_ni) ($past(
      dp_rst_ni
  ) && $past(
      rec_ready_o
  ) && !rec_ready_o) |-> $past(
      side_valid_i
  ))
  else $error("lrb_robreq: ready fell without an accepted beat");
`endif

endmodule

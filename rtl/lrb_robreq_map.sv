// ============================================================================
// lrb_robreq_map.sv
// RoI word lookup into ROB ranges, two per cycle
// ============================================================================

module lrb_robreq_map
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD,
    parameter type beat_t = lrb_pkg::roi_beat_t,
    parameter type event_t = lrb_pkg::req_event_t,
    parameter type map_entry_t = lrb_pkg::map_entry_t,
    parameter type link_sel_t = lrb_pkg::link_sel_t,
    localparam int unsigned Robs = CFG.rob_space,
    localparam int unsigned RobWords = Robs / PIECE_ROBS,
    localparam int unsigned WordIdxW = $clog2(RobWords)
) (
    input logic clk_i,
    input logic rst_ni,

    // Queued record beats
    input  logic  beat_valid_i,
    input  beat_t beat_i,
    output logic  beat_pop_o,

    input robreq_cfg_t                 cfg_i,
    input link_sel_t   [CFG.links-1:0] link_sel_i,

    // RoI map, one copy per lane
    output logic                            map_rd_o,
    output logic       [1:0][MAP_IDX_W-1:0] map_idx_o,
    input  map_entry_t [1:0]                map_entry_i,
    input  logic                            map_busy_i,

    // Merge vectors
    input  logic   [1:0] vec_free_i,
    output logic         fill_start_o,
    output logic         fill_vec_o,
    output event_t       fill_event_o,
    output logic         fill_lrs_o,
    output logic         lrs_vec_o,

    // Ranges to merge, registered
    output logic [1:0]                   set_valid_o,
    output logic [1:0][    WordIdxW-1:0] set_word_o,
    output logic [1:0][2*PIECE_ROBS-1:0] set_low_o,
    output logic [1:0][  PIECE_ROBS-1:0] set_wrap_o,
    output logic                         set_last_o,
    output logic                         set_vec_o
);

  localparam int unsigned LaneCount = 2;
  localparam int unsigned OffsetW = $clog2(PIECE_ROBS);
  localparam int unsigned SelIdxW = (CFG.links > 1) ? $clog2(CFG.links) : 1;

  // ==========================================================================
  // Word selection and RoI limit
  // ==========================================================================

  logic                                               part_q;
  logic      [WORDS_PER_BEAT-1:0]                     rem_q;
  logic                                               fill_vec_q;
  logic                                               on_q;
  logic                                               ev_vec_q;
  logic      [   ROI_LIMIT_W-1:0]                     count_q;

  logic                                               advance;
  logic                                               start_wait;
  logic                                               fire;
  logic      [WORDS_PER_BEAT-1:0]                     roi_mask;
  logic      [     LaneCount-1:0][WORDS_PER_BEAT-1:0] pick;
  logic      [WORDS_PER_BEAT-1:0]                     rest;
  logic                                               beat_done;
  logic      [     LaneCount-1:0]                     lane_pick;
  logic      [     LaneCount-1:0]                     lane_map;
  logic      [     LaneCount-1:0][        WORD_W-1:0] lane_word;
  logic      [     ROI_LIMIT_W:0]                     count_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the L1ID, node and handle of the header are requested
  rec_hdr0_t                                          hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign advance = !map_busy_i;
  assign hdr = rec_hdr0_t'(beat_i.data);

  // A record waits for its merge vector to be free
  assign start_wait = beat_i.first && cfg_i.enable && !vec_free_i[fill_vec_q];
  assign fire = beat_valid_i && advance && !start_wait;

  assign roi_mask = (!on_q || beat_i.first) ? '0 : (part_q ? rem_q : beat_i.roi);

  always_comb begin
    pick[0] = roi_mask & (~roi_mask + 1'b1);
    pick[1] = (roi_mask & ~pick[0]) & (~(roi_mask & ~pick[0]) + 1'b1);
    rest    = roi_mask & ~pick[0] & ~pick[1];
  end

  assign beat_done = (rest == '0);

  always_comb begin
    for (int lane = 0; lane < int'(LaneCount); lane++) begin
      lane_pick[lane] = |pick[lane];
      lane_word[lane] = '0;
      for (int i = 0; i < int'(WORDS_PER_BEAT); i++) begin
        lane_word[lane] |= beat_i.data[WORD_W*i+:WORD_W] & {WORD_W{pick[lane][i]}};
      end
    end
    lane_map[0] = lane_pick[0] && (count_q < cfg_i.roi_limit);
    lane_map[1] = lane_pick[1] && ((ROI_LIMIT_W + 1)'(count_q) + 1'b1 <
                                   (ROI_LIMIT_W + 1)'(cfg_i.roi_limit));
    count_sum = (ROI_LIMIT_W + 1)'(count_q) + (ROI_LIMIT_W + 1)'(lane_pick[0]) +
        (ROI_LIMIT_W + 1)'(lane_pick[1]);
  end

  assign beat_pop_o = fire && beat_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q     <= 1'b0;
      rem_q      <= '0;
      fill_vec_q <= 1'b0;
      on_q       <= 1'b0;
      ev_vec_q   <= 1'b0;
      count_q    <= '0;
    end else if (fire) begin
      part_q <= !beat_done;
      rem_q  <= rest;
      if (beat_i.first) begin
        on_q     <= cfg_i.enable;
        ev_vec_q <= fill_vec_q;
        count_q  <= '0;
      end else begin
        count_q <= count_sum[ROI_LIMIT_W] ? '1 : count_sum[ROI_LIMIT_W-1:0];
      end
      if (beat_i.last && beat_done) begin
        on_q <= 1'b0;
        if (on_q) begin
          fill_vec_q <= !fill_vec_q;
        end
      end
    end
  end

  assign fill_start_o = fire && beat_i.first && cfg_i.enable;
  assign fill_vec_o   = fill_vec_q;
  always_comb begin
    fill_event_o        = '0;
    fill_event_o.l1id   = hdr.l1id;
    fill_event_o.node   = hdr.node;
    fill_event_o.handle = hdr.handle;
  end
  assign fill_lrs_o = fire && on_q && |(lane_pick & ~lane_map);
  assign lrs_vec_o  = ev_vec_q;

  // ==========================================================================
  // Index forming
  // ==========================================================================

  logic                                     m1_valid_q;
  logic      [LaneCount-1:0]                m1_lane_q;
  logic      [LaneCount-1:0][   WORD_W-1:0] m1_word_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved bits of a selector are always zero
  link_sel_t                                m1_sel_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                     m1_last_q;
  logic                                     m1_vec_q;

  logic                                     m2_valid_q;
  logic      [LaneCount-1:0]                m2_lane_q;
  logic      [LaneCount-1:0][MAP_IDX_W-1:0] m2_index_q;
  logic                                     m2_last_q;
  logic                                     m2_vec_q;

  logic      [LaneCount-1:0][MAP_IDX_W-1:0] m1_index;

  function automatic logic [SEL_MAX_W-1:0] width_mask(input logic [3:0] width);
    logic [3:0] clipped;
    clipped = (width > 4'(SEL_MAX_W)) ? 4'(SEL_MAX_W) : width;
    return SEL_MAX_W'((13'd1 << clipped) - 1'b1);
  endfunction

  always_comb begin
    logic [          3:0] pos_width;
    logic [SEL_MAX_W-1:0] pos_bits;
    logic [SEL_MAX_W-1:0] type_bits;
    logic [MAP_IDX_W-1:0] joined;
    pos_width = (m1_sel_q.pos_w > 4'(SEL_MAX_W)) ? 4'(SEL_MAX_W) : m1_sel_q.pos_w;
    for (int lane = 0; lane < int'(LaneCount); lane++) begin
      pos_bits = SEL_MAX_W'(m1_word_q[lane] >> m1_sel_q.pos_lsb) & width_mask(m1_sel_q.pos_w);
      type_bits = SEL_MAX_W'(m1_word_q[lane] >> m1_sel_q.type_lsb) & width_mask(m1_sel_q.type_w);
      joined = (type_bits << pos_width) | pos_bits;
      m1_index[lane] = joined ^ m1_sel_q.base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m1_lane_q  <= '0;
      m1_word_q  <= '0;
      m1_sel_q   <= '0;
      m1_last_q  <= 1'b0;
      m1_vec_q   <= 1'b0;
      m2_valid_q <= 1'b0;
      m2_lane_q  <= '0;
      m2_index_q <= '0;
      m2_last_q  <= 1'b0;
      m2_vec_q   <= 1'b0;
    end else if (advance) begin
      m1_valid_q <= fire && on_q && !beat_i.first && (|lane_map || (beat_i.last && beat_done));
      m1_lane_q  <= lane_map;
      m1_word_q  <= lane_word;
      m1_sel_q   <= link_sel_i[beat_i.link[SelIdxW-1:0]];
      m1_last_q  <= beat_i.last && beat_done;
      m1_vec_q   <= ev_vec_q;
      m2_valid_q <= m1_valid_q;
      m2_lane_q  <= m1_lane_q;
      m2_index_q <= m1_index;
      m2_last_q  <= m1_last_q;
      m2_vec_q   <= m1_vec_q;
    end
  end

  // ==========================================================================
  // Map read
  // ==========================================================================

  // Stages from here on never stall, so the read data is always taken in the
  // cycle after the read.
  assign map_rd_o  = advance && m2_valid_q && |m2_lane_q;
  assign map_idx_o = m2_index_q;

  logic                       m3_valid_q;
  logic       [LaneCount-1:0] m3_lane_q;
  logic                       m3_last_q;
  logic                       m3_vec_q;

  logic                       m4_valid_q;
  logic       [LaneCount-1:0] m4_lane_q;
  map_entry_t [LaneCount-1:0] m4_entry_q;
  logic                       m4_last_q;
  logic                       m4_vec_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m3_valid_q <= 1'b0;
      m3_lane_q  <= '0;
      m3_last_q  <= 1'b0;
      m3_vec_q   <= 1'b0;
      m4_valid_q <= 1'b0;
      m4_lane_q  <= '0;
      m4_entry_q <= '0;
      m4_last_q  <= 1'b0;
      m4_vec_q   <= 1'b0;
    end else begin
      m3_valid_q <= advance && m2_valid_q;
      m3_lane_q  <= m2_lane_q;
      m3_last_q  <= m2_last_q;
      m3_vec_q   <= m2_vec_q;
      m4_valid_q <= m3_valid_q;
      m4_lane_q  <= m3_valid_q ? m3_lane_q : '0;
      m4_last_q  <= m3_last_q;
      m4_vec_q   <= m3_vec_q;
      if (m3_valid_q && |m3_lane_q) begin
        m4_entry_q <= map_entry_i;
      end
    end
  end

  // ==========================================================================
  // Range segments
  // ==========================================================================

  // A range splits at the top of the ROB space into a low segment from the
  // first ROB and a wrapped segment from ROB 0, each at most 64 ROBs long.
  logic                            m5_valid_q;
  logic [LaneCount-1:0]            m5_lane_q;
  logic [LaneCount-1:0][ROB_W-1:0] m5_first_q;
  logic [LaneCount-1:0][OffsetW:0] m5_low_len_q;
  logic [LaneCount-1:0][OffsetW:0] m5_wrap_len_q;
  logic                            m5_last_q;
  logic                            m5_vec_q;

  logic [LaneCount-1:0]            seg_ok;
  logic [LaneCount-1:0][OffsetW:0] seg_low_len;
  logic [LaneCount-1:0][OffsetW:0] seg_wrap_len;

  always_comb begin
    logic [ROB_COUNT_W-1:0] robs;
    logic [ROB_SPACE_W-1:0] range_end;
    logic [ROB_SPACE_W-1:0] over;
    logic [ROB_SPACE_W-1:0] first;
    for (int lane = 0; lane < int'(LaneCount); lane++) begin
      first = ROB_SPACE_W'(m4_entry_q[lane].first);
      robs = (m4_entry_q[lane].count > ROB_COUNT_W'(PIECE_ROBS)) ? ROB_COUNT_W'(PIECE_ROBS) :
          m4_entry_q[lane].count;
      range_end = first + ROB_SPACE_W'(robs);
      over = range_end - cfg_i.rob_space;
      seg_ok[lane] = m4_lane_q[lane] && (robs != '0) && (first < cfg_i.rob_space);
      if (range_end > cfg_i.rob_space) begin
        seg_low_len[lane]  = (OffsetW + 1)'(cfg_i.rob_space - first);
        seg_wrap_len[lane] = (over < first) ? (OffsetW + 1)'(over) : (OffsetW + 1)'(first);
      end else begin
        seg_low_len[lane]  = robs;
        seg_wrap_len[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m5_valid_q    <= 1'b0;
      m5_lane_q     <= '0;
      m5_first_q    <= '0;
      m5_low_len_q  <= '0;
      m5_wrap_len_q <= '0;
      m5_last_q     <= 1'b0;
      m5_vec_q      <= 1'b0;
    end else begin
      m5_valid_q <= m4_valid_q;
      m5_lane_q  <= seg_ok;
      m5_last_q  <= m4_valid_q && m4_last_q;
      m5_vec_q   <= m4_vec_q;
      for (int lane = 0; lane < int'(LaneCount); lane++) begin
        m5_first_q[lane]    <= m4_entry_q[lane].first;
        m5_low_len_q[lane]  <= seg_low_len[lane];
        m5_wrap_len_q[lane] <= seg_wrap_len[lane];
      end
    end
  end

  // ==========================================================================
  // Range windows
  // ==========================================================================

  function automatic logic [PIECE_ROBS-1:0] thermometer(input logic [OffsetW:0] length);
    logic [PIECE_ROBS-1:0] ones;
    for (int i = 0; i < int'(PIECE_ROBS); i++) begin
      ones[i] = (i < int'(length));
    end
    return ones;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_valid_o <= '0;
      set_word_o  <= '0;
      set_low_o   <= '0;
      set_wrap_o  <= '0;
      set_last_o  <= 1'b0;
      set_vec_o   <= 1'b0;
    end else begin
      set_last_o <= m5_last_q;
      set_vec_o  <= m5_vec_q;
      for (int lane = 0; lane < int'(LaneCount); lane++) begin
        set_valid_o[lane] <= m5_valid_q && m5_lane_q[lane];
        set_word_o[lane] <= m5_first_q[lane][ROB_W-1:OffsetW];
        set_low_o[lane] <= (2 * PIECE_ROBS)'(thermometer(
            m5_low_len_q[lane]
        )) << m5_first_q[lane][OffsetW-1:0];
        set_wrap_o[lane] <= thermometer(m5_wrap_len_q[lane]);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_header_no_roi :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_valid_i && beat_i.first) |-> (beat_i.roi == '0) && !beat_i.last)
  else $error("lrb_robreq_map: first record beat holds RoI words or ends the record");

  a_start_between_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fire && beat_i.first) |-> !on_q)
  else $error("lrb_robreq_map: record starts inside another");

  for (genvar lane = 0; lane < LaneCount; lane++) begin : g_lane_checks
    a_segment_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        seg_ok[lane] |->
        ((32'(seg_low_len[lane]) <= PIECE_ROBS) && (32'(seg_wrap_len[lane]) < PIECE_ROBS)))
    else $error("lrb_robreq_map: range segment longer than a word");
  end
`endif

endmodule

// ============================================================================
// lrb_record.sv
// Record builder: header, fragments and notices
// ============================================================================

module lrb_record
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type close_t = lrb_pkg::close_t,
    parameter type desc_t = lrb_pkg::desc_t,
    parameter type cmd_t = lrb_pkg::rd_cmd_t,
    parameter type beat_t = lrb_pkg::rd_beat_t,
    parameter type alloc_req_t = lrb_pkg::alloc_req_t,
    parameter type alloc_rsp_t = lrb_pkg::alloc_rsp_t,
    parameter type notice_t = lrb_pkg::notice_t,
    parameter type side_t = lrb_pkg::roi_side_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Closed slots and their descriptors
    input  logic                   close_valid_i,
    output logic                   close_ready_o,
    input  close_t                 close_i,
    output logic                   desc_rd_o,
    output logic   [   SLOT_W-1:0] desc_slot_o,
    input  desc_t  [CFG.links-1:0] desc_i,
    output logic                   release_valid_o,
    input  logic                   release_ready_i,
    output logic   [   SLOT_W-1:0] release_slot_o,

    // Page reads
    output logic  rd_cmd_valid_o,
    input  logic  rd_cmd_ready_i,
    output cmd_t  rd_cmd_o,
    input  logic  rd_valid_i,
    output logic  rd_ready_o,
    input  beat_t rd_beat_i,

    // Node and handle
    input  logic                    grant_valid_i,
    output logic                    grant_ready_o,
    input  logic       [NODE_W-1:0] grant_node_i,
    output logic                    alloc_valid_o,
    input  logic                    alloc_ready_i,
    output alloc_req_t              alloc_req_o,
    input  alloc_rsp_t              alloc_rsp_i,

    // Reassignment notices
    input  logic    notice_valid_i,
    output logic    notice_ready_o,
    input  notice_t notice_i,

    input  logic     [EPOCH_W-1:0] epoch_i,
    input  mon_sel_t               mon_sel_i,
    input  logic                   quiesce_i,
    output logic                   quiet_o,

    // Record stream
    output logic              rec_tvalid_o,
    input  logic              rec_tready_i,
    output logic [BEAT_W-1:0] rec_tdata_o,
    output logic [KEEP_W-1:0] rec_tkeep_o,
    output logic              rec_tlast_o,
    output logic [NODE_W-1:0] rec_tdest_o,

    // Monitor stream
    output logic              mon_tvalid_o,
    input  logic              mon_tready_i,
    output logic [BEAT_W-1:0] mon_tdata_o,
    output logic [KEEP_W-1:0] mon_tkeep_o,
    output logic              mon_tlast_o,

    // RoI sideband
    output logic  side_valid_o,
    output side_t side_o,

    output rec_evt_t                      evt_o,
    output rec_link_evt_t [CFG.links-1:0] link_evt_o,
    output rec_rpt_t                      rpt_o
);

  localparam int unsigned LINKS = CFG.links;

  // Records in preparation or still issuing page reads
  localparam int unsigned Jobs = 2;
  localparam int unsigned JobW = 1;
  localparam int unsigned FragDepth = 4;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned ReleaseDepth = 2;
  localparam int unsigned PosW = 7;
  localparam int unsigned MonDepth = 512;

  typedef logic [JobW-1:0] job_t;

  typedef struct packed {
    logic [BEAT_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] keep;
    logic                      last;
    logic [NODE_W-1:0]         dest;
    logic                      record;
    side_t                     side;
  } out_beat_t;

  typedef enum logic [1:0] {
    EMIT_IDLE,
    EMIT_HDR1,
    EMIT_HDR2,
    EMIT_FRAG
  } emit_state_e;

  // ==========================================================================
  // Job table
  // ==========================================================================

  logic  [                    Jobs-1:0]             job_valid_q;
  logic  [                    Jobs-1:0]             job_desc_done_q;
  logic  [                    Jobs-1:0]             job_major_done_q;
  logic  [                    Jobs-1:0]             job_alloc_done_q;
  logic  [                    Jobs-1:0]             job_cmds_done_q;
  logic  [                    Jobs-1:0]             job_hdr_done_q;
  logic  [                    Jobs-1:0]             job_has_frag_q;

  logic  [                  SLOT_W-1:0]             job_slot_q         [Jobs];
  logic  [                  L1ID_W-1:0]             job_l1id_q         [Jobs];
  logic  [                   LINKS-1:0]             job_present_q      [Jobs];
  logic  [                   LINKS-1:0]             job_missing_q      [Jobs];
  logic                                             job_tout_q         [Jobs];
  desc_t [                   LINKS-1:0]             job_desc_q         [Jobs];
  logic  [                   LINKS-1:0]             job_left_q         [Jobs];
  logic  [                  BCID_W-1:0]             job_bcid_q         [Jobs];
  logic  [                 TTYPE_W-1:0]             job_ttype_q        [Jobs];
  logic  [                   LINKS-1:0]             job_bcmm_q         [Jobs];
  logic  [             REC_BEATS_W-1:0]             job_beats_q        [Jobs];
  logic                                             job_err_q          [Jobs];
  logic  [                  NODE_W-1:0]             job_node_q         [Jobs];
  logic  [                HANDLE_W-1:0]             job_handle_q       [Jobs];
  logic  [                   GEN_W-1:0]             job_gen_q          [Jobs];

  job_t                                             pop_job_q;
  job_t                                             alloc_job_q;
  job_t                                             cmd_job_q;
  job_t                                             emit_job_q;
  job_t                                             free_job_q;

  // ==========================================================================
  // Close queue and descriptors
  // ==========================================================================

  logic                                             pop;
  logic                                             desc_valid_q;
  job_t                                             desc_job_q;
  logic  [                   LINKS-1:0]             desc_present;
  desc_t [                   LINKS-1:0]             desc_masked;
  logic  [                   LINKS-1:0]             desc_nonempty;
  logic  [                   LINKS-1:0][BCID_W-1:0] desc_bcid;
  logic  [                   LINKS-1:0][WCNT_W-1:0] desc_words;

  logic                                             release_push_ready;
  logic  [$clog2(ReleaseDepth + 1)-1:0]             release_count;
  logic                                             release_room;

  // A popped close entry releases its slot one cycle later, so the release
  // queue must have room for that entry as well.
  assign release_room  = (32'(release_count) + 32'(desc_valid_q)) < ReleaseDepth;
  assign close_ready_o = !quiesce_i && !job_valid_q[pop_job_q] && release_room;
  assign pop           = close_valid_i && close_ready_o;
  assign desc_rd_o     = pop;
  assign desc_slot_o   = close_i.slot;

  assign desc_present  = job_present_q[desc_job_q];

  always_comb begin
    for (int k = 0; k < int'(LINKS); k++) begin
      desc_masked[k]   = desc_present[k] ? desc_i[k] : '0;
      desc_nonempty[k] = (desc_masked[k].words != '0);
      desc_bcid[k]     = desc_masked[k].bcid;
      desc_words[k]    = desc_masked[k].words;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= 1'b0;
      desc_job_q   <= '0;
      pop_job_q    <= '0;
    end else begin
      desc_valid_q <= pop;
      if (pop) begin
        desc_job_q <= pop_job_q;
        pop_job_q  <= pop_job_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      job_slot_q[pop_job_q]    <= close_i.slot;
      job_l1id_q[pop_job_q]    <= close_i.l1id;
      job_present_q[pop_job_q] <= close_i.present[LINKS-1:0];
      job_missing_q[pop_job_q] <= close_i.missing[LINKS-1:0];
      job_tout_q[pop_job_q]    <= close_i.tout;
    end
    if (desc_valid_q) begin
      job_desc_q[desc_job_q] <= desc_masked;
    end
  end

  lrb_fifo #(
      .DEPTH (ReleaseDepth),
      .data_t(logic [SLOT_W-1:0])
  ) u_release_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(desc_valid_q),
      .push_ready_o(release_push_ready),
      .push_data_i (job_slot_q[desc_job_q]),
      .pop_valid_o (release_valid_o),
      .pop_ready_i (release_ready_i),
      .pop_data_o  (release_slot_o),
      .count_o     (release_count)
  );

  // ==========================================================================
  // Majority BCID and length
  // ==========================================================================

  logic                     major_valid;
  job_t                     major_job;
  logic [$clog2(LINKS)-1:0] major_winner;
  logic [        LINKS-1:0] major_bcmm;
  logic [  REC_BEATS_W-1:0] major_beats;

  lrb_record_major #(
      .CFG  (CFG),
      .TAG_W(JobW)
  ) u_major (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (desc_valid_q),
      .tag_i    (desc_job_q),
      .present_i(desc_present),
      .bcid_i   (desc_bcid),
      .words_i  (desc_words),
      .valid_o  (major_valid),
      .tag_o    (major_job),
      .winner_o (major_winner),
      .bcmm_o   (major_bcmm),
      .beats_o  (major_beats)
  );

  // Any error bit in the header, for the monitor selector
  logic major_err;

  always_comb begin
    major_err = job_tout_q[major_job] || (major_bcmm != '0);
    for (int k = 0; k < int'(LINKS); k++) begin
      major_err |= (job_desc_q[major_job][k].err != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (major_valid) begin
      job_bcid_q[major_job]  <= job_desc_q[major_job][major_winner].bcid;
      job_ttype_q[major_job] <= job_desc_q[major_job][major_winner].ttype;
      job_bcmm_q[major_job]  <= major_bcmm;
      job_beats_q[major_job] <= major_beats;
      job_err_q[major_job]   <= major_err;
    end
  end

  // ==========================================================================
  // Node grant and decision handle
  // ==========================================================================

  logic              alloc_node_valid_q;
  logic [NODE_W-1:0] alloc_node_q;
  logic              grant_fire;
  logic              alloc_fire;

  // The grant is taken only for a record already popped, so a node is never
  // charged for a record that does not exist.
  assign grant_ready_o = job_valid_q[alloc_job_q] && !job_alloc_done_q[alloc_job_q] &&
      !alloc_node_valid_q;
  assign grant_fire = grant_valid_i && grant_ready_o;
  assign alloc_valid_o = alloc_node_valid_q;
  assign alloc_fire = alloc_valid_o && alloc_ready_i;

  always_comb begin
    alloc_req_o      = '0;
    alloc_req_o.l1id = job_l1id_q[alloc_job_q];
    alloc_req_o.node = alloc_node_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_node_valid_q <= 1'b0;
      alloc_node_q       <= '0;
      alloc_job_q        <= '0;
    end else begin
      if (grant_fire) begin
        alloc_node_valid_q <= 1'b1;
        alloc_node_q       <= grant_node_i;
      end else if (alloc_fire) begin
        alloc_node_valid_q <= 1'b0;
        alloc_job_q        <= alloc_job_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      job_node_q[alloc_job_q]   <= alloc_node_q;
      job_handle_q[alloc_job_q] <= alloc_rsp_i.handle;
      job_gen_q[alloc_job_q]    <= alloc_rsp_i.gen;
    end
  end

  // ==========================================================================
  // Page read commands
  // ==========================================================================

  logic                    cmd_active;
  logic                    cmd_load;
  logic                    cmd_done;
  logic [       LINKS-1:0] cmd_left_next;
  logic                    frag_valid;
  logic                    frag_pop;
  logic [      LINK_W-1:0] frag_link;
  logic [FRAG_BEATS_W-1:0] frag_beats;
  logic [             2:0] frag_last_words;
  logic [        PosW-1:0] frag_roi_lo;
  logic [        PosW-1:0] frag_roi_hi;
  logic                    frag_last;

  assign cmd_active = job_valid_q[cmd_job_q] && job_desc_done_q[cmd_job_q] &&
      !job_cmds_done_q[cmd_job_q];

  lrb_record_cmd #(
      .CFG   (CFG),
      .TAG_W (JobW),
      .DEPTH (FragDepth),
      .POS_W (PosW),
      .desc_t(desc_t),
      .cmd_t (cmd_t)
  ) u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .active_i         (cmd_active),
      .left_i           (job_left_q[cmd_job_q]),
      .desc_i           (job_desc_q[cmd_job_q]),
      .job_o            (cmd_job_q),
      .load_o           (cmd_load),
      .left_o           (cmd_left_next),
      .done_o           (cmd_done),
      .rd_cmd_valid_o   (rd_cmd_valid_o),
      .rd_cmd_ready_i   (rd_cmd_ready_i),
      .rd_cmd_o         (rd_cmd_o),
      .frag_valid_o     (frag_valid),
      .frag_pop_i       (frag_pop),
      .frag_link_o      (frag_link),
      .frag_beats_o     (frag_beats),
      .frag_last_words_o(frag_last_words),
      .frag_roi_lo_o    (frag_roi_lo),
      .frag_roi_hi_o    (frag_roi_hi),
      .frag_last_o      (frag_last)
  );

  // ==========================================================================
  // Job state
  // ==========================================================================

  logic emit_start;
  logic emit_hdr2;
  logic job_free;

  assign job_free = job_valid_q[free_job_q] && job_hdr_done_q[free_job_q] &&
      job_cmds_done_q[free_job_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q      <= '0;
      job_desc_done_q  <= '0;
      job_major_done_q <= '0;
      job_alloc_done_q <= '0;
      job_cmds_done_q  <= '0;
      job_hdr_done_q   <= '0;
      job_has_frag_q   <= '0;
      free_job_q       <= '0;
      for (int j = 0; j < int'(Jobs); j++) begin
        job_left_q[j] <= '0;
      end
    end else begin
      if (job_free) begin
        job_valid_q[free_job_q]      <= 1'b0;
        job_desc_done_q[free_job_q]  <= 1'b0;
        job_major_done_q[free_job_q] <= 1'b0;
        job_alloc_done_q[free_job_q] <= 1'b0;
        job_cmds_done_q[free_job_q]  <= 1'b0;
        job_hdr_done_q[free_job_q]   <= 1'b0;
        free_job_q                   <= free_job_q + 1'b1;
      end
      if (pop) begin
        job_valid_q[pop_job_q] <= 1'b1;
      end
      if (desc_valid_q) begin
        job_desc_done_q[desc_job_q] <= 1'b1;
        job_left_q[desc_job_q]      <= desc_nonempty;
        job_has_frag_q[desc_job_q]  <= (desc_nonempty != '0);
      end
      if (major_valid) begin
        job_major_done_q[major_job] <= 1'b1;
      end
      if (alloc_fire) begin
        job_alloc_done_q[alloc_job_q] <= 1'b1;
      end
      if (cmd_load) begin
        job_left_q[cmd_job_q] <= cmd_left_next;
      end
      if (cmd_done) begin
        job_cmds_done_q[cmd_job_q] <= 1'b1;
      end
      if (emit_hdr2) begin
        job_hdr_done_q[emit_job_q] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Beat sequencer
  // ==========================================================================

  emit_state_e                    emit_state_q;
  logic                           prefer_notice_q;
  logic        [      NODE_W-1:0] emit_node_q;
  logic        [FRAG_BEATS_W-1:0] frag_beat_q;

  logic                           job_ready;
  logic                           out_ready;
  logic                           out_push;
  out_beat_t                      out_beat;
  logic                           notice_fire;
  logic                           rd_fire;
  logic                           frag_last_beat;
  logic                           emit_hdr1;

  assign job_ready = job_valid_q[emit_job_q] && job_major_done_q[emit_job_q] &&
      job_alloc_done_q[emit_job_q];

  // Records and notices alternate when both wait. Notices enter only between
  // records, and neither starts while quiesce is up.
  assign notice_ready_o = (emit_state_q == EMIT_IDLE) && !quiesce_i && out_ready &&
      (!job_ready || prefer_notice_q);
  assign notice_fire = notice_valid_i && notice_ready_o;
  assign emit_start = (emit_state_q == EMIT_IDLE) && !quiesce_i && out_ready && job_ready &&
      !(prefer_notice_q && notice_valid_i);
  assign emit_hdr1 = (emit_state_q == EMIT_HDR1) && out_ready;
  assign emit_hdr2 = (emit_state_q == EMIT_HDR2) && out_ready;

  assign rd_ready_o = (emit_state_q == EMIT_FRAG) && out_ready && frag_valid;
  assign rd_fire = rd_valid_i && rd_ready_o;
  assign frag_last_beat = (frag_beat_q == frag_beats - 1'b1);
  assign frag_pop = rd_fire && frag_last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      emit_state_q    <= EMIT_IDLE;
      emit_job_q      <= '0;
      prefer_notice_q <= 1'b0;
      emit_node_q     <= '0;
      frag_beat_q     <= '0;
    end else begin
      if (notice_fire) begin
        prefer_notice_q <= 1'b0;
      end
      case (emit_state_q)
        EMIT_IDLE: begin
          if (emit_start) begin
            emit_state_q    <= EMIT_HDR1;
            emit_node_q     <= job_node_q[emit_job_q];
            prefer_notice_q <= 1'b1;
          end
        end
        EMIT_HDR1: begin
          if (emit_hdr1) begin
            emit_state_q <= EMIT_HDR2;
          end
        end
        EMIT_HDR2: begin
          if (emit_hdr2) begin
            emit_state_q <= job_has_frag_q[emit_job_q] ? EMIT_FRAG : EMIT_IDLE;
            emit_job_q   <= emit_job_q + 1'b1;
          end
        end
        EMIT_FRAG: begin
          if (rd_fire) begin
            if (frag_last_beat) begin
              frag_beat_q <= '0;
              if (frag_last) begin
                emit_state_q <= EMIT_IDLE;
              end
            end else begin
              frag_beat_q <= frag_beat_q + 1'b1;
            end
          end
        end
        default: emit_state_q <= EMIT_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Beat contents
  // --------------------------------------------------------------------------

  rec_hdr0_t                      hdr0;
  rec_hdr0_t                      notice_beat;
  logic      [        BEAT_W-1:0] hdr1;
  logic      [        BEAT_W-1:0] hdr2;
  logic      [WORDS_PER_BEAT-1:0] frag_keep;
  logic      [WORDS_PER_BEAT-1:0] frag_roi;
  logic      [        BEAT_W-1:0] frag_data;
  logic      [          PosW-1:0] word_pos;

  always_comb begin
    hdr0                    = '0;
    hdr0.l1id               = job_l1id_q[emit_job_q];
    hdr0.bcid               = job_bcid_q[emit_job_q];
    hdr0.ttype              = job_ttype_q[emit_job_q];
    hdr0.handle             = job_handle_q[emit_job_q];
    hdr0.gen                = job_gen_q[emit_job_q];
    hdr0.epoch              = epoch_i;
    hdr0.tout               = job_tout_q[emit_job_q];
    hdr0.node               = job_node_q[emit_job_q];
    hdr0.present[LINKS-1:0] = job_present_q[emit_job_q];
    hdr0.missing[LINKS-1:0] = job_missing_q[emit_job_q];
    hdr0.kind               = KIND_RECORD;
    hdr0.beats              = job_beats_q[emit_job_q];
  end

  always_comb begin
    notice_beat        = '0;
    notice_beat.l1id   = notice_i.l1id;
    notice_beat.handle = notice_i.handle;
    notice_beat.gen    = notice_i.gen;
    notice_beat.epoch  = notice_i.epoch;
    notice_beat.node   = notice_i.node;
    notice_beat.kind   = KIND_NOTICE;
    notice_beat.beats  = REC_BEATS_W'(1);
  end

  always_comb begin
    hdr1 = '0;
    hdr2 = '0;
    for (int k = 0; k < int'(LINKS); k++) begin
      hdr1[HDR_LINK_FIELD_W*k+:HDR_LINK_FIELD_W] = HDR_LINK_FIELD_W'(job_desc_q[emit_job_q][k].words);
      hdr2[HDR_LINK_FIELD_W*k+:HDR_LINK_FIELD_W] = HDR_LINK_FIELD_W'(job_desc_q[emit_job_q][k].err) |
          HDR_LINK_FIELD_W'(job_bcmm_q[emit_job_q][k]);
    end
  end

  always_comb begin
    for (int i = 0; i < int'(WORDS_PER_BEAT); i++) begin
      word_pos                    = {frag_beat_q, 2'b00} + PosW'(i);
      frag_keep[i]                = !frag_last_beat || (i < int'(frag_last_words));
      frag_roi[i]                 = (word_pos >= frag_roi_lo) && (word_pos < frag_roi_hi);
      frag_data[WORD_W*i+:WORD_W] = frag_keep[i] ? rd_beat_i.data[WORD_W*i+:WORD_W] : '0;
    end
  end

  always_comb begin
    out_beat = '0;
    out_push = 1'b0;
    if (emit_start) begin
      out_push            = 1'b1;
      out_beat.data       = BEAT_W'(hdr0);
      out_beat.keep       = '1;
      out_beat.dest       = job_node_q[emit_job_q];
      out_beat.record     = 1'b1;
      out_beat.side.first = 1'b1;
    end else if (notice_fire) begin
      out_push      = 1'b1;
      out_beat.data = BEAT_W'(notice_beat);
      out_beat.keep = '1;
      out_beat.last = 1'b1;
      out_beat.dest = notice_i.node;
    end else if (emit_hdr1) begin
      out_push        = 1'b1;
      out_beat.data   = hdr1;
      out_beat.keep   = '1;
      out_beat.dest   = emit_node_q;
      out_beat.record = 1'b1;
    end else if (emit_hdr2) begin
      out_push           = 1'b1;
      out_beat.data      = hdr2;
      out_beat.keep      = '1;
      out_beat.last      = !job_has_frag_q[emit_job_q];
      out_beat.dest      = emit_node_q;
      out_beat.record    = 1'b1;
      out_beat.side.last = !job_has_frag_q[emit_job_q];
    end else if (rd_fire) begin
      out_push           = 1'b1;
      out_beat.data      = frag_data;
      out_beat.keep      = frag_keep;
      out_beat.last      = frag_last_beat && frag_last;
      out_beat.dest      = emit_node_q;
      out_beat.record    = 1'b1;
      out_beat.side.roi  = frag_roi;
      out_beat.side.link = frag_link;
      out_beat.side.last = frag_last_beat && frag_last;
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================

  logic                                 out_valid;
  out_beat_t                            out_head;
  logic      [$clog2(OutDepth + 1)-1:0] out_count;

  lrb_fifo #(
      .DEPTH (OutDepth),
      .data_t(out_beat_t)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(out_push),
      .push_ready_o(out_ready),
      .push_data_i (out_beat),
      .pop_valid_o (out_valid),
      .pop_ready_i (rec_tready_i),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  assign rec_tvalid_o = out_valid;
  assign rec_tdata_o  = out_head.data;
  assign rec_tlast_o  = out_head.last;
  assign rec_tdest_o  = out_head.dest;

  always_comb begin
    for (int i = 0; i < int'(WORDS_PER_BEAT); i++) begin
      rec_tkeep_o[4*i+:4] = {4{out_head.keep[i]}};
    end
  end

  assign side_valid_o = out_valid && rec_tready_i && out_head.record;
  assign side_o       = out_head.side;

  // ==========================================================================
  // Monitor copies
  // ==========================================================================

  logic mon_copy;
  logic mon_skip;
  logic rec_idle;

  assign rec_idle = (out_count == '0) && (emit_state_q == EMIT_IDLE);

  lrb_record_mon #(
      .DEPTH(MonDepth)
  ) u_mon (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mon_sel_i    (mon_sel_i),
      .quiesce_i    (quiesce_i),
      .start_i      (emit_start),
      .ttype_i      (job_ttype_q[emit_job_q]),
      .err_i        (job_err_q[emit_job_q]),
      .beats_i      (job_beats_q[emit_job_q]),
      .copy_o       (mon_copy),
      .skip_o       (mon_skip),
      .beat_valid_i (out_push),
      .beat_record_i(out_beat.record),
      .beat_data_i  (out_beat.data),
      .beat_keep_i  (out_beat.keep),
      .beat_last_i  (out_beat.last),
      .idle_i       (rec_idle),
      .quiet_o      (quiet_o),
      .mon_tvalid_o (mon_tvalid_o),
      .mon_tready_i (mon_tready_i),
      .mon_tdata_o  (mon_tdata_o),
      .mon_tkeep_o  (mon_tkeep_o),
      .mon_tlast_o  (mon_tlast_o)
  );

  // ==========================================================================
  // Events
  // ==========================================================================

  rec_evt_t                  evt_q;
  rec_link_evt_t [LINKS-1:0] link_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q      <= '0;
      link_evt_q <= '0;
    end else begin
      evt_q          <= '0;
      evt_q.record   <= emit_start;
      evt_q.tout     <= emit_start && job_tout_q[emit_job_q];
      evt_q.notice   <= notice_fire;
      evt_q.mon_copy <= mon_copy;
      evt_q.mon_skip <= mon_skip;
      for (int k = 0; k < int'(LINKS); k++) begin
        link_evt_q[k].bcmm    <= emit_start && job_bcmm_q[emit_job_q][k];
        link_evt_q[k].missing <= emit_start && job_missing_q[emit_job_q][k];
      end
    end
  end

  assign evt_o      = evt_q;
  assign link_evt_o = link_evt_q;

  // Report to the error log and the per-node counters
  rec_rpt_t rpt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_q <= '0;
    end else begin
      rpt_q                    <= '0;
      rpt_q.valid              <= emit_start;
      rpt_q.l1id               <= job_l1id_q[emit_job_q];
      rpt_q.node               <= job_node_q[emit_job_q];
      rpt_q.tout               <= job_tout_q[emit_job_q];
      rpt_q.missing[LINKS-1:0] <= job_missing_q[emit_job_q];
      rpt_q.bcmm[LINKS-1:0]    <= job_bcmm_q[emit_job_q];
    end
  end

  assign rpt_o = rpt_q;

  /* verilator lint_off UNUSED */
  // Page counts in the descriptor and the close kind are not needed here
  logic unused;
  assign unused = release_push_ready ^ (^close_i) ^ (^rd_beat_i.last);
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic                        in_record_q;
  logic      [REC_BEATS_W-1:0] record_beats_q;
  logic      [REC_BEATS_W-1:0] record_length_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the kind and length of a packet's first beat are checked
  rec_hdr0_t                   head_hdr0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_hdr0 = rec_hdr0_t'(rec_tdata_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q     <= 1'b0;
      record_beats_q  <= '0;
      record_length_q <= '0;
    end else if (rec_tvalid_o && rec_tready_i) begin
      if (!in_record_q) begin
        record_length_q <= head_hdr0.beats;
        record_beats_q  <= REC_BEATS_W'(1);
      end else begin
        record_beats_q <= record_beats_q + 1'b1;
      end
      in_record_q <= !rec_tlast_o;
    end
  end

  a_rec_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_tvalid_o && !rec_tready_i) |=> rec_tvalid_o)
  else $error("lrb_record: TVALID dropped before TREADY");

  a_rec_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_tvalid_o && !rec_tready_i) |=>
      ($stable(
      rec_tdata_o
  ) && $stable(
      rec_tkeep_o
  ) && $stable(
      rec_tlast_o
  ) && $stable(
      rec_tdest_o
  )))
  else $error("lrb_record: record beat changed before TREADY");

  a_no_notice_in_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_tvalid_o && in_record_q) |-> out_head.record)
  else $error("lrb_record: notice inside a record");

  a_record_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_tvalid_o && rec_tready_i && rec_tlast_o && in_record_q) |->
      (record_beats_q + 1'b1 == record_length_q))
  else $error("lrb_record: TLAST disagrees with the record length");

  a_first_beat_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rec_tvalid_o && !in_record_q) |->
      ((head_hdr0.kind == KIND_RECORD) || (head_hdr0.kind == KIND_NOTICE)))
  else $error("lrb_record: packet does not start with a header");

  a_page_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_fire |-> (rd_beat_i.last == frag_last_beat))
  else $error("lrb_record: page store fragment end disagrees with the word count");

  a_alloc_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (alloc_valid_o && !alloc_ready_i) |=> (alloc_valid_o && $stable(
      alloc_req_o
  )))
  else $error("lrb_record: handle request changed before it was taken");

  a_release_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (release_valid_o && !release_ready_i) |=> (release_valid_o && $stable(
      release_slot_o
  )))
  else $error("lrb_record: slot release changed before it was taken");

  a_release_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_q |-> release_push_ready)
  else $error("lrb_record: slot release queue overflow");

  a_no_start_quiesced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      quiesce_i |-> !(pop || emit_start || notice_fire))
  else $error("lrb_record: new packet started under quiesce");

  a_one_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {emit_start, notice_fire, emit_hdr1, emit_hdr2, rd_fire}
  ))
  else $error("lrb_record: two beats pushed in one cycle");

  // Records picked and not yet past their first beat
  logic [2:0] picked_ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_ahead_q <= '0;
    end else begin
      picked_ahead_q <= picked_ahead_q + 3'(grant_fire) -
          3'(rec_tvalid_o && rec_tready_i && out_head.record && out_head.side.first);
    end
  end

  a_pick_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked_ahead_q <= 3'd3)
  else $error("lrb_record: %0d records picked ahead of the record stream", picked_ahead_q);
`endif

endmodule

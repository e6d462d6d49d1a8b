// ============================================================================
// lrb_link_rx.sv
// Link receiver, fragment checks and link FIFO
// ============================================================================

module lrb_link_rx
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type entry_t = lrb_pkg::rx_entry_t
) (
    input logic clk_i,
    input logic rst_ni,

    input chip_t chip_i,

    input logic [WORD_W-1:0] link_data_i,
    input logic              link_ctrl_i,
    input logic              link_valid_i,

    input rx_cfg_t              cfg_i,
    input logic    [WORD_W-1:0] src_id_i,
    input logic                 link_en_i,

    output logic skid_xoff_o,

    output logic   entry_valid_o,
    input  logic   entry_ready_i,
    output entry_t entry_o,

    output rx_evt_t evt_o,
    output rx_rpt_t rpt_o
);

  // FIFO capacity counts entries of four words. The RAM ring is at least
  // RingMin entries deep even when the capacity is smaller, so the status
  // read-back never finds its entry overwritten by the rest of the fragment.
  localparam int unsigned Entries = CFG.fifo_words / WORDS_PER_BEAT;
  localparam int unsigned RingMin = 32;
  localparam int unsigned Ring = (Entries > RingMin) ? Entries : RingMin;
  localparam int unsigned PtrW = $clog2(Ring);
  localparam int unsigned CountW = $clog2(Entries + 1);
  localparam int unsigned UsedW = CountW + 2;
  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned LaneW = $clog2(WORDS_PER_BEAT);

  localparam logic [WCNT_W-1:0] MaxStored = WCNT_W'(FRAG_MAX_STORED);
  localparam logic [WCNT_W-1:0] MinStored = WCNT_W'(FRAG_MIN_STORED);
  localparam logic [WCNT_W-1:0] MinCounted = WCNT_W'(FRAG_HDR_WORDS + FRAG_TRL_WORDS);
  localparam logic [UsedW-1:0] Capacity = UsedW'(Entries);

  typedef enum logic [2:0] {
    TAIL_IDLE,
    TAIL_READ_FIRST,
    TAIL_WAIT_FIRST,
    TAIL_WAIT_SECOND,
    TAIL_WRITE
  } tail_state_e;

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic              in_valid_q;
  logic              in_enable_q;
  logic [WORD_W-1:0] in_data_q;
  logic              in_start_q;
  logic              in_end_q;
  logic              in_marker_ok_q;
  logic              in_size_ok_q;
  logic              in_version_ok_q;
  logic              in_src_id_ok_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= link_valid_i;
    end
  end

  // Compare against the register values on the link side of the input
  // register. Those values fan out to every link, so the fan-out is kept out
  // of the parser cycle.
  always_ff @(posedge clk_i) begin
    in_enable_q     <= link_en_i;
    in_data_q       <= link_data_i;
    in_start_q      <= link_ctrl_i && (link_data_i == cfg_i.start_word);
    in_end_q        <= link_ctrl_i && (link_data_i == cfg_i.end_word);
    in_marker_ok_q  <= (link_data_i == cfg_i.hdr_marker);
    in_size_ok_q    <= (link_data_i == cfg_i.hdr_size);
    in_version_ok_q <= (link_data_i == cfg_i.fmt_version);
    in_src_id_ok_q  <= (link_data_i == src_id_i);
  end

  // ==========================================================================
  // Word classes
  // ==========================================================================

  logic is_start;
  logic is_end;
  logic is_word;

  assign is_start = in_valid_q && in_start_q;
  assign is_end   = in_valid_q && in_end_q && !in_start_q;
  assign is_word  = in_valid_q && !is_start && !is_end;

  // ==========================================================================
  // Parser state
  // ==========================================================================

  logic                                         in_frag_q;
  logic                                         garbage_mark_q;
  logic        [        WCNT_W-1:0]             received_q;
  logic        [        WCNT_W-1:0]             kept_q;
  rx_check_t                                    check_q;
  logic        [       TTYPE_W-1:0]             ttype_q;
  logic        [        L1ID_W-1:0]             l1id_q;
  logic        [        WORD_W-1:0]             early_status_q   [2];
  logic        [        WORD_W-1:0]             history_q        [3];
  logic        [WORDS_PER_BEAT-1:0][WORD_W-1:0] first_beat_q;
  logic        [WORDS_PER_BEAT-1:0][WORD_W-1:0] stage_beat_q;
  logic                                         first_alloc_q;
  logic                                         stage_alloc_q;
  logic                                         stage_hold_q;
  logic        [         LaneW-1:0]             hold_lane_q;
  logic                                         tail_reserved_q;
  logic        [          PtrW-1:0]             base_q;

  // Ownership of the L1ID
  logic                                         own_ready;
  own_t                                         own;

  // FIFO bookkeeping
  logic        [          PtrW-1:0]             wr_ptr_q;
  logic        [          PtrW-1:0]             wr_ptr_next_q;
  logic        [          PtrW-1:0]             rd_ptr_q;
  logic        [        CountW-1:0]             count_q;
  logic        [        CountW-1:0]             count_up_q;
  logic        [        CountW-1:0]             count_down_q;
  logic        [        CountW-1:0]             ram_count_q;
  logic        [        CountW-1:0]             ram_count_up_q;
  logic        [        CountW-1:0]             ram_count_down_q;
  logic                                         written_q;
  logic                                         pop_read_q;
  logic        [               1:0]             out_count_q;
  entry_t                                       out_q            [2];

  // Tail entry
  rx_tail_t                                     tail_q;
  tail_state_e                                  tail_state_q;
  logic        [          PtrW-1:0]             first_addr_q;
  logic        [          PtrW-1:0]             second_addr_q;
  logic        [         LaneW-1:0]             first_lane_q;
  logic        [         LaneW-1:0]             second_lane_q;
  logic                                         second_same_q;
  logic                                         second_read_q;

  // Decodes of the kept and received counts, registered beside the counts so
  // that the FIFO write enable and the counts it steers start from flops.
  typedef struct packed {
    logic at_bcid;
    logic at_min;
    logic short_frag;
    logic lane_full;
    logic end_partial;
  } kept_flags_t;

  function automatic kept_flags_t kept_flags(input logic [WCNT_W-1:0] kept);
    kept_flags_t flags;
    flags.at_bcid = (kept == WCNT_W'(HDR_POS_BCID));
    flags.at_min = (kept == MinStored);
    flags.short_frag = (kept < MinStored);
    flags.lane_full   = (kept >= WCNT_W'(WORDS_PER_BEAT)) &&
        (kept[LaneW-1:0] == LaneW'(WORDS_PER_BEAT - 1));
    flags.end_partial = (kept > MinStored) && (kept[LaneW-1:0] != '0);
    return flags;
  endfunction

  kept_flags_t             kept_flags_q;
  logic                    received_max_q;

  // ==========================================================================
  // Word placement and FIFO space
  // ==========================================================================

  logic        [UsedW-1:0] used;
  logic                    finish;
  logic                    begin_frag;
  logic                    stored_in;
  logic                    new_entry;
  logic                    space_ok;
  logic                    keep_word;
  logic                    storable;
  logic                    drop_full;
  logic                    drop_over;
  logic                    garbage_word;
  logic        [LaneW-1:0] lane;
  logic                    in_first;

  assign used = UsedW'(count_q) + UsedW'(written_q) + UsedW'(first_alloc_q) +
      UsedW'(stage_alloc_q) + UsedW'(tail_reserved_q) + UsedW'(tail_state_q != TAIL_IDLE);

  // A fragment ends on its end word, or as truncated on a start word.
  assign finish = in_frag_q && (is_end || is_start);
  assign begin_frag = is_start && in_enable_q;
  assign garbage_word = !in_frag_q && in_valid_q && in_enable_q && !is_start;

  assign stored_in = in_frag_q && is_word;
  assign drop_over = stored_in && received_max_q;
  assign lane = kept_q[LaneW-1:0];
  assign in_first = (kept_q < WCNT_W'(WORDS_PER_BEAT));
  assign new_entry = (lane == '0);

  // The first word also reserves the tail entry, so a tail never finds the
  // FIFO full. The check uses registered flags of the FIFO count against each
  // possible number of reserved entries, which keeps the adder of the used
  // count and the count update off the word enables.
  localparam int unsigned RoomSteps = 8;

  typedef logic [RoomSteps-1:0] room_t;

  // Bit j is set when count plus j entries fit
  function automatic room_t room_for(input int count);
    room_t room;
    for (int j = 0; j < int'(RoomSteps); j++) begin
      room[j] = (count + j <= int'(Entries));
    end
    return room;
  endfunction

  logic  [2:0] reserved;
  room_t       room_q;
  room_t       room_after;
  logic        room_top;
  logic        space_now;
  logic        space_after;

  // One more entry shifts the flags down, one fewer shifts them up.
  assign room_top = (int'(count_q) + int'(RoomSteps) <= int'(Entries));

  assign reserved = 3'(first_alloc_q) + 3'(stage_alloc_q) + 3'(tail_reserved_q) +
      3'(tail_state_q != TAIL_IDLE);

  // The entry written last cycle is not yet in count_q. Both outcomes are
  // looked up and written_q picks one last, which keeps it out of the adder.
  assign room_after = {room_top, room_q[RoomSteps-1:1]};

  always_comb begin
    if (kept_q == '0) begin
      space_now   = room_q[reserved+3'd2];
      space_after = room_after[reserved+3'd2];
    end else if (new_entry) begin
      space_now   = room_q[reserved+3'd1];
      space_after = room_after[reserved+3'd1];
    end else begin
      space_now   = 1'b1;
      space_after = 1'b1;
    end
  end

  assign space_ok  = written_q ? space_after : space_now;

  assign storable  = stored_in && !drop_over;
  assign keep_word = storable && space_ok;
  assign drop_full = storable && !space_ok;

  // ==========================================================================
  // Fragment end
  // ==========================================================================

  logic                  frag_short;
  logic                  frag_kept;
  logic                  stage_end_held;
  logic                  stage_full_held;
  logic     [WORD_W-1:0] trailer_status;
  logic     [WORD_W-1:0] trailer_data;
  logic                  trailer_first;
  logic                  count_ok;
  logic                  extract;
  logic                  readback;
  logic     [WCNT_W-1:0] status0_pos;
  logic     [WCNT_W-1:0] status1_pos;
  logic     [  PtrW-1:0] status0_addr;
  logic     [  PtrW-1:0] status1_addr;
  logic                  status_one;
  logic                  status_two;
  rx_tail_t              tail_next;

  assign frag_short = kept_flags_q.short_frag;
  assign frag_kept = finish && !frag_short;

  // Entries after the first carry the ownership of the L1ID, which is ready
  // four cycles after the L1ID word. A fragment of five to seven words ends
  // before that, so its closing stage entry is held until it is ready. The
  // full second entry can also come one cycle early and is held likewise.
  assign stage_end_held = frag_kept && kept_flags_q.end_partial && !own_ready;
  assign stage_full_held = storable && kept_flags_q.lane_full && !own_ready;

  // Trailer words are the last three stored words.
  assign trailer_status = history_q[2];
  assign trailer_data = history_q[1];
  assign trailer_first = history_q[0][0];

  assign count_ok = (kept_q >= MinCounted) &&
      (trailer_status[WORD_W-1:WCNT_W] == '0) && (trailer_data[WORD_W-1:WCNT_W] == '0) &&
      ((WCNT_W + 2)'(MinCounted) + (WCNT_W + 2)'(trailer_status[WCNT_W-1:0]) +
       (WCNT_W + 2)'(trailer_data[WCNT_W-1:0]) == (WCNT_W + 2)'(kept_q));

  assign extract = count_ok && is_end && !check_q.oversize;
  assign status_one = (trailer_status[WCNT_W-1:0] != '0);
  assign status_two = (trailer_status[WCNT_W-1:1] != '0);
  assign readback = frag_kept && extract && trailer_first && status_one;

  // Status block position when data comes first
  assign status0_pos = WCNT_W'(FRAG_HDR_WORDS) + trailer_data[WCNT_W-1:0];
  assign status1_pos = status0_pos + 1'b1;
  assign status0_addr = base_q + PtrW'(status0_pos[WCNT_W-1:LaneW]);
  assign status1_addr = base_q + PtrW'(status1_pos[WCNT_W-1:LaneW]);

  always_comb begin
    tail_next                 = '0;
    tail_next.check           = check_q;
    tail_next.check.truncated = is_start;
    tail_next.check.count_err = !count_ok;
    tail_next.words           = kept_q;
    tail_next.ttype           = ttype_q;
    if (extract) begin
      tail_next.status_count = trailer_status[WCNT_W-1:0];
      tail_next.data_count   = trailer_data[WCNT_W-1:0];
      tail_next.data_first   = trailer_first;
      if (!trailer_first) begin
        tail_next.status0 = status_one ? early_status_q[0] : '0;
        tail_next.status1 = status_two ? early_status_q[1] : '0;
      end
    end
  end

  // ==========================================================================
  // Ownership of the L1ID
  // ==========================================================================

  lrb_link_own #(
      .CFG  (CFG),
      .own_t(own_t)
  ) u_own (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .chip_i (chip_i),
      .word_i (in_data_q),
      .take_i (keep_word && kept_q == WCNT_W'(HDR_POS_L1ID)),
      .ready_o(own_ready),
      .own_o  (own)
  );

  // ==========================================================================
  // Parser
  // ==========================================================================

  logic [WCNT_W-1:0] kept_next;

  assign kept_next = kept_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frag_q       <= 1'b0;
      garbage_mark_q  <= 1'b0;
      received_q      <= '0;
      received_max_q  <= 1'b0;
      kept_q          <= '0;
      kept_flags_q    <= kept_flags('0);
      check_q         <= '0;
      first_alloc_q   <= 1'b0;
      stage_alloc_q   <= 1'b0;
      stage_hold_q    <= 1'b0;
      tail_reserved_q <= 1'b0;
    end else begin
      // Held stage entry goes out once the ownership is known. A new stage
      // entry started in the same cycle takes stage_alloc_q again below.
      if (stage_hold_q && own_ready) begin
        stage_hold_q  <= 1'b0;
        stage_alloc_q <= 1'b0;
      end

      // Stored word
      if (stored_in) begin
        if (drop_over) begin
          check_q.oversize <= 1'b1;
        end else begin
          received_q     <= received_q + 1'b1;
          received_max_q <= (received_q + 1'b1 == MaxStored);
        end
        if (drop_full) begin
          check_q.fifo_ovf <= 1'b1;
        end
      end

      if (keep_word) begin
        kept_q       <= kept_next;
        kept_flags_q <= kept_flags(kept_next);
        if (kept_q == '0) begin
          first_alloc_q   <= 1'b1;
          tail_reserved_q <= 1'b1;
        end else if (!in_first && new_entry) begin
          stage_alloc_q <= 1'b1;
        end
        if (kept_q == WCNT_W'(HDR_POS_BCID)) begin
          first_alloc_q <= 1'b0;
        end
        if (!in_first && lane == LaneW'(WORDS_PER_BEAT - 1) && own_ready) begin
          stage_alloc_q <= 1'b0;
        end
        if (stage_full_held) begin
          stage_hold_q <= 1'b1;
        end
        case (kept_q)
          WCNT_W'(HDR_POS_MARKER):  check_q.marker_err <= !in_marker_ok_q;
          WCNT_W'(HDR_POS_SIZE):    check_q.size_err <= !in_size_ok_q;
          WCNT_W'(HDR_POS_VERSION): check_q.version_err <= !in_version_ok_q;
          WCNT_W'(HDR_POS_SRC_ID):  check_q.src_id_err <= !in_src_id_ok_q;
          default: ;
        endcase
      end

      // Fragment end
      if (finish) begin
        in_frag_q       <= 1'b0;
        first_alloc_q   <= 1'b0;
        tail_reserved_q <= 1'b0;
        if (!frag_short && (kept_q == MinStored || stage_end_held)) begin
          stage_hold_q <= 1'b1;
        end else if (!(stage_hold_q && !own_ready)) begin
          stage_alloc_q <= 1'b0;
        end
      end

      // Garbage between fragments
      if (garbage_word) begin
        garbage_mark_q <= 1'b1;
      end

      // Fragment start
      if (begin_frag) begin
        in_frag_q       <= 1'b1;
        garbage_mark_q  <= 1'b0;
        received_q      <= '0;
        received_max_q  <= 1'b0;
        kept_q          <= '0;
        kept_flags_q    <= kept_flags('0);
        check_q         <= '0;
        check_q.garbage <= garbage_mark_q;
      end
    end
  end

  // Word capture
  always_ff @(posedge clk_i) begin
    if (frag_kept) begin
      hold_lane_q <= lane;
    end else if (stage_full_held) begin
      hold_lane_q <= '0;
    end
    if (begin_frag) begin
      ttype_q           <= '0;
      early_status_q[0] <= '0;
      early_status_q[1] <= '0;
      history_q[0]      <= '0;
      history_q[1]      <= '0;
      history_q[2]      <= '0;
    end else if (keep_word) begin
      history_q[0] <= in_data_q;
      history_q[1] <= history_q[0];
      history_q[2] <= history_q[1];
      if (in_first) begin
        first_beat_q[lane] <= in_data_q;
      end else if (new_entry) begin
        stage_beat_q    <= '0;
        stage_beat_q[0] <= in_data_q;
      end else begin
        stage_beat_q[lane] <= in_data_q;
      end
      case (kept_q)
        WCNT_W'(HDR_POS_L1ID):       l1id_q <= in_data_q;
        WCNT_W'(HDR_POS_TTYPE):      ttype_q <= in_data_q[TTYPE_W-1:0];
        WCNT_W'(FRAG_HDR_WORDS):     early_status_q[0] <= in_data_q;
        WCNT_W'(FRAG_HDR_WORDS + 1): early_status_q[1] <= in_data_q;
        default:                     ;
      endcase
    end
  end

  // ==========================================================================
  // FIFO writes
  // ==========================================================================

  // Write sources, one per cycle: the first entry once the BCID word is in
  // (or at the end of a five-word fragment), a full or closing stage entry,
  // the held stage entry, then the tail entry.
  logic first_write;
  logic first_write_end;
  logic stage_write_full;
  logic stage_write_end;
  logic stage_write_held;
  logic parser_write;
  logic tail_ready;
  logic tail_write;
  logic ram_we;
  entry_t ram_wdata;
  entry_t ram_rdata;
  entry_t first_entry;
  entry_t stage_entry;
  entry_t tail_entry;
  rx_tail_t tail_out;

  assign first_write_end = frag_kept && kept_flags_q.at_min;
  // A word that completes an entry always has room, because its entry was
  // reserved by an earlier word. The writes are therefore decided without the
  // space check, which keeps that check off the RAM write and the pointers.
  assign first_write = (storable && kept_flags_q.at_bcid) || first_write_end;
  assign stage_write_full = storable && kept_flags_q.lane_full && own_ready;
  assign stage_write_end = frag_kept && kept_flags_q.end_partial && own_ready;
  assign stage_write_held = stage_hold_q && own_ready;
  assign parser_write = first_write || stage_write_full || stage_write_end;

  always_comb begin
    first_entry         = '0;
    first_entry.first   = 1'b1;
    first_entry.nwords  = 3'(WORDS_PER_BEAT);
    first_entry.l1id    = l1id_q;
    first_entry.bcid    = first_write_end ? '0 : in_data_q[BCID_W-1:0];
    first_entry.payload = first_beat_q;
  end

  always_comb begin
    stage_entry         = '0;
    stage_entry.own     = own;
    stage_entry.payload = stage_beat_q;
    if (stage_write_full) begin
      stage_entry.nwords = 3'(WORDS_PER_BEAT);
      stage_entry.payload[BEAT_W-1-:WORD_W] = in_data_q;
    end else if (stage_hold_q) begin
      // Lane 0 stands for a held full entry
      stage_entry.nwords = {hold_lane_q == '0, hold_lane_q};
    end else begin
      stage_entry.nwords = {1'b0, lane};
    end
  end

  // Status words read back by address arrive from the RAM one cycle after
  // each read and go straight into the tail entry.
  always_comb begin
    tail_out = tail_q;
    if (tail_state_q == TAIL_WAIT_FIRST) begin
      tail_out.status0 = ram_rdata.payload[first_lane_q*WORD_W+:WORD_W];
      if (second_same_q) begin
        tail_out.status1 = ram_rdata.payload[second_lane_q*WORD_W+:WORD_W];
      end
    end else if (tail_state_q == TAIL_WAIT_SECOND) begin
      tail_out.status1 = ram_rdata.payload[second_lane_q*WORD_W+:WORD_W];
    end
  end

  always_comb begin
    tail_entry         = '0;
    tail_entry.tail    = 1'b1;
    tail_entry.own     = own;
    tail_entry.payload = BEAT_W'(tail_out);
  end

  assign tail_ready = (tail_state_q == TAIL_WRITE) ||
      (tail_state_q == TAIL_WAIT_FIRST && !second_read_q) || (tail_state_q == TAIL_WAIT_SECOND);
  assign tail_write = tail_ready && !parser_write && !stage_hold_q;
  assign ram_we = parser_write || stage_write_held || tail_write;

  always_comb begin
    if (first_write) begin
      ram_wdata = first_entry;
    end else if (stage_write_full || stage_write_end || stage_hold_q) begin
      ram_wdata = stage_entry;
    end else begin
      ram_wdata = tail_entry;
    end
  end

  // ==========================================================================
  // Tail entry and status read-back
  // ==========================================================================

  logic            readback_read;
  logic [PtrW-1:0] readback_addr;

  // The first read-back waits one cycle after the end word. The count check
  // and the fragment end then stay off the FIFO read and its counts.
  assign readback_read = (tail_state_q == TAIL_READ_FIRST) ||
      (tail_state_q == TAIL_WAIT_FIRST && second_read_q);
  assign readback_addr = (tail_state_q == TAIL_READ_FIRST) ? first_addr_q : second_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_state_q <= TAIL_IDLE;
    end else begin
      case (tail_state_q)
        TAIL_READ_FIRST: begin
          tail_state_q <= TAIL_WAIT_FIRST;
        end
        TAIL_WAIT_FIRST: begin
          if (second_read_q) begin
            tail_state_q <= TAIL_WAIT_SECOND;
          end else if (tail_write) begin
            tail_state_q <= TAIL_IDLE;
          end else begin
            tail_state_q <= TAIL_WRITE;
          end
        end
        TAIL_WAIT_SECOND, TAIL_WRITE: begin
          if (tail_write) begin
            tail_state_q <= TAIL_IDLE;
          end else begin
            tail_state_q <= TAIL_WRITE;
          end
        end
        default: ;
      endcase
      if (frag_kept) begin
        tail_state_q <= readback ? TAIL_READ_FIRST : TAIL_WRITE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (frag_kept) begin
      tail_q        <= tail_next;
      first_lane_q  <= status0_pos[LaneW-1:0];
      first_addr_q  <= status0_addr;
      second_lane_q <= status1_pos[LaneW-1:0];
      second_addr_q <= status1_addr;
      second_same_q <= status_two && (status1_addr == status0_addr);
      second_read_q <= status_two && (status1_addr != status0_addr);
    end else begin
      tail_q <= tail_out;
    end
  end

  // ==========================================================================
  // FIFO RAM and output stage
  // ==========================================================================

  logic                pop;
  logic   [       1:0] out_after_pop;
  logic                bypass;
  logic                pop_read;
  logic                ram_re;
  logic   [  PtrW-1:0] ram_raddr;
  logic                out_load;
  entry_t              out_load_data;
  logic   [EntryW-1:0] ram_rdata_raw;
  entry_t              written_data_q;

  assign pop = entry_valid_o && entry_ready_i;
  assign out_after_pop = out_count_q - 2'(pop);

  // Every entry is written to the RAM, also when it passes straight to the
  // output stage, because the status read-back may need it later. The
  // straight path starts from a copy of the write one cycle later, so the
  // space check and the write select stay off the output stage load. It is
  // not taken into a full stage that pops in the same cycle, which keeps the
  // pop off the load enable. The entry is then read from the RAM instead.
  assign bypass = written_q && (ram_count_q == '0) && !pop_read_q && (out_count_q < 2'd2);
  assign pop_read = (ram_count_q != '0) && !readback_read && ((out_after_pop + 2'(pop_read_q)) < 2'd2);
  assign ram_re = pop_read || readback_read;
  assign ram_raddr = readback_read ? readback_addr : rd_ptr_q;

  lrb_ram_1r1w #(
      .DEPTH(Ring),
      .WIDTH(EntryW)
  ) u_fifo_ram (
      .clk_i  (clk_i),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata_raw)
  );

  assign ram_rdata = entry_t'(ram_rdata_raw);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q         <= '0;
      wr_ptr_next_q    <= PtrW'(1);
      rd_ptr_q         <= '0;
      count_q          <= '0;
      count_up_q       <= CountW'(1);
      count_down_q     <= '1;
      room_q           <= room_for(0);
      ram_count_q      <= '0;
      ram_count_up_q   <= CountW'(1);
      ram_count_down_q <= '1;
      pop_read_q       <= 1'b0;
      out_count_q      <= '0;
      written_q        <= 1'b0;
    end else begin
      // The next write address is kept ready, so the late write enable
      // only selects and the increment stays off its path.
      if (ram_we) begin
        wr_ptr_q      <= wr_ptr_next_q;
        wr_ptr_next_q <= wr_ptr_next_q + 1'b1;
      end
      if (pop_read || bypass) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      // Each count keeps its neighbours in registers, so the late pop only
      // selects. The count takes a write one cycle late from written_q,
      // which keeps the word decode and the write enable off these flops.
      if (written_q && !pop) begin
        count_q      <= count_up_q;
        count_up_q   <= count_up_q + 1'b1;
        count_down_q <= count_q;
        room_q       <= {room_top, room_q[RoomSteps-1:1]};
      end else if (pop && !written_q) begin
        count_q      <= count_down_q;
        count_up_q   <= count_q;
        count_down_q <= count_down_q - 1'b1;
        room_q       <= {room_q[RoomSteps-2:0], 1'b1};
      end
      if (written_q && !bypass && !pop_read) begin
        ram_count_q      <= ram_count_up_q;
        ram_count_up_q   <= ram_count_up_q + 1'b1;
        ram_count_down_q <= ram_count_q;
      end else if (pop_read && !(written_q && !bypass)) begin
        ram_count_q      <= ram_count_down_q;
        ram_count_up_q   <= ram_count_q;
        ram_count_down_q <= ram_count_down_q - 1'b1;
      end
      pop_read_q  <= pop_read;
      out_count_q <= out_after_pop + 2'(out_load);
      written_q   <= ram_we;
    end
  end

  // The copy is taken in every cycle, so the write enable does not also
  // drive its flops.
  always_ff @(posedge clk_i) begin
    written_data_q <= ram_wdata;
    if (first_write) begin
      base_q <= wr_ptr_q;
    end
  end

  assign out_load = pop_read_q || bypass;
  assign out_load_data = pop_read_q ? ram_rdata : written_data_q;

  always_ff @(posedge clk_i) begin
    if (pop) begin
      out_q[0] <= out_q[1];
    end
    if (out_load) begin
      out_q[out_after_pop[0]] <= out_load_data;
    end
  end

  assign entry_valid_o = (out_count_q != '0);
  assign entry_o = out_q[0];

  // ==========================================================================
  // XOFF and events
  // ==========================================================================

  // Any n link words take at most n / 2 + 2 entries beyond those already
  // reserved (fragments of five words, each cut by the next start word), and
  // a source that keeps the margin presents up to margin + 2 words past the
  // last decision that let it run. XOFF therefore rises below margin / 2 + 3
  // free entries. The cap leaves room for the three entries that an open
  // fragment can hold reserved, so XOFF falls once the FIFO is read out.
  localparam int unsigned ThresholdW = $bits(cfg_i.skid_margin) + 1;
  localparam int unsigned OpenReserved = 3;
  localparam int unsigned ThresholdMax = (Entries > OpenReserved + 1) ? Entries - OpenReserved : 1;

  logic [ThresholdW-1:0] threshold;
  logic [     UsedW-1:0] used_limit_q;

  always_comb begin
    threshold = ThresholdW'(cfg_i.skid_margin[$bits(cfg_i.skid_margin)-1:1]) + ThresholdW'(3);
    if (cfg_i.skid_margin == '0) begin
      threshold = '0;
    end else if (threshold > ThresholdW'(ThresholdMax)) begin
      threshold = ThresholdW'(ThresholdMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_limit_q <= Capacity;
      skid_xoff_o  <= 1'b0;
      evt_o        <= '0;
    end else begin
      used_limit_q     <= Capacity - UsedW'(threshold);
      skid_xoff_o      <= (used > used_limit_q);
      evt_o.garbage    <= garbage_word;
      evt_o.short_drop <= finish && frag_short;
      evt_o.fifo_ovf   <= drop_full;
    end
  end

  // --------------------------------------------------------------------------
  // Error log report
  // --------------------------------------------------------------------------

  // Garbage is reported once per run and a full FIFO once per fragment. No
  // event shares a cycle with the L1ID word, so the registered L1ID of the
  // last header is the one to report.
  logic [L1ID_W-1:0] last_l1id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_l1id_q <= '0;
      rpt_o       <= '0;
    end else begin
      if (keep_word && kept_q == WCNT_W'(HDR_POS_L1ID)) begin
        last_l1id_q <= in_data_q;
      end
      rpt_o.l1id           <= last_l1id_q;
      rpt_o.evt.garbage    <= garbage_word && !garbage_mark_q;
      rpt_o.evt.short_drop <= finish && frag_short;
      rpt_o.evt.fifo_ovf   <= drop_full && !check_q.fifo_ovf;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_entry_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_o && !entry_ready_i |=> entry_valid_o && $stable(
      entry_o
  ))
  else $error("lrb_link_rx: entry withdrawn or changed before ready");

  a_used_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= Capacity)
  else $error("lrb_link_rx: %0d entries in use past capacity %0d", used, Entries);

  a_count_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (CountW + 2)'(ram_count_q) + (CountW + 2)'(pop_read_q) + (CountW + 2)'(out_count_q) ==
      (CountW + 2)'(count_q))
  else $error("lrb_link_rx: RAM, read and output counts disagree with the FIFO count");

  a_room_check :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      space_ok == ((kept_q == '0) ? (used + UsedW'(2) <= Capacity) :
                   new_entry ? (used + UsedW'(1) <= Capacity) : 1'b1))
  else $error("lrb_link_rx: space check disagrees with the used count %0d", used);

  a_write_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (first_write && !first_write_end) || stage_write_full |-> space_ok)
  else $error("lrb_link_rx: entry written from a word without room");

  a_load_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_load |-> out_count_q < 2'd2)
  else $error("lrb_link_rx: output stage loaded while full");

  a_count_neighbours :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_up_q == count_q + 1'b1 && count_down_q == count_q - 1'b1 &&
      ram_count_up_q == ram_count_q + 1'b1 && ram_count_down_q == ram_count_q - 1'b1 &&
      room_q == room_for(
      int'(count_q)
  ))
  else $error("lrb_link_rx: count neighbours or room flags out of step");

  a_write_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_ptr_next_q == wr_ptr_q + 1'b1)
  else $error("lrb_link_rx: next write address out of step");

  a_out_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_count_q <= 2'd2)
  else $error("lrb_link_rx: output stage overflow");

  a_valid_has_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid_o |-> (count_q != '0))
  else $error("lrb_link_rx: output valid with an empty FIFO");

  a_one_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {first_write, stage_write_full, stage_write_end, stage_write_held}
  ))
  else $error("lrb_link_rx: two writes in one cycle");

  a_tail_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_write |-> (tail_state_q == TAIL_IDLE) || tail_write)
  else $error("lrb_link_rx: first entry written before the previous tail");

  a_tail_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      frag_kept |-> (tail_state_q == TAIL_IDLE) || tail_write)
  else $error("lrb_link_rx: fragment ended with the previous tail still pending");

  a_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_write_full || stage_write_end |-> wr_ptr_q == base_q + PtrW'(kept_q[WCNT_W-1:LaneW]))
  else $error("lrb_link_rx: stage entry not contiguous with its first entry");

  logic [PtrW-1:0] written_span;
  logic [PtrW-1:0] status0_offset;
  logic [PtrW-1:0] status1_offset;

  assign written_span   = wr_ptr_q - base_q;
  assign status0_offset = status0_addr - base_q;
  assign status1_offset = status1_addr - base_q;

  a_readback_fresh :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      readback |-> (status0_offset < written_span) &&
      (!status_two || status1_offset < written_span) && (written_span <= PtrW'(16)))
  else $error("lrb_link_rx: status read-back outside the written fragment");

  a_report_not_on_l1id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (keep_word && kept_q == WCNT_W'(HDR_POS_L1ID)) |->
      !(garbage_word || (finish && frag_short) || drop_full))
  else $error("lrb_link_rx: report in the cycle of the L1ID word");

  a_count_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept_flags_q == kept_flags(
      kept_q
  ) && received_max_q == (received_q == MaxStored))
  else $error("lrb_link_rx: registered count decodes out of step");

  a_own_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_write_full || stage_write_end || stage_write_held || tail_write |-> own_ready)
  else $error("lrb_link_rx: entry of L1ID %h written before its ownership", l1id_q);

  a_hold_not_overrun :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      keep_word && new_entry && !in_first |-> !stage_hold_q || own_ready)
  else $error("lrb_link_rx: stage entry started over a held entry");

  a_own_value :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_write_full || stage_write_end || stage_write_held || tail_write) &&
      chip_i.count != '0 |-> own.rem == CHIP_INDEX_W'(l1id_q % L1ID_W'(chip_i.count)) &&
      own.slot == SLOT_W'((l1id_q / L1ID_W'(chip_i.count)) % CFG.slots))
  else $error("lrb_link_rx: ownership of L1ID %h is not that of the fragment", l1id_q);

  if (Entries > OpenReserved + 1) begin : g_xoff_falls
    a_xoff_falls :
    assert property (@(posedge clk_i) disable iff (!rst_ni) used <= UsedW'(OpenReserved) |=>
        !skid_xoff_o)
    else $error("lrb_link_rx: XOFF raised with only an open fragment's entries in use");
  end

  a_received_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      received_q <= MaxStored && kept_q <= received_q)
  else $error("lrb_link_rx: word counts out of range");
`endif

endmodule

// ============================================================================
// lrb_sys_pkg.sv
// Scoreboard and hooks of the system testbench
// ============================================================================

package lrb_sys_pkg;

  import lrb_pkg::*;
  import lrb_frag_pkg::*;

  // ==========================================================================
  // Registers of the chip split
  // ==========================================================================

  localparam logic [15:0] SYS_REG_CTRL = 16'h0008;
  localparam logic [15:0] SYS_REG_STATUS = 16'h000C;
  localparam logic [15:0] SYS_REG_LINK_EN = 16'h0010;
  localparam logic [15:0] SYS_REG_TIMEOUT = 16'h0030;
  localparam logic [15:0] SYS_REG_CHIP = 16'h004C;
  localparam logic [15:0] SYS_REG_NODE_CFG = 16'h0400;
  localparam logic [15:0] SYS_REG_LINK_CNT = 16'h1000;
  localparam logic [15:0] SYS_REG_BLOCK_CNT = 16'h2000;

  localparam int unsigned SYS_CTRL_FLUSH = 0;
  localparam int unsigned SYS_CTRL_RUN = 2;
  localparam int unsigned SYS_STATUS_FLUSH_DONE = 0;
  localparam int unsigned SYS_STATUS_HELD = 3;

  localparam int unsigned SYS_LC_FRAGS = 0;
  localparam int unsigned SYS_LC_DUP = 5;
  localparam int unsigned SYS_LC_LATE = 6;
  localparam int unsigned SYS_LC_EVMM = 7;
  localparam int unsigned SYS_LC_WINDOW = 10;
  localparam int unsigned SYS_LC_FOREIGN = 12;
  localparam int unsigned SYS_BC_RECORDS = 0;

  localparam int unsigned SYS_ES_EVMM = 1;
  localparam int unsigned SYS_ES_IDTE = 3;
  localparam int unsigned SYS_ES_DOFL = 4;
  localparam int unsigned SYS_ES_BCMM = 0;

  // CHIP register fields
  function automatic logic [31:0] chip_reg(int unsigned count, int unsigned index);
    return (32'(count) & 32'h1F) | ((32'(index) & 32'hF) << 8);
  endfunction

  function automatic int unsigned chip_reg_count(logic [31:0] value, bit in_effect);
    return in_effect ? int'(value[20:16]) : int'(value[4:0]);
  endfunction

  function automatic int unsigned chip_reg_index(logic [31:0] value, bit in_effect);
    return in_effect ? int'(value[27:24]) : int'(value[11:8]);
  endfunction

  // The owner is the 32-bit L1ID modulo N, as the requirements define it
  function automatic int unsigned owner_of(logic [L1ID_W-1:0] l1id, int unsigned count);
    return int'(l1id % L1ID_W'(count));
  endfunction

  // ==========================================================================
  // Link jobs
  // ==========================================================================

  typedef enum int {
    SJ_SEND,
    SJ_AT,
    SJ_GAP,
    SJ_BAD_HEADER,
    SJ_TRUNCATED,
    SJ_OVERSIZE,
    SJ_NO_END,
    SJ_GARBAGE,
    SJ_DUPLICATE,
    SJ_SILENT
  } sys_job_e;

  class lrb_sys_job;
    sys_job_e                     kind;
    link_word_t                   words[$];
    longint unsigned              arg;
    logic            [WORD_W-1:0] mask;
  endclass

  // ==========================================================================
  // APB request served by the chip's requester
  // ==========================================================================

  class lrb_sys_apb_req;
    bit          write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [ 3:0] strb;
    logic [31:0] rdata;
    bit          err;
    bit          done;
  endclass

  // ==========================================================================
  // Per-chip hook for a reference model
  // ==========================================================================

  // A model of one chip sees that chip's ports through these calls. The base
  // class ignores them, so a chip runs without a model.
  class lrb_sys_hook;
    virtual function void pin_reset(longint unsigned cycle);
    endfunction
    virtual function void released(longint unsigned cycle);
    endfunction
    virtual function void datapath_running(longint unsigned cycle);
    endfunction
    virtual function void link_word(int unsigned link, logic [WORD_W-1:0] data, logic ctrl,
                                    longint unsigned cycle);
    endfunction
    virtual function void apb_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                                     logic [3:0] strb, logic [31:0] rdata, bit err,
                                     longint unsigned cycle);
    endfunction
    virtual function void record_start(axis_beat_t beat, longint unsigned cycle);
    endfunction
    virtual function void record(axis_packet_t packet, longint unsigned cycle);
    endfunction
    virtual function void decision_in(logic [DEC_DATA_W-1:0] word, longint unsigned cycle);
    endfunction
    virtual function void decision_out(logic [DEC_DATA_W-1:0] word, longint unsigned cycle);
    endfunction
    virtual function void monitor_ready(int unsigned pct, longint unsigned cycle);
    endfunction
    virtual function void stream_stalled(longint unsigned cycle);
    endfunction
    virtual function void stream_moved(longint unsigned cycle);
    endfunction
    virtual function void decision_held(longint unsigned cycle);
    endfunction
    virtual function void xoff(longint unsigned cycle);
    endfunction
    virtual function void tick(longint unsigned cycle);
    endfunction
    virtual function int unsigned final_checks();
      return 0;
    endfunction
  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // One fragment as seen on the shared link wires
  typedef struct {
    int unsigned       link;
    logic [L1ID_W-1:0] l1id;
    word_q_t           words;
    longint unsigned   start;
    longint unsigned   finish;
  } wire_frag_t;

  typedef struct {
    int unsigned       chip;
    logic [L1ID_W-1:0] l1id;
    rec_hdr0_t         header;
    logic [BEAT_W-1:0] summary;
    longint unsigned   first_valid;
    longint unsigned   cycle;
  } sys_record_t;

  // Outcome of one fragment under the sequence rules: dropped, or placed at
  // another L1ID than the one it carries. Every chip judges it alike, except
  // that with owner_only set only the owner of that L1ID places it and every
  // other chip drops it.
  typedef struct {
    logic [L1ID_W-1:0] wire_l1id;
    bit                dropped;
    logic [L1ID_W-1:0] placed_l1id;
    bit                owner_only;
  } sys_fate_t;

  // Cycles in which a change of N or a reset made the split uncertain.
  // Events with a fragment on the wires inside it may leave no record, or
  // one from either split, and chips outside `chips` are still judged.
  typedef struct {
    longint unsigned start;
    longint unsigned finish;
    int unsigned     count_before;
    int unsigned     count_after;
    bit [15:0]       chips;
  } barrier_t;

  class lrb_sys_board;

    int unsigned links;
    int unsigned chips;
    longint unsigned now = 0;
    longint unsigned checks = 0;
    longint unsigned errors = 0;
    int unsigned error_limit = 50;

    logic [WORD_W-1:0] start_word = RST_START_WORD;
    logic [WORD_W-1:0] end_word = RST_END_WORD;

    // Chip count in effect for fragments that start after each change
    longint unsigned count_from[$];
    int unsigned count_value[$];
    barrier_t barriers[$];

    // Records are judged strictly (every link present, no error) unless set
    bit strict = 1'b1;
    logic [15:0] link_mask;

    // Wires
    bit in_frag[16];
    wire_frag_t open_frag[16];
    wire_frag_t frags[logic [L1ID_W-1:0]][int];
    longint unsigned first_start[logic [L1ID_W-1:0]];
    longint unsigned last_finish[logic [L1ID_W-1:0]];
    bit damaged[logic [L1ID_W-1:0]][int];
    bit ignored[logic [L1ID_W-1:0]];
    sys_fate_t fate_q[16][$];
    longint unsigned dropped[logic [L1ID_W-1:0]];
    bit moved[logic [L1ID_W-1:0]];

    // A held chip hunts for a start word after RUN, so the rest of a
    // fragment that the stop cut in two is garbage there and the link's next
    // fragment may carry IDTE on that chip
    bit [15:0] stop_pending[16];
    bit [15:0] after_stop[logic [L1ID_W-1:0]][int];
    longint unsigned wire_frags = 0;

    // Outputs
    sys_record_t records[logic [L1ID_W-1:0]][$];
    int unsigned chip_records[16];
    int unsigned chip_decisions[16];
    int unsigned decided[16][logic [L1ID_W-1:0]];
    longint unsigned decision_presented[16][logic [L1ID_W-1:0]];
    longint unsigned decision_taken[16][logic [L1ID_W-1:0]];
    sys_record_t chip_record_q[16][$];
    longint unsigned decisions_excused = 0;

    // Starts of each chip's flushes and pin resets
    longint unsigned disrupted_at[16][$];
    bit disrupted_by_flush[16][$];
    longint unsigned latency_max = 0;

    // Fragments per chip and link that were not its own
    longint unsigned foreign[16][16];
    longint unsigned foreign_reset_cycle[16];

    function new(int unsigned links, int unsigned chips, int unsigned count);
      this.links = links;
      this.chips = chips;
      this.link_mask = 16'((32'd1 << links) - 1);
      count_from.push_back(0);
      count_value.push_back(count);
      for (int c = 0; c < 16; c++) begin
        chip_records[c] = 0;
        chip_decisions[c] = 0;
        foreign_reset_cycle[c] = 0;
        for (int k = 0; k < 16; k++) foreign[c][k] = 0;
      end
      for (int k = 0; k < 16; k++) begin
        in_frag[k] = 1'b0;
        stop_pending[k] = '0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Reporting
    // ------------------------------------------------------------------------

    function void fail(string text);
      errors++;
      if (errors <= error_limit) $display("ERROR sys: %s (cycle %0d)", text, now);
      else if (errors == error_limit + 1) $display("sys: further errors not printed");
    endfunction

    function void check(bit ok, string text);
      checks++;
      if (!ok) fail(text);
    endfunction

    // ------------------------------------------------------------------------
    // Split in effect
    // ------------------------------------------------------------------------

    function void set_count(int unsigned count, longint unsigned from);
      count_from.push_back(from);
      count_value.push_back(count);
    endfunction

    function int unsigned count_at(longint unsigned cycle);
      int unsigned value;
      value = count_value[0];
      foreach (count_from[i]) if (count_from[i] <= cycle) value = count_value[i];
      return value;
    endfunction

    function void add_barrier(longint unsigned start, longint unsigned finish,
                              int unsigned old_count, int unsigned new_count, bit [15:0] chip_mask);
      barrier_t b;
      b.start = start;
      b.finish = finish;
      b.count_before = old_count;
      b.count_after = new_count;
      b.chips = chip_mask;
      barriers.push_back(b);
      for (int k = 0; k < 16; k++) stop_pending[k] |= chip_mask;
    endfunction

    // Index of the barrier that an event straddles, or -1
    function int barrier_of(logic [L1ID_W-1:0] l1id);
      foreach (barriers[i]) begin
        if (first_start[l1id] <= barriers[i].finish && last_finish[l1id] + 2000 >= barriers[i].start)
          return i;
      end
      return -1;
    endfunction

    // ------------------------------------------------------------------------
    // Wire monitor
    // ------------------------------------------------------------------------

    function void wire_word(int unsigned k, logic [WORD_W-1:0] data, logic ctrl);
      if (ctrl && data == start_word) begin
        in_frag[k] = 1'b1;
        open_frag[k].link = k;
        open_frag[k].words.delete();
        open_frag[k].start = now;
      end else if (ctrl && data == end_word) begin
        if (in_frag[k]) close_frag(k);
        in_frag[k] = 1'b0;
      end else if (in_frag[k]) begin
        open_frag[k].words.push_back(data);
        if (open_frag[k].words.size() > 64) in_frag[k] = 1'b0;
      end
    endfunction

    function void close_frag(int unsigned k);
      wire_frag_t  frag;
      int unsigned count;
      bit          foreign_elsewhere;
      frag = open_frag[k];
      foreign_elsewhere = 1'b1;
      frag.finish = now;
      if (frag.words.size() <= HDR_POS_L1ID) return;
      frag.l1id = frag.words[HDR_POS_L1ID];
      if (fate_q[k].size() > 0 && fate_q[k][0].wire_l1id == frag.l1id) begin
        sys_fate_t fate;
        fate = fate_q[k].pop_front();
        if (fate.dropped) begin
          dropped[frag.l1id] = frag.finish;
          return;
        end
        moved[frag.l1id] = 1'b1;
        frag.l1id = fate.placed_l1id;
        mark_damaged(frag.l1id, k);
        foreign_elsewhere = !fate.owner_only;
      end
      if (ignored.exists(frag.l1id)) return;
      frags[frag.l1id][k] = frag;
      wire_frags++;
      if (stop_pending[k] != 0 && frag.start > barriers[$].finish) begin
        after_stop[frag.l1id][k] = stop_pending[k];
        stop_pending[k] = '0;
      end
      if (!first_start.exists(frag.l1id) || frag.start < first_start[frag.l1id]) begin
        first_start[frag.l1id] = frag.start;
      end
      if (!last_finish.exists(frag.l1id) || frag.finish > last_finish[frag.l1id]) begin
        last_finish[frag.l1id] = frag.finish;
      end
      count = count_at(frag.start);
      for (int c = 0; c < chips; c++) begin
        if (foreign_elsewhere && frag.start >= foreign_reset_cycle[c] && owner_of(
                frag.l1id, count
            ) != c) begin
          foreign[c][k]++;
        end
      end
    endfunction

    // Fragments counted by FOREIGN are those since the chip's last pin reset
    function void chip_pin_reset(int unsigned c);
      foreign_reset_cycle[c] = now;
      for (int k = 0; k < 16; k++) foreign[c][k] = 0;
    endfunction

    function void mark_damaged(logic [L1ID_W-1:0] l1id, int unsigned k);
      damaged[l1id][k] = 1'b1;
    endfunction

    // A corrupted L1ID on the wires names no event of its own
    function void ignore(logic [L1ID_W-1:0] l1id);
      ignored[l1id] = 1'b1;
    endfunction

    // The next fragment of l1id on link k is dropped by the sequence rules
    // on every chip, so it is neither foreign nor in a record
    function void expect_drop(logic [L1ID_W-1:0] l1id, int unsigned k);
      sys_fate_t fate;
      fate.wire_l1id   = l1id;
      fate.dropped     = 1'b1;
      fate.placed_l1id = l1id;
      fate.owner_only  = 1'b0;
      fate_q[k].push_back(fate);
    endfunction

    // The next fragment of l1id on link k is placed at another L1ID on
    // every chip, so that L1ID's owner takes it and the others count it
    // as foreign
    function void expect_placed(logic [L1ID_W-1:0] l1id, int unsigned k, logic [L1ID_W-1:0] placed);
      sys_fate_t fate;
      fate.wire_l1id   = l1id;
      fate.dropped     = 1'b0;
      fate.placed_l1id = placed;
      fate.owner_only  = 1'b0;
      fate_q[k].push_back(fate);
    endfunction

    // The next fragment of l1id on link k is placed at another L1ID by the
    // owner of that L1ID alone and dropped by every other chip, so no chip
    // counts it as foreign
    function void expect_placed_by_owner(logic [L1ID_W-1:0] l1id, int unsigned k,
                                         logic [L1ID_W-1:0] placed);
      sys_fate_t fate;
      fate.wire_l1id   = l1id;
      fate.dropped     = 1'b0;
      fate.placed_l1id = placed;
      fate.owner_only  = 1'b1;
      fate_q[k].push_back(fate);
    endfunction

    // Fates still waiting for their fragment at the end of a test
    function int unsigned fates_pending();
      int unsigned pending;
      pending = 0;
      for (int k = 0; k < 16; k++) pending += fate_q[k].size();
      return pending;
    endfunction

    function bit any_damaged(logic [L1ID_W-1:0] l1id);
      return damaged.exists(l1id) && damaged[l1id].size() > 0;
    endfunction

    function bit is_damaged(logic [L1ID_W-1:0] l1id, int unsigned k);
      return damaged.exists(l1id) && damaged[l1id].exists(k) && damaged[l1id][k];
    endfunction

    // ------------------------------------------------------------------------
    // Records
    // ------------------------------------------------------------------------

    function void record_seen(int unsigned chip, axis_packet_t packet,
                              longint unsigned first_valid);
      rec_hdr0_t header;
      sys_record_t entry;
      int unsigned count;
      int unsigned owner;
      int barrier;
      header = rec_hdr0_t'(packet[0].tdata);
      if (header.kind == KIND_NOTICE) return;
      check(header.kind == KIND_RECORD, $sformatf(
            "chip %0d: header kind %0d, L1ID 0x%08h", chip, header.kind, header.l1id));
      entry.chip = chip;
      entry.l1id = header.l1id;
      entry.header = header;
      entry.summary = packet.size() > 2 ? packet[2].tdata : '0;
      entry.first_valid = first_valid;
      entry.cycle = now;
      chip_records[chip]++;
      chip_record_q[chip].push_back(entry);

      if (!first_start.exists(header.l1id)) begin
        if (dropped.exists(header.l1id) || moved.exists(header.l1id)) begin
          fail($sformatf(
               "chip %0d: record for L1ID 0x%08h, whose fragments are dropped or placed elsewhere",
               chip,
               header.l1id
               ));
        end else begin
          fail($sformatf("chip %0d: record for L1ID 0x%08h that no link carried", chip, header.l1id
               ));
        end
        records[header.l1id].push_back(entry);
        return;
      end

      // One record per L1ID in the whole system
      check(!records.exists(header.l1id) || records[header.l1id].size() == 0, $sformatf(
            "L1ID 0x%08h: second record, from chip %0d after chip %0d",
            header.l1id,
            chip,
            records.exists(
                header.l1id
            ) && records[header.l1id].size() > 0 ? records[header.l1id][0].chip : 0
            ));
      records[header.l1id].push_back(entry);

      // From its owner
      barrier = barrier_of(header.l1id);
      count   = count_at(first_start[header.l1id]);
      owner   = owner_of(header.l1id, count);
      if (barrier >= 0 && barriers[barrier].chips[chip]) begin
        check(chip == owner_of(header.l1id, barriers[barrier].count_before) || chip == owner_of(
              header.l1id, barriers[barrier].count_after), $sformatf(
              "L1ID 0x%08h: record from chip %0d, owner %0d or %0d across the change",
              header.l1id,
              chip,
              owner_of(
                  header.l1id, barriers[barrier].count_before
              ),
              owner_of(
                  header.l1id, barriers[barrier].count_after
              )
              ));
      end else begin
        check(chip == owner, $sformatf(
              "L1ID 0x%08h: record from chip %0d, its owner at N = %0d is chip %0d",
              header.l1id,
              chip,
              count,
              owner
              ));
      end
      check_content(chip, packet, header, barrier >= 0);
    endfunction

    // Record beats against the fragments on the wires
    function void check_content(int unsigned chip, axis_packet_t packet, rec_hdr0_t header,
                                bit near_barrier);
      logic [L1ID_W-1:0] l1id;
      int unsigned beat;
      int unsigned length;
      logic [15:0] sent;
      bit judge_all;
      l1id = header.l1id;
      sent = '0;
      for (int k = 0; k < links; k++) if (frags[l1id].exists(k)) sent[k] = 1'b1;
      judge_all = strict && !near_barrier && !any_damaged(l1id);

      if (judge_all) begin
        check(header.present == (sent & link_mask) && header.missing == 0 && !header.tout,
              $sformatf(
              "L1ID 0x%08h chip %0d: present 0x%04h missing 0x%04h TOUT %0b, sent 0x%04h",
              l1id,
              chip,
              header.present,
              header.missing,
              header.tout,
              sent
              ));
      end
      check((header.present & header.missing) == 0 && (header.present & ~link_mask) == 0, $sformatf(
            "L1ID 0x%08h chip %0d: present 0x%04h missing 0x%04h",
            l1id,
            chip,
            header.present,
            header.missing
            ));

      length = REC_HDR_BEATS;
      for (int k = 0; k < links; k++) begin
        logic [7:0] stored;
        logic [7:0] summary;
        stored  = packet.size() > 1 ? packet[1].tdata[8*k+:8] : '0;
        summary = packet.size() > 2 ? packet[2].tdata[8*k+:8] : '0;
        if (!header.present[k]) begin
          check(stored == 0 && summary == 0, $sformatf(
                "L1ID 0x%08h chip %0d: absent link %0d has count %0d summary 0x%02h",
                l1id,
                chip,
                k,
                stored,
                summary
                ));
          continue;
        end
        length += (int'(stored) + WORDS_PER_BEAT - 1) / WORDS_PER_BEAT;
        if (!sent[k] || is_damaged(l1id, k)) continue;
        if (judge_all) begin
          bit stopped;
          stopped = after_stop.exists(l1id) && after_stop[l1id].exists(k) &&
              after_stop[l1id][k][chip];
          check(summary == 0 || (stopped && summary == 8'(1 << SYS_ES_IDTE)), $sformatf(
                "L1ID 0x%08h chip %0d link %0d: error summary 0x%02h on a clean fragment",
                l1id,
                chip,
                k,
                summary
                ));
          check(
              header.bcid == BCID_W'(frags[l1id][k].words[HDR_POS_BCID]) &&
                header.ttype == TTYPE_W'(frags[l1id][k].words[HDR_POS_BCID+1]),
              $sformatf(
              "L1ID 0x%08h chip %0d: BCID 0x%03h trigger type 0x%02h against link %0d",
              l1id,
              chip,
              header.bcid,
              header.ttype,
              k
              ));
        end
        if (summary[SYS_ES_DOFL] || summary[SYS_ES_IDTE] || summary[SYS_ES_EVMM]) continue;
        check(int'(stored) == frags[l1id][k].words.size(), $sformatf(
              "L1ID 0x%08h chip %0d link %0d: %0d words in the record, %0d sent",
              l1id,
              chip,
              k,
              stored,
              frags[l1id][k].words.size()
              ));
      end
      check(packet.size() == length && int'(header.beats) == length, $sformatf(
            "L1ID 0x%08h chip %0d: %0d beats, length field %0d, counts give %0d",
            l1id,
            chip,
            packet.size(),
            header.beats,
            length
            ));
      if (packet.size() != length) return;

      // Payload bit for bit
      beat = REC_HDR_BEATS;
      for (int k = 0; k < links; k++) begin
        int unsigned stored;
        bit compare;
        if (!header.present[k]) continue;
        stored = packet[1].tdata[8*k+:8];
        compare = sent[k] && !is_damaged(l1id, k) && packet[2].tdata[8*k+:8] == 0 &&
            stored == frags[l1id][k].words.size();
        for (int w = 0; w < stored; w += WORDS_PER_BEAT) begin
          logic [KEEP_W-1:0] keep;
          keep = '0;
          for (int i = 0; i < WORDS_PER_BEAT; i++) begin
            if (w + i < stored) keep[4*i+:4] = 4'hF;
          end
          checks++;
          if (packet[beat].tkeep != keep) begin
            fail($sformatf(
                 "L1ID 0x%08h chip %0d link %0d beat %0d: TKEEP 0x%04h, expected 0x%04h",
                 l1id,
                 chip,
                 k,
                 beat,
                 packet[beat].tkeep,
                 keep
                 ));
          end
          if (compare) begin
            for (int i = 0; i < WORDS_PER_BEAT && w + i < stored; i++) begin
              checks++;
              if (packet[beat].tdata[WORD_W*i+:WORD_W] != frags[l1id][k].words[w+i]) begin
                fail($sformatf(
                     "L1ID 0x%08h chip %0d link %0d word %0d: 0x%08h, sent 0x%08h",
                     l1id,
                     chip,
                     k,
                     w + i,
                     packet[beat].tdata[WORD_W*i+:WORD_W],
                     frags[l1id][k].words[w+i]
                     ));
              end
            end
          end
          beat++;
        end
      end
      check(packet[packet.size()-1].tlast, $sformatf("L1ID 0x%08h: no TLAST", l1id));
    endfunction

    // ------------------------------------------------------------------------
    // Decisions
    // ------------------------------------------------------------------------

    // Judged at the end, because a node can answer before the record's TLAST
    function void decision_seen(int unsigned chip, logic [DEC_DATA_W-1:0] data,
                                longint unsigned presented);
      dec_word_t word;
      word = dec_word_t'(data);
      chip_decisions[chip]++;
      if (decided[chip].exists(word.l1id)) decided[chip][word.l1id]++;
      else decided[chip][word.l1id] = 1;
      decision_presented[chip][word.l1id] = presented;
      decision_taken[chip][word.l1id] = now;
      check(decided[chip][word.l1id] == 1, $sformatf(
            "chip %0d: second decision for L1ID 0x%08h", chip, word.l1id));
    endfunction

    // A FLUSH write or the fall of a chip's reset pin
    function void chip_disrupted(int unsigned chip, bit flush);
      disrupted_at[chip].push_back(now);
      disrupted_by_flush[chip].push_back(flush);
    endfunction

    // Every record gets exactly one decision, except that a flush discards
    // decisions not yet presented and a pin reset those not yet taken. A
    // record whose decision had not left when its chip's next flush or reset
    // began is excused, and a decision that left later is an error.
    function void check_decisions();
      for (int c = 0; c < chips; c++) begin
        foreach (decided[c, l1id]) begin
          check(records.exists(l1id) && records[l1id].size() > 0 && records[l1id][$].chip == c,
                $sformatf("chip %0d: decision for L1ID 0x%08h that it sent no record for", c, l1id
                ));
        end
        foreach (chip_record_q[c][i]) begin
          sys_record_t entry;
          int cut;
          longint unsigned left;
          entry = chip_record_q[c][i];
          cut   = -1;
          foreach (disrupted_at[c][j]) begin
            if (disrupted_at[c][j] >= entry.first_valid) begin
              cut = j;
              break;
            end
          end
          if (!decided[c].exists(entry.l1id)) begin
            if (cut >= 0) decisions_excused++;
            check(cut >= 0, $sformatf(
                  "chip %0d: no decision for the record of L1ID 0x%08h", c, entry.l1id));
            continue;
          end
          if (cut < 0) continue;
          left = disrupted_by_flush[c][cut] ? decision_presented[c][entry.l1id] :
              decision_taken[c][entry.l1id];
          check(left <= disrupted_at[c][cut], $sformatf(
                "chip %0d: decision for L1ID 0x%08h left at %0d, after the %s at %0d",
                c,
                entry.l1id,
                left,
                disrupted_by_flush[c][cut] ? "flush" : "reset",
                disrupted_at[c][cut]
                ));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of test
    // ------------------------------------------------------------------------

    function int unsigned records_of(logic [L1ID_W-1:0] l1id);
      return records.exists(l1id) ? records[l1id].size() : 0;
    endfunction

    // Every L1ID on the wires leaves exactly one record, except near a barrier
    function void check_one_record_each(output int unsigned missing, output int unsigned excused);
      missing = 0;
      excused = 0;
      foreach (first_start[l1id]) begin
        int barrier;
        int unsigned count;
        count   = records_of(l1id);
        barrier = barrier_of(l1id);
        if (barrier >= 0 && barriers[barrier].chips[owner_of(
                l1id, barriers[barrier].count_after
            )] | barriers[barrier].chips[owner_of(
                l1id, barriers[barrier].count_before
            )]) begin
          excused++;
          check(count <= 1, $sformatf("L1ID 0x%08h: %0d records across a barrier", l1id, count));
          continue;
        end
        if (count == 0) missing++;
        check(count == 1, $sformatf(
              "L1ID 0x%08h: %0d records, owner chip %0d at N = %0d",
              l1id,
              count,
              owner_of(
                  l1id, count_at(first_start[l1id])
              ),
              count_at(
                  first_start[l1id]
              )
              ));
      end
    endfunction

    function bit all_recorded();
      foreach (first_start[l1id]) begin
        if (records_of(l1id) == 0 && barrier_of(l1id) < 0) return 1'b0;
      end
      return 1'b1;
    endfunction

  endclass

endpackage

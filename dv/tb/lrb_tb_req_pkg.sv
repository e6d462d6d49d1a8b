// ============================================================================
// lrb_tb_req_pkg.sv
// Reference model of the RoIB-R request stream
// ============================================================================

package lrb_tb_req_pkg;

  import lrb_pkg::*;
  import lrb_frag_pkg::*;
  import lrb_tb_pkg::*;

  // ==========================================================================
  // Register window
  // ==========================================================================

  localparam logic [15:0] REG_REQ_CTRL = 16'h3000;
  localparam logic [15:0] REG_REQ_STATUS = 16'h3004;
  localparam logic [15:0] REG_ROB_SPACE = 16'h3008;
  localparam logic [15:0] REG_ROI_LIMIT = 16'h300C;
  localparam logic [15:0] REG_TABLE_ADDR = 16'h3010;
  localparam logic [15:0] REG_TABLE_DATA = 16'h3014;
  localparam logic [15:0] REG_LINK_SEL = 16'h3100;
  localparam logic [15:0] WINDOW_FIRST = 16'h3000;
  localparam logic [15:0] WINDOW_LAST = 16'h3FFF;

  localparam int unsigned REQ_STATUS_SPAN_ERR = 0;
  localparam int unsigned REQ_STATUS_CLEARING = 1;
  localparam int unsigned TABLE_SEL_BIT = 16;

  localparam logic [31:0] RESET_ROB_SPACE = 32'd2048;
  localparam logic [31:0] RESET_ROI_LIMIT = 32'd2047;
  localparam logic [31:0] RESET_LINK_SEL = 32'h0399_0000;

  localparam logic [31:0] MAP_DATA_MASK = 32'h007F_07FF;
  localparam logic [31:0] SERVER_DATA_MASK = 32'h0000_00FF;

  // ==========================================================================
  // Table sizes
  // ==========================================================================

  localparam int unsigned MAP_ENTRIES = 4096;
  localparam int unsigned ROB_LIMIT = 2048;
  localparam int unsigned PIECE = 64;
  localparam int unsigned CLEAR_CYCLES = 4096;

  // Map values that a word may have used before ambiguity gives up
  localparam int unsigned MAX_CHOICES = 64;

  // ==========================================================================
  // RoI words
  // ==========================================================================

  // Calorimeter RoI word layouts of the Specification of the LVL1/LVL2
  // trigger interface, section 6.2 and figure 9. The RoI type is in bits
  // 31:28 and the position fields sit directly below it.
  localparam logic [3:0] ROI_CP = 4'b0000;
  localparam logic [3:0] ROI_JET = 4'b0001;
  localparam logic [3:0] ROI_JET_ET = 4'b0010;
  localparam logic [3:0] ROI_ENERGY = 4'b0011;

  // e/gamma and tau/hadron: crate, CPM (1 to 14), CP FPGA, local coordinate
  function automatic logic [31:0] cp_roi_word(int unsigned max_crate = 3);
    logic [ 1:0] crate;
    logic [ 3:0] module_number;
    logic [ 2:0] fpga;
    logic [ 2:0] local_coord;
    logic [15:0] thresholds;
    crate         = 2'($urandom_range(max_crate));
    module_number = 4'($urandom_range(14, 1));
    fpga          = 3'($urandom);
    local_coord   = 3'($urandom);
    thresholds    = 16'($urandom_range(16'hFFFF, 1));
    return {ROI_CP, crate, module_number, fpga, local_coord, thresholds};
  endfunction

  // Jet: crate, JEM, local coordinate, six reserved bits, thresholds
  function automatic logic [31:0] jet_roi_word();
    logic       crate;
    logic [3:0] jem;
    logic [4:0] local_coord;
    logic [3:0] forward;
    logic [7:0] main;
    crate       = 1'($urandom);
    jem         = 4'($urandom);
    local_coord = 5'($urandom);
    forward     = 4'($urandom);
    main        = 8'($urandom_range(255, 1));
    return {ROI_JET, crate, jem, local_coord, 6'd0, forward, main};
  endfunction

  // Energy-sum block word 0 to 2, told apart by the sub-type
  function automatic logic [31:0] energy_roi_word(int unsigned sub_type);
    case (sub_type)
      0:       return {ROI_ENERGY, 2'b00, 10'd0, 16'($urandom)};
      1:       return {ROI_ENERGY, 2'b01, 6'd0, 4'($urandom), 16'($urandom)};
      default: return {ROI_ENERGY, 2'b10, 2'd0, 8'($urandom), 16'($urandom)};
    endcase
  endfunction

  function automatic logic [31:0] jet_et_roi_word();
    return {ROI_JET_ET, 24'd0, 4'($urandom)};
  endfunction

  // Data words of one fragment: CP links carry CP RoIs only, the others
  // jets with, now and then, the energy block and the jet-ET word
  function automatic word_q_t roi_words(bit cp_link, int unsigned count,
                                        int unsigned max_crate = 3);
    word_q_t words;
    int unsigned jets;
    if (cp_link) begin
      repeat (count) words.push_back(cp_roi_word(max_crate));
      return words;
    end
    jets = count;
    if (count >= 4 && $urandom_range(3) == 0) jets = count - 4;
    repeat (jets) words.push_back(jet_roi_word());
    if (jets < count) begin
      for (int unsigned s = 0; s < 3; s++) words.push_back(energy_roi_word(s));
      words.push_back(jet_et_roi_word());
    end
    return words;
  endfunction

  // Selector register value
  function automatic logic [31:0] link_sel_value(int unsigned base, int unsigned pos_lsb,
                                                 int unsigned pos_w, int unsigned type_lsb,
                                                 int unsigned type_w);
    return (32'(type_w & 4'hF) << 26) | (32'(type_lsb & 5'h1F) << 21) | (32'(pos_w & 4'hF) << 17) |
        (32'(pos_lsb & 5'h1F) << 12) | 32'(base & 12'hFFF);
  endfunction

  // Jet links: bit 28 parts jets and energy words from the jet-ET word, and
  // the base puts them in the upper half of the map. CP words of crates 0
  // and 1 stay in the lower half.
  localparam logic [31:0] JET_LINK_SEL = (32'd1 << 26) | (32'd28 << 21) | (32'd10 << 17) |
      (32'd18 << 12) | 32'h800;
  localparam int unsigned JET_MAP_FIRST = 12'h800;

  // ==========================================================================
  // Map index, ranges and pieces
  // ==========================================================================

  function automatic int unsigned map_index(logic [31:0] sel, logic [31:0] word);
    int unsigned pos_lsb;
    int unsigned pos_w;
    int unsigned type_lsb;
    int unsigned type_w;
    longint unsigned position;
    longint unsigned kind;
    pos_lsb  = sel[16:12];
    pos_w    = sel[20:17] > 12 ? 12 : sel[20:17];
    type_lsb = sel[25:21];
    type_w   = sel[29:26] > 12 ? 12 : sel[29:26];
    position = (longint'(word) >> pos_lsb) % (64'd1 << pos_w);
    kind     = (longint'(word) >> type_lsb) % (64'd1 << type_w);
    return int'(((kind * (64'd1 << pos_w) + position) % MAP_ENTRIES) ^ longint'(sel[11:0]));
  endfunction

  function automatic int unsigned rob_space(logic [31:0] value);
    return (value[11:0] == 0 || value[11:0] > ROB_LIMIT) ? ROB_LIMIT : value[11:0];
  endfunction

  typedef bit rob_set_t[ROB_LIMIT];

  // ROBs of one map entry, added to a set
  function automatic void add_range(ref rob_set_t robs, input logic [31:0] entry,
                                    input int unsigned space);
    int unsigned first;
    int unsigned count;
    first = entry[10:0];
    count = entry[22:16] > PIECE ? PIECE : entry[22:16];
    if (count == 0 || first >= space) return;
    if (count >= space) begin
      for (int unsigned r = 0; r < space; r++) robs[r] = 1'b1;
      return;
    end
    for (int unsigned i = 0; i < count; i++) robs[(first+i)%space] = 1'b1;
  endfunction

  // Request beat, with the first ROB of its piece for SPAN_ERR
  typedef struct {
    logic [BEAT_W-1:0]   data;
    logic [SERVER_W-1:0] dest;
    int unsigned         first;
    bit                  span_start;
  } tb_req_t;

  typedef tb_req_t tb_req_list_t[$];

  function automatic tb_req_t request_beat(logic [L1ID_W-1:0] l1id, int unsigned node,
                                           int unsigned server, int unsigned handle, bit lrs,
                                           logic [63:0] robs);
    tb_req_t beat;
    beat.data         = '0;
    beat.data[31:0]   = l1id;
    beat.data[39:32]  = 8'(node);
    beat.data[47:40]  = 8'(server);
    beat.data[61:48]  = 14'(handle);
    beat.data[62]     = lrs;
    beat.data[127:64] = robs;
    beat.dest         = SERVER_W'(server);
    beat.first        = 0;
    beat.span_start   = 1'b1;
    return beat;
  endfunction

  function automatic string beat_text(tb_req_t beat);
    return $sformatf(
        "L1ID %08h node %0d server %0d handle %0d LRS %0b bit63 %0b ROBs %016h TDEST %0d",
        beat.data[31:0],
        beat.data[39:32],
        beat.data[47:40],
        beat.data[61:48],
        beat.data[62],
        beat.data[63],
        beat.data[127:64],
        beat.dest
    );
  endfunction

  // One request per piece that holds a requested ROB, in ascending order
  function automatic tb_req_list_t split_requests(rob_set_t robs, int unsigned servers[ROB_LIMIT],
                                                  logic [L1ID_W-1:0] l1id, int unsigned node,
                                                  int unsigned handle, bit lrs);
    tb_req_list_t list;
    int unsigned piece_first;
    logic [63:0] bitmap;
    piece_first = 0;
    bitmap = '0;
    for (int unsigned r = 0; r <= ROB_LIMIT; r++) begin
      bit new_piece;
      new_piece = (r == ROB_LIMIT) || (r > 0 && servers[r] != servers[r-1]) ||
          (r - piece_first == PIECE);
      if (r > 0 && new_piece) begin
        if (bitmap != 0) begin
          tb_req_t beat;
          beat = request_beat(l1id, node, servers[piece_first], handle, lrs, bitmap);
          beat.first = piece_first;
          beat.span_start = piece_first == 0 || servers[piece_first] != servers[piece_first-1];
          list.push_back(beat);
        end
        piece_first = r;
        bitmap = '0;
      end
      if (r < ROB_LIMIT && robs[r]) bitmap[r-piece_first] = 1'b1;
    end
    return list;
  endfunction

  // ==========================================================================
  // Expected event
  // ==========================================================================

  typedef struct {
    logic [WORD_W-1:0] word;
    int unsigned       link;
    longint unsigned   cycle;
  } roi_word_t;

  class req_event;
    logic [L1ID_W-1:0] l1id;
    int unsigned node;
    int unsigned handle;
    longint unsigned t_first;
    longint unsigned t_last;
    roi_word_t words[$];
    int unsigned indexes[$];
    bit lrs;
    bit enabled;
    bit maybe_disabled;
    bit loose;
    bit cut_ok;
    int server_versions[$];
    tb_req_list_t cands[$];
    int cand_versions[$];
    tb_req_t seen[$];
  endclass

  // ==========================================================================
  // Model
  // ==========================================================================

  class lrb_req_model extends lrb_record_hook;

    lrb_model model;
    cfg_t cfg;
    int unsigned links;

    // Registers of the window
    logic [31:0] req_ctrl;
    logic [31:0] rob_space_reg;
    logic [31:0] roi_limit_reg;
    logic [31:0] table_addr;
    logic [31:0] table_data;
    logic [31:0] link_sel[MAX_LINKS];
    bit span_err;
    bit span_err_may;
    longint unsigned released_at;
    longint unsigned enable_changed_at;
    bit enable_last;

    // Tables. Every map write is kept with its cycle, so a word that
    // may have been looked up on either side of it gets both values.
    logic [31:0] map_now[MAP_ENTRIES];
    longint unsigned map_write_cycle[int unsigned][$];
    logic [31:0] map_write_value[int unsigned][$];
    int unsigned server_snap[$][ROB_LIMIT];
    int version;

    // Events take server table versions in record order, so no event may use
    // a version older than one that an earlier event was seen to use
    int version_floor;
    longint unsigned floor_raises = 0;

    // Latency of first requests, checked while the limit is not zero
    longint unsigned latency_limit = 0;
    longint unsigned latency_max = 0;

    // Events waiting for their requests, and the counts
    req_event pending[$];
    bit flushing;
    longint unsigned events_checked = 0;
    longint unsigned events_with_requests = 0;
    longint unsigned requests_seen = 0;
    longint unsigned requests_expected = 0;
    longint unsigned lrs_events = 0;
    longint unsigned ambiguous_events = 0;
    longint unsigned loose_events = 0;

    function new(lrb_model model, cfg_t cfg);
      this.model = model;
      this.cfg   = cfg;
      this.links = cfg.links;
      pin_reset_tables();
    endfunction

    function void pin_reset_tables();
      req_ctrl = '0;
      rob_space_reg = RESET_ROB_SPACE;
      roi_limit_reg = RESET_ROI_LIMIT;
      table_addr = '0;
      table_data = '0;
      foreach (link_sel[k]) link_sel[k] = RESET_LINK_SEL;
      span_err = 1'b0;
      span_err_may = 1'b0;
      released_at = 0;
      enable_changed_at = 0;
      enable_last = 1'b0;
      foreach (map_now[i]) map_now[i] = '0;
      map_write_cycle.delete();
      map_write_value.delete();
      server_snap.delete();
      server_snap.push_back('{default: 0});
      version = 0;
      version_floor = 0;
      pending.delete();
      flushing = 1'b0;
    endfunction

    function bit enabled();
      return req_ctrl[0];
    endfunction

    // ------------------------------------------------------------------------
    // Hooks from the record model
    // ------------------------------------------------------------------------

    virtual function void datapath_reset(bit flush, longint unsigned now);
      if (!flush) begin
        if (pending.size() > 0)
          model.note($sformatf("reset drops %0d request events", pending.size()));
        pin_reset_tables();
        return;
      end

      // A flush loses the requests not yet sent. SPAN_ERR may have been set
      // by a request formed and then discarded.
      foreach (pending[i]) pending[i].cut_ok = 1'b1;
      if (pending.size() > 0) span_err_may = 1'b1;
      flushing = 1'b0;
    endfunction

    // Pin reset released: the clear pass starts
    function void pin_released(longint unsigned now);
      released_at = now;
    endfunction

    function void flush_started(longint unsigned now);
      flushing = 1'b1;
      foreach (pending[i]) pending[i].cut_ok = 1'b1;
    endfunction

    virtual function void loose_record(beat_q_t beats, longint unsigned now);
      req_event  ev;
      rec_hdr0_t hdr;
      hdr = rec_hdr0_t'(beats[0].data);
      if (hdr.kind != KIND_RECORD) return;
      ev         = new();
      ev.l1id    = hdr.l1id;
      ev.node    = beats[0].dest;
      ev.handle  = hdr.handle;
      ev.t_first = beats[0].cycle;
      ev.t_last  = now;
      ev.loose   = 1'b1;
      ev.cut_ok  = flushing;
      loose_events++;
      pending.push_back(ev);
    endfunction

    virtual function void record_out(tb_event tb_ev, logic [MAX_LINKS-1:0] present, beat_q_t beats,
                                     longint unsigned now);
      req_event ev;
      rec_hdr0_t hdr;
      int unsigned limit;
      int unsigned count;
      hdr = rec_hdr0_t'(beats[0].data);
      ev = new();
      ev.l1id = hdr.l1id;
      ev.node = beats[0].dest;
      ev.handle = hdr.handle;
      ev.t_first = beats[0].cycle;
      ev.t_last = now;
      ev.cut_ok = flushing;
      ev.enabled = enabled();
      ev.maybe_disabled = ev.t_first < enable_changed_at;
      ev.server_versions.push_back(version);

      // RoI words in record order, each with the cycle of its beat
      limit = roi_limit_reg[10:0];
      count = 0;
      for (int k = 0; k < links; k++) begin
        tb_frag f;
        int n;
        int s;
        int d;
        int lo;
        if (!present[k]) continue;
        f = tb_ev.frag[k];
        if (f.loose) ev.loose = 1'b1;
        n  = f.words.size();
        s  = f.status_count;
        d  = n - 11 - s;
        lo = f.data_first ? 8 : 8 + s;
        for (int i = 0; i < d; i++) begin
          roi_word_t roi;
          count++;
          if (count > limit) continue;
          roi.word  = f.words[lo+i];
          roi.link  = k;
          roi.cycle = beat_cycle(beats, present, tb_ev, k, lo + i);
          ev.words.push_back(roi);
          ev.indexes.push_back(map_index(link_sel[k], roi.word));
        end
      end
      ev.lrs = count > limit;
      if (ev.lrs) lrs_events++;
      if (ev.loose) loose_events++;
      predict(ev);
      events_checked++;
      pending.push_back(ev);
      retire_empty();
    endfunction

    // Cycle in which the record beat holding a fragment word was accepted
    function longint unsigned beat_cycle(beat_q_t beats, logic [MAX_LINKS-1:0] present,
                                         tb_event tb_ev, int link, int position);
      int unsigned index;
      index = REC_HDR_BEATS;
      for (int k = 0; k < link; k++) begin
        if (present[k]) index += ceil4(tb_ev.frag[k].words.size());
      end
      index += position / 4;
      return index < beats.size() ? beats[index].cycle : beats[beats.size()-1].cycle;
    endfunction

    // ------------------------------------------------------------------------
    // Prediction
    // ------------------------------------------------------------------------

    // Map values a word may have used: the value when its beat was accepted
    // and every later write to its entry
    function void word_choices(int unsigned index, longint unsigned cycle,
                               output logic [31:0] values[$]);
      logic [31:0] earlier;
      values.delete();
      earlier = '0;
      if (!map_write_cycle.exists(index)) begin
        values.push_back(map_now[index]);
        return;
      end
      for (int i = 0; i < map_write_cycle[index].size(); i++) begin
        if (map_write_cycle[index][i] <= cycle) earlier = map_write_value[index][i];
      end
      values.push_back(earlier);
      for (int i = 0; i < map_write_cycle[index].size(); i++) begin
        bit known;
        known = 1'b0;
        foreach (values[j]) if (values[j] == map_write_value[index][i]) known = 1'b1;
        if (map_write_cycle[index][i] > cycle && !known)
          values.push_back(map_write_value[index][i]);
      end
    endfunction

    function bit same_list(tb_req_list_t a, tb_req_list_t b);
      if (a.size() != b.size()) return 1'b0;
      foreach (a[i]) if (a[i].data !== b[i].data || a[i].dest !== b[i].dest) return 1'b0;
      return 1'b1;
    endfunction

    // A list given by several versions keeps the oldest, and -1 stands for
    // the list of a disabled builder, which says nothing of the version
    function void add_cand(req_event ev, tb_req_list_t list, int from_version);
      foreach (ev.cands[i]) begin
        if (same_list(ev.cands[i], list)) begin
          if (from_version < ev.cand_versions[i]) ev.cand_versions[i] = from_version;
          return;
        end
      end
      ev.cands.push_back(list);
      ev.cand_versions.push_back(from_version);
    endfunction

    function void predict(req_event ev);
      rob_set_t base_robs;
      int unsigned space;
      int unsigned ambiguous[$];
      logic [31:0] choices[$][$];
      int unsigned combos;
      ev.cands.delete();
      ev.cand_versions.delete();
      if (ev.loose) return;
      if (!ev.enabled || ev.maybe_disabled) begin
        tb_req_list_t none;
        add_cand(ev, none, -1);
        if (!ev.enabled && !ev.maybe_disabled) return;
      end
      space = rob_space(rob_space_reg);
      base_robs = '{default: 1'b0};
      combos = 1;
      foreach (ev.words[i]) begin
        logic [31:0] values[$];
        word_choices(ev.indexes[i], ev.words[i].cycle, values);
        if (values.size() == 1) begin
          add_range(base_robs, values[0], space);
        end else begin
          ambiguous.push_back(i);
          choices.push_back(values);
          combos *= values.size();
        end
      end
      if (ambiguous.size() > 0) ambiguous_events++;
      if (combos > MAX_CHOICES) begin
        model.note($sformatf(
                   "L1ID 0x%08h has %0d table choices, requests not checked", ev.l1id, combos));
        ev.loose = 1'b1;
        return;
      end
      foreach (ev.server_versions[v]) begin
        for (int unsigned c = 0; c < combos; c++) begin
          rob_set_t robs;
          int unsigned rest;
          robs = base_robs;
          rest = c;
          foreach (ambiguous[a]) begin
            add_range(robs, choices[a][rest%choices[a].size()], space);
            rest /= choices[a].size();
          end
          add_cand(ev, split_requests(
                   robs, server_snap[ev.server_versions[v]], ev.l1id, ev.node, ev.handle, ev.lrs),
                   ev.server_versions[v]);
        end
      end
    endfunction

    // Events whose only outcome is no request leave at once
    function void retire_empty();
      while (pending.size() > 0 && pending[0].seen.size() == 0 && !pending[0].loose &&
             pending[0].cands.size() == 1 && pending[0].cands[0].size() == 0) begin
        void'(pending.pop_front());
      end
    endfunction

    // ------------------------------------------------------------------------
    // Requests seen on the port
    // ------------------------------------------------------------------------

    function bit prefix_of(tb_req_t seen[$], tb_req_list_t cand);
      if (seen.size() > cand.size()) return 1'b0;
      foreach (seen[i])
      if (seen[i].data !== cand[i].data || seen[i].dest !== cand[i].dest) return 0;
      return 1'b1;
    endfunction

    function bit matches_event(req_event ev, tb_req_t beat);
      return beat.data[31:0] == ev.l1id && beat.data[39:32] == 8'(ev.node) &&
          beat.data[61:48] == 14'(ev.handle);
    endfunction

    // The head event may end here: its requests so far are a whole
    // candidate, or a prefix of one after a flush
    function bit head_complete(req_event ev);
      if (ev.loose) return 1'b1;
      foreach (ev.cands[i]) begin
        if (ev.cut_ok ? prefix_of(
                ev.seen, ev.cands[i]
            ) : (prefix_of(
                ev.seen, ev.cands[i]
            ) && ev.seen.size() == ev.cands[i].size())) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void retire_head();
      req_event ev;
      ev = pending.pop_front();
      if (ev.seen.size() > 0) events_with_requests++;
      note_span_errors(ev);
      raise_floor(ev);
    endfunction

    // The oldest version that explains a retired event becomes the floor of
    // the events behind it
    function void raise_floor(req_event ev);
      int used;
      if (ev.loose || ev.cut_ok) return;
      used = -1;
      foreach (ev.cands[i]) begin
        if (ev.cand_versions[i] < 0 || !same_list(ev.seen, ev.cands[i])) continue;
        if (used < 0 || ev.cand_versions[i] < used) used = ev.cand_versions[i];
      end
      if (used <= version_floor) return;
      version_floor = used;
      floor_raises++;
      foreach (pending[p]) begin
        int kept[$];
        if (pending[p].loose) continue;
        foreach (pending[p].server_versions[v]) begin
          if (pending[p].server_versions[v] >= version_floor)
            kept.push_back(pending[p].server_versions[v]);
        end
        if (kept.size() == pending[p].server_versions.size()) continue;
        model.check(kept.size() > 0, $sformatf(
                    "L1ID 0x%08h has no server table version at or after %0d",
                    pending[p].l1id,
                    version_floor
                    ));
        pending[p].server_versions = kept;
        predict(pending[p]);
      end
    endfunction

    // SPAN_ERR follows from the pieces actually sent, taken from the
    // candidate that they match
    function void note_span_errors(req_event ev);
      bit servers_seen[int unsigned];
      int match;
      match = -1;
      foreach (ev.cands[i]) if (match < 0 && prefix_of(ev.seen, ev.cands[i])) match = i;
      foreach (ev.seen[i]) begin
        int unsigned server;
        server = ev.seen[i].data[47:40];
        if (servers_seen.exists(server)) span_err = 1'b1;
        if (match >= 0 && !ev.cands[match][i].span_start) span_err = 1'b1;
        if (match < 0) span_err_may = 1'b1;
        servers_seen[server] = 1'b1;
      end
    endfunction

    function void request_in(tb_req_t beat, longint unsigned presented, longint unsigned now);
      requests_seen++;
      model.check(beat.data[63] == 1'b0 && beat.data[47:40] == beat.dest, $sformatf(
                  "request %s: bit 63 set or server field unlike TDEST", beat_text(beat)));
      forever begin
        req_event ev;
        bit continues;
        if (pending.size() == 0) begin
          model.fail($sformatf(
                     "request %s at %0d, no record is owed a request", beat_text(beat), now));
          return;
        end
        ev = pending[0];
        if (ev.loose) begin
          if (matches_event(ev, beat)) begin
            ev.seen.push_back(beat);
            return;
          end
          retire_head();
          continue;
        end
        continues = 1'b0;
        ev.seen.push_back(beat);
        foreach (ev.cands[i]) if (prefix_of(ev.seen, ev.cands[i])) continues = 1'b1;
        void'(ev.seen.pop_back());
        if (continues) begin
          check_timing(ev, beat, presented);
          ev.seen.push_back(beat);
          requests_expected++;
          if (!longer_possible(ev)) retire_head();
          retire_empty();
          return;
        end
        if (head_complete(ev)) begin
          retire_head();
          continue;
        end
        report_mismatch(ev, beat, now);
        retire_head();
        return;
      end
    endfunction

    // First request no earlier than the cycle after the record, and within
    // the latency limit while a test sets one
    function void check_timing(req_event ev, tb_req_t beat, longint unsigned presented);
      longint unsigned delay;
      model.check(presented > ev.t_last, $sformatf(
                  "request %s presented at %0d, its record ended at %0d",
                  beat_text(
                      beat
                  ),
                  presented,
                  ev.t_last
                  ));
      if (latency_limit == 0 || ev.seen.size() > 0 || presented <= ev.t_last) return;
      delay = presented - ev.t_last;
      if (delay > latency_max) latency_max = delay;
      model.check(delay <= latency_limit, $sformatf(
                  "first request of L1ID 0x%08h presented %0d cycles after its record, limit %0d",
                  ev.l1id,
                  delay,
                  latency_limit
                  ));
    endfunction

    // A candidate continues past the requests already seen
    function bit longer_possible(req_event ev);
      foreach (ev.cands[i]) begin
        if (prefix_of(ev.seen, ev.cands[i]) && ev.cands[i].size() > ev.seen.size()) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void report_mismatch(req_event ev, tb_req_t beat, longint unsigned now);
      tb_req_list_t want;
      string text;
      if (ev.cands.size() > 0) want = ev.cands[0];
      text = $sformatf(
          "request %0d of L1ID 0x%08h (handle %0d, node %0d) at %0d\n  seen %s",
          ev.seen.size(),
          ev.l1id,
          ev.handle,
          ev.node,
          now,
          beat_text(
              beat
          )
      );
      if (ev.seen.size() < want.size()) begin
        text = {text, $sformatf("\n  want %s", beat_text(want[ev.seen.size()]))};
      end else begin
        text = {text, $sformatf("\n  want no further request (%0d expected)", want.size())};
      end
      if (ev.cands.size() > 1) text = {text, $sformatf(" of %0d candidates", ev.cands.size())};
      model.fail(text);
    endfunction

    // ------------------------------------------------------------------------
    // Register window
    // ------------------------------------------------------------------------

    function bit is_window(logic [15:0] addr);
      return addr >= WINDOW_FIRST && addr <= WINDOW_LAST;
    endfunction

    function bit window_mapped(logic [15:0] addr);
      if (addr[1:0] != 0) return 1'b0;
      if (addr >= REG_REQ_CTRL && addr <= REG_TABLE_DATA) return 1'b1;
      return addr >= REG_LINK_SEL && addr < REG_LINK_SEL + 16'(4 * links);
    endfunction

    function bit clearing(longint unsigned now, output bit known);
      known = now + 64 < released_at + CLEAR_CYCLES || now > released_at + CLEAR_CYCLES + 64;
      return now < released_at + CLEAR_CYCLES;
    endfunction

    virtual function bit apb_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                                    logic [3:0] strb, logic [31:0] rdata, bit slverr, bit in_reset,
                                    longint unsigned now);
      logic [31:0] bytes;
      if (!is_window(addr)) return 1'b0;
      if (!window_mapped(addr)) begin
        model.check(slverr, $sformatf("window access to 0x%04h completed without PSLVERR", addr));
        return 1'b1;
      end
      model.check(
          !slverr, $sformatf(
          "%s of window register 0x%04h completed with PSLVERR", write ? "write" : "read", addr));
      if (slverr) return 1'b1;
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      if (addr == REG_TABLE_DATA) begin
        model.check(now + 16 >= released_at + CLEAR_CYCLES, $sformatf(
                    "TABLE_DATA access completed %0d cycles after the reset, during the clear pass",
                    now - released_at
                    ));
      end
      if (write) window_write(addr, wdata, bytes, now);
      else window_read(addr, rdata, now);
      return 1'b1;
    endfunction

    function logic [31:0] merge(logic [31:0] old_value, logic [31:0] wdata, logic [31:0] bytes,
                                logic [31:0] mask);
      return ((old_value & ~bytes) | (wdata & bytes)) & mask;
    endfunction

    function bit map_selected();
      return !table_addr[TABLE_SEL_BIT];
    endfunction

    function void window_write(logic [15:0] addr, logic [31:0] wdata, logic [31:0] bytes,
                               longint unsigned now);
      case (addr)
        REG_REQ_CTRL: begin
          logic [31:0] value;
          value = merge(req_ctrl, wdata, bytes, 32'h1);
          req_ctrl = value;

          // ENABLE is sampled when the builder takes a record's first beat
          // from its queue, so records already taken in may go either way
          if (value[0] != enable_last) begin
            enable_last = value[0];
            enable_changed_at = now;
            foreach (pending[i]) begin
              if (pending[i].loose) continue;
              pending[i].maybe_disabled = 1'b1;
              predict(pending[i]);
            end
          end
        end
        REG_REQ_STATUS: if (bytes[0] && wdata[REQ_STATUS_SPAN_ERR]) span_err = 1'b0;
        REG_ROB_SPACE:  rob_space_reg = merge(rob_space_reg, wdata, bytes, 32'hFFF);
        REG_ROI_LIMIT:  roi_limit_reg = merge(roi_limit_reg, wdata, bytes, 32'h7FF);
        REG_TABLE_ADDR: table_addr = merge(table_addr, wdata, bytes, 32'h0001_0FFF);
        REG_TABLE_DATA: begin
          int unsigned index;
          index = table_addr[11:0];
          if (map_selected()) begin
            table_data = merge(table_data, wdata, bytes, MAP_DATA_MASK);
            map_write(index, table_data, now);
          end else begin
            table_data = merge(table_data, wdata, bytes, SERVER_DATA_MASK);
            server_write(index % ROB_LIMIT, table_data[7:0]);
          end
          table_addr[11:0] = table_addr[11:0] + 1'b1;
        end
        default: begin
          int unsigned k;
          k = (addr - REG_LINK_SEL) / 4;
          link_sel[k] = merge(link_sel[k], wdata, bytes, 32'h3FFF_FFFF);
        end
      endcase
    endfunction

    function void window_read(logic [15:0] addr, logic [31:0] rdata, longint unsigned now);
      logic [31:0] want;
      logic [31:0] care;
      bit known;
      care = '1;
      case (addr)
        REG_REQ_CTRL: want = req_ctrl;
        REG_REQ_STATUS: begin
          want = '0;
          want[REQ_STATUS_SPAN_ERR] = span_err;
          want[REQ_STATUS_CLEARING] = clearing(now, known);
          if (!known) care[REQ_STATUS_CLEARING] = 1'b0;
          if (span_err_may || pending.size() > 0) care[REQ_STATUS_SPAN_ERR] = 1'b0;
        end
        REG_ROB_SPACE: want = rob_space_reg;
        REG_ROI_LIMIT: want = roi_limit_reg;
        REG_TABLE_ADDR: want = table_addr;
        REG_TABLE_DATA: begin
          int unsigned index;
          index = table_addr[11:0];
          want = map_selected() ? map_now[index] : 32'(server_snap[version][index%ROB_LIMIT]);
          table_data = want;
          table_addr[11:0] = table_addr[11:0] + 1'b1;
        end
        default: want = link_sel[(addr-REG_LINK_SEL)/4];
      endcase
      model.check((rdata & care) === (want & care), $sformatf(
                  "window register 0x%04h reads 0x%08h, expected 0x%08h", addr, rdata, want));
    endfunction

    // ------------------------------------------------------------------------
    // Table writes
    // ------------------------------------------------------------------------

    function bit pending_uses_index(req_event ev, int unsigned index);
      foreach (ev.indexes[i]) if (ev.indexes[i] == index) return 1'b1;
      return 1'b0;
    endfunction

    // Events still owed requests may have looked the entry up either way
    function void map_write(int unsigned index, logic [31:0] value, longint unsigned now);
      map_now[index] = value;
      map_write_cycle[index].push_back(now);
      map_write_value[index].push_back(value);
      foreach (pending[i]) begin
        if (!pending[i].loose && pending_uses_index(pending[i], index)) predict(pending[i]);
      end
    endfunction

    // A server table write lands between two events, so an event still owed
    // requests used the old table or the new one, never a mix
    function void server_write(int unsigned rob, int unsigned server);
      bit shared;
      shared = 1'b0;
      foreach (pending[i]) if (!pending[i].loose) shared = 1'b1;
      if (shared) begin
        server_snap.push_back(server_snap[version]);
        version = server_snap.size() - 1;
      end
      server_snap[version][rob] = server;
      if (!shared) return;
      foreach (pending[i]) begin
        if (pending[i].loose) continue;
        pending[i].server_versions.push_back(version);
        predict(pending[i]);
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of test
    // ------------------------------------------------------------------------

    function void final_checks();
      while (pending.size() > 0) begin
        req_event ev;
        ev = pending[0];
        if (!head_complete(ev)) begin
          tb_req_list_t want;
          if (ev.cands.size() > 0) want = ev.cands[0];
          model.fail($sformatf(
                     "L1ID 0x%08h (handle %0d, node %0d): %0d requests seen, %0d expected%s",
                     ev.l1id,
                     ev.handle,
                     ev.node,
                     ev.seen.size(),
                     want.size(),
                     ev.seen.size() < want.size() ? $sformatf(
                         ", next %s", beat_text(want[ev.seen.size()])
                     ) : ""
                     ));
        end
        retire_head();
      end
      $display(
          "tb: requests: %0d records checked, %0d with requests, %0d requests, %0d with LRS, %0d with table choices, %0d unchecked",
          events_checked, events_with_requests, requests_seen, lrs_events, ambiguous_events,
          loose_events);
    endfunction

  endclass

endpackage

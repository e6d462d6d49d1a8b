// ============================================================================
// lrb_record_tb.sv
// Record builder testbench against a record format model
// ============================================================================

module lrb_record_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int Ring = 64;
  localparam int MaxWords = 64;
  localparam int Watchdog = 3_000_000;

  // Cycles from close_valid_i to the first record beat with the output idle:
  // two of close queue and eight for descriptors, majority and header.
  localparam int LatencyBudget = 10;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "lrb_record_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  logic                        close_valid_i;
  logic                        close_ready_o;
  close_t                      close_i;
  logic                        desc_rd_o;
  logic          [ SLOT_W-1:0] desc_slot_o;
  desc_t         [  LINKS-1:0] desc_i;
  logic                        release_valid_o;
  logic                        release_ready_i;
  logic          [ SLOT_W-1:0] release_slot_o;
  logic                        rd_cmd_valid_o;
  logic                        rd_cmd_ready_i;
  rd_cmd_t                     rd_cmd_o;
  logic                        rd_valid_i;
  logic                        rd_ready_o;
  rd_beat_t                    rd_beat_i;
  logic                        grant_valid_i;
  logic                        grant_ready_o;
  logic          [ NODE_W-1:0] grant_node_i;
  logic                        alloc_valid_o;
  logic                        alloc_ready_i;
  alloc_req_t                  alloc_req_o;
  alloc_rsp_t                  alloc_rsp_i;
  logic                        notice_valid_i;
  logic                        notice_ready_o;
  notice_t                     notice_i;
  logic          [EPOCH_W-1:0] epoch_i;
  logic                        quiesce_i;
  mon_sel_t                    mon_sel_i;
  logic                        quiet_o;
  logic                        rec_tvalid_o;
  logic                        rec_tready_i;
  logic          [ BEAT_W-1:0] rec_tdata_o;
  logic          [ KEEP_W-1:0] rec_tkeep_o;
  logic                        rec_tlast_o;
  logic          [ NODE_W-1:0] rec_tdest_o;
  logic                        mon_tvalid_o;
  logic                        mon_tready_i;
  logic          [ BEAT_W-1:0] mon_tdata_o;
  logic          [ KEEP_W-1:0] mon_tkeep_o;
  logic                        mon_tlast_o;
  logic                        side_valid_o;
  roi_side_t                   side_o;
  rec_evt_t                    evt_o;
  rec_link_evt_t [  LINKS-1:0] link_evt_o;
  rec_rpt_t                    rpt_o;

  lrb_record #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .close_valid_i  (close_valid_i),
      .close_ready_o  (close_ready_o),
      .close_i        (close_i),
      .desc_rd_o      (desc_rd_o),
      .desc_slot_o    (desc_slot_o),
      .desc_i         (desc_i),
      .release_valid_o(release_valid_o),
      .release_ready_i(release_ready_i),
      .release_slot_o (release_slot_o),
      .rd_cmd_valid_o (rd_cmd_valid_o),
      .rd_cmd_ready_i (rd_cmd_ready_i),
      .rd_cmd_o       (rd_cmd_o),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_o     (rd_ready_o),
      .rd_beat_i      (rd_beat_i),
      .grant_valid_i  (grant_valid_i),
      .grant_ready_o  (grant_ready_o),
      .grant_node_i   (grant_node_i),
      .alloc_valid_o  (alloc_valid_o),
      .alloc_ready_i  (alloc_ready_i),
      .alloc_req_o    (alloc_req_o),
      .alloc_rsp_i    (alloc_rsp_i),
      .notice_valid_i (notice_valid_i),
      .notice_ready_o (notice_ready_o),
      .notice_i       (notice_i),
      .epoch_i        (epoch_i),
      .mon_sel_i      (mon_sel_i),
      .quiesce_i      (quiesce_i),
      .quiet_o        (quiet_o),
      .rec_tvalid_o   (rec_tvalid_o),
      .rec_tready_i   (rec_tready_i),
      .rec_tdata_o    (rec_tdata_o),
      .rec_tkeep_o    (rec_tkeep_o),
      .rec_tlast_o    (rec_tlast_o),
      .rec_tdest_o    (rec_tdest_o),
      .mon_tvalid_o   (mon_tvalid_o),
      .mon_tready_i   (mon_tready_i),
      .mon_tdata_o    (mon_tdata_o),
      .mon_tkeep_o    (mon_tkeep_o),
      .mon_tlast_o    (mon_tlast_o),
      .side_valid_o   (side_valid_o),
      .side_o         (side_o),
      .evt_o          (evt_o),
      .link_evt_o     (link_evt_o),
      .rpt_o          (rpt_o)
  );

  // ==========================================================================
  // Random numbers and checks
  // ==========================================================================

  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  int checks = 0;
  bit debug = 1'b0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("lrb_record_tb: cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $fatal(1, "lrb_record_tb: too many errors");
      end
    end
  endfunction

  // ==========================================================================
  // Traffic knobs
  // ==========================================================================

  int p_close = 100;
  int p_grant = 100;
  int p_alloc = 100;
  int p_release = 100;
  int p_cmd = 100;
  int p_beat = 100;
  int p_ready = 100;
  int p_notice = 0;
  int p_tout = 10;
  int page_latency_max = 2;
  int bcid_mode = 0;
  int p_err = 30;
  int ttype_mode = 0;
  int p_mon_ready = 100;

  // ==========================================================================
  // Events
  // ==========================================================================

  typedef struct {
    logic [SLOT_W-1:0]    slot;
    logic [L1ID_W-1:0]    l1id;
    logic [MAX_LINKS-1:0] present;
    logic [MAX_LINKS-1:0] missing;
    logic                 tout;
    desc_t                desc[MAX_LINKS];
    logic [WORD_W-1:0]    data[MAX_LINKS][MaxWords];
    logic [MAX_LINKS-1:0] bcmm;
    int                   length;
    logic [TTYPE_W-1:0]   ttype;
    bit                   err_any;
  } event_t;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic [NODE_W-1:0] dest;
    logic [3:0]        roi;
    logic [LINK_W-1:0] link;
    logic              first;
    logic              side_last;
  } beat_exp_t;

  event_t events[Ring];
  beat_exp_t copy_beats[Ring][$];
  int event_next = 0;
  int live = 0;
  logic [L1ID_W-1:0] l1id_next = 32'h00AB_0000;
  logic [PAGE_W-1:0] head_next = '0;

  int pending_q[$];  // generated, not yet popped
  int popped_q[$];  // popped, waiting for a handle
  int grant_q[$];  // nodes granted, not yet allocated
  logic [SLOT_W-1:0] release_q[$];  // slots to be released
  int event_q[$];  // records started, for the event outputs
  beat_exp_t record_q[$];  // expected record beats
  notice_t notice_q[$];  // notices accepted
  int record_ids[$];  // records expected, by event
  // Records given a handle whose error-log report is not yet seen, and the
  // cycles of their record events
  typedef struct {
    int                id;
    logic [NODE_W-1:0] node;
  } rpt_exp_t;
  rpt_exp_t rpt_q[$];
  longint rpt_event_at[$];
  int frag_event[int];  // fragment of each page chain head
  int frag_link[int];

  int records_out = 0;
  int notices_out = 0;
  int notice_events = 0;
  int notice_fires = 0;
  int record_events = 0;
  int pops = 0;
  int grants = 0;

  function automatic int pick_words();
    int roll = pick(0, 99);
    if (roll < 12) return 0;
    if (roll < 24) return pick(1, 10);
    if (roll < 34) return 61;
    return pick(11, 60);
  endfunction

  function automatic logic [BCID_W-1:0] pick_bcid(int k);
    case (bcid_mode)
      1: return BCID_W'(12'h100 + pick(0, 2));
      2: return 12'h5A5;
      3: return BCID_W'(12'h200 + pick(0, 1));
      default: return BCID_W'(rnd());
    endcase
  endfunction

  // New event with n present links (0 for a random count), or with the
  // present mask and BCIDs given
  logic [BCID_W-1:0] forced_bcid[MAX_LINKS];

  function automatic int new_event(int n_present, logic [MAX_LINKS-1:0] mask = '0,
                                   bit use_bcids = 1'b0);
    int id = event_next;
    int count;
    event_next = (event_next + 1) % Ring;
    live++;

    events[id].l1id = l1id_next;
    events[id].slot = SLOT_W'(l1id_next % SLOTS);
    l1id_next = l1id_next + 1;

    if (mask != '0) begin
      events[id].present = mask;
    end else begin
      if (n_present <= 0) begin
        n_present = pick(1, LINKS);
      end
      events[id].present = '0;
      count = 0;
      while (count < n_present) begin
        int k = pick(0, LINKS - 1);
        if (!events[id].present[k]) begin
          events[id].present[k] = 1'b1;
          count++;
        end
      end
    end

    events[id].tout = chance(p_tout);
    events[id].missing = '0;
    if (events[id].tout) begin
      for (int k = 0; k < int'(LINKS); k++) begin
        events[id].missing[k] = !events[id].present[k] && chance(60);
      end
    end

    for (int k = 0; k < MAX_LINKS; k++) begin
      // Absent links carry stale descriptors
      events[id].desc[k] = desc_t'({rnd(), rnd(), rnd()});
      for (int w = 0; w < MaxWords; w++) begin
        events[id].data[k][w] = rnd();
      end
      if (k < int'(LINKS) && events[id].present[k]) begin
        events[id].desc[k].words = WCNT_W'(pick_words());
        events[id].desc[k].status_count = WCNT_W'(chance(20) ? pick(0, 40) : pick(0, 4));
        events[id].desc[k].data_first = rnd() % 2;
        events[id].desc[k].bcid = use_bcids ? forced_bcid[k] : pick_bcid(k);
        if (ttype_mode == 1) begin
          // Few values, so every mask and value pair finds matches
          events[id].desc[k].ttype = TTYPE_W'({4'(pick(1, 2)), 4'(pick(1, 2))});
        end else begin
          events[id].desc[k].ttype = TTYPE_W'(rnd());
        end
        events[id].desc[k].err = chance(100 - p_err) ? '0 : err_sum_t'(rnd());
        if (events[id].desc[k].words != 0) begin
          events[id].desc[k].head = head_next;
          frag_event[int'(head_next)] = id;
          frag_link[int'(head_next)] = k;
          head_next = head_next + 1'b1;
        end
      end
    end
    pending_q.push_back(id);
    return id;
  endfunction

  // ==========================================================================
  // Record model
  // ==========================================================================

  // Event BCID by value: the value with most present fragments, ties to the
  // value first seen on the lowest link.
  function automatic void majority(input int id, output logic [BCID_W-1:0] bcid,
                                   output int trigger_link);
    int best_count = 0;
    int best_first = MAX_LINKS;
    bcid = '0;
    trigger_link = -1;
    for (int k = 0; k < int'(LINKS); k++) begin
      int count = 0;
      int first = MAX_LINKS;
      if (!events[id].present[k]) continue;
      for (int j = 0; j < int'(LINKS); j++) begin
        if (events[id].present[j] && events[id].desc[j].bcid == events[id].desc[k].bcid) begin
          count++;
          if (first == MAX_LINKS) first = j;
        end
      end
      if (count > best_count || (count == best_count && first < best_first)) begin
        best_count = count;
        best_first = first;
        bcid = events[id].desc[k].bcid;
      end
    end
    if (best_count > 0) begin
      trigger_link = best_first;
    end
  endfunction

  function automatic void expect_record(int id, logic [NODE_W-1:0] node,
                                        logic [HANDLE_W-1:0] handle, logic [GEN_W-1:0] gen);
    logic      [BCID_W-1:0] bcid;
    int                     trigger_link;
    int                     length;
    logic      [       7:0] ttype;
    beat_exp_t              beat;
    beat_exp_t              beats        [$];

    majority(id, bcid, trigger_link);
    ttype = (trigger_link >= 0) ? events[id].desc[trigger_link].ttype : '0;
    events[id].bcmm = '0;
    length = 3;
    for (int k = 0; k < int'(LINKS); k++) begin
      if (events[id].present[k]) begin
        events[id].bcmm[k] = (events[id].desc[k].bcid != bcid);
        length += (int'(events[id].desc[k].words) + 3) / 4;
      end
    end

    // Header beat 0
    beat               = '{default: '0};
    beat.data[31:0]    = events[id].l1id;
    beat.data[43:32]   = bcid;
    beat.data[51:44]   = ttype;
    beat.data[65:52]   = handle;
    beat.data[68:66]   = gen;
    beat.data[70:69]   = epoch_i;
    beat.data[71]      = events[id].tout;
    beat.data[79:72]   = node;
    beat.data[95:80]   = events[id].present;
    beat.data[111:96]  = events[id].missing;
    beat.data[115:112] = 4'd1;
    beat.data[124:116] = 9'(length);
    beat.keep          = '1;
    beat.dest          = node;
    beat.first         = 1'b1;
    beats.push_back(beat);

    // Word counts and error summaries
    beat = '{default: '0};
    beat.keep = '1;
    beat.dest = node;
    for (int k = 0; k < int'(LINKS); k++) begin
      if (events[id].present[k]) begin
        beat.data[8*k+:8] = 8'(events[id].desc[k].words);
      end
    end
    beats.push_back(beat);

    beat.data = '0;
    for (int k = 0; k < int'(LINKS); k++) begin
      if (events[id].present[k]) begin
        err_sum_t e;
        e = events[id].desc[k].err;
        beat.data[8*k+0] = e.bcmm | events[id].bcmm[k];
        beat.data[8*k+1] = e.evmm;
        beat.data[8*k+2] = e.tout;
        beat.data[8*k+3] = e.idte;
        beat.data[8*k+4] = e.dofl;
        beat.data[8*k+5] = e.lrs;
      end
    end
    beats.push_back(beat);

    // Fragments in link order
    for (int k = 0; k < int'(LINKS); k++) begin
      int n;
      int s;
      int d;
      int roi_lo;
      int roi_hi;
      if (!events[id].present[k]) continue;
      n = events[id].desc[k].words;
      s = events[id].desc[k].status_count;
      d = n - 11 - s;
      roi_lo = events[id].desc[k].data_first ? 8 : 8 + s;
      roi_hi = (d > 0) ? roi_lo + d : roi_lo;
      for (int b = 0; b < (n + 3) / 4; b++) begin
        beat = '{default: '0};
        beat.dest = node;
        beat.link = LINK_W'(k);
        for (int i = 0; i < 4; i++) begin
          int w = 4 * b + i;
          if (w < n) begin
            beat.data[32*i+:32] = events[id].data[k][w];
            beat.keep[4*i+:4]   = 4'hF;
            beat.roi[i]         = (w >= roi_lo) && (w < roi_hi);
          end
        end
        beats.push_back(beat);
      end
    end
    beats[beats.size()-1].last = 1'b1;
    beats[beats.size()-1].side_last = 1'b1;
    check(beats.size() == length, "model record length");

    // Fields the monitor selector looks at
    events[id].length  = length;
    events[id].ttype   = ttype;
    events[id].err_any = events[id].tout;
    for (int k = 0; k < int'(LINKS); k++) begin
      if (events[id].present[k] && (events[id].desc[k].err != '0 || events[id].bcmm[k])) begin
        events[id].err_any = 1'b1;
      end
    end
    copy_beats[id] = beats;

    foreach (beats[i]) begin
      record_q.push_back(beats[i]);
    end
    record_ids.push_back(id);
  endfunction

  // ==========================================================================
  // Close queue and descriptors
  // ==========================================================================

  int popped_id;
  bit pop_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_i <= 1'b0;
      close_i       <= '0;
      desc_i        <= '0;
      pop_seen      <= 1'b0;
    end else begin
      automatic bit fire;
      fire = close_valid_i && close_ready_o;
      check(desc_rd_o == fire, "descriptor read with the close pop");
      if (quiesce_i) begin
        check(!close_ready_o, "close queue popped under quiesce");
      end

      // Descriptors are valid only in the cycle after the read
      for (int k = 0; k < int'(LINKS); k++) begin
        desc_i[k] <= desc_t'({rnd(), rnd(), rnd()});
      end
      if (fire) begin
        automatic int id;
        id = pending_q.pop_front();
        check(desc_slot_o == events[id].slot, "descriptor slot");
        for (int k = 0; k < int'(LINKS); k++) begin
          desc_i[k] <= events[id].desc[k];
        end
        popped_q.push_back(id);
        release_q.push_back(events[id].slot);
        pops++;
      end

      if (close_valid_i && !fire) begin
        // Hold
      end else if (pending_q.size() > 0 && chance(p_close)) begin
        automatic int id;
        id = pending_q[0];
        close_valid_i   <= 1'b1;
        close_i         <= '0;
        close_i.slot    <= events[id].slot;
        close_i.l1id    <= events[id].l1id;
        close_i.present <= events[id].present;
        close_i.missing <= events[id].missing;
        close_i.tout    <= events[id].tout;
      end else begin
        close_valid_i <= 1'b0;
        close_i       <= close_t'({rnd(), rnd(), rnd(), rnd()});
      end
    end
  end

  // Slot release, in close order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_ready_i <= 1'b0;
    end else begin
      if (release_valid_o && release_ready_i) begin
        if (release_q.size() == 0) begin
          check(1'b0, "slot released without a close");
        end else begin
          automatic logic [SLOT_W-1:0] slot;
          slot = release_q.pop_front();
          check(release_slot_o == slot, $sformatf(
                "released slot %0d, expected %0d", release_slot_o, slot));
        end
      end
      release_ready_i <= chance(p_release);
    end
  end

  // ==========================================================================
  // Dispatch grant and decision handles
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_i <= 1'b0;
      grant_node_i  <= '0;
    end else begin
      automatic bit fire;
      fire = grant_valid_i && grant_ready_o;
      if (fire) begin
        grants++;
        check(grants <= pops, "node granted without a popped record");
        grant_q.push_back(int'(grant_node_i));
      end
      if (grant_valid_i && !fire) begin
        // Hold
      end else if (chance(p_grant)) begin
        grant_valid_i <= 1'b1;
        grant_node_i  <= NODE_W'(rnd());
      end else begin
        grant_valid_i <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ready_i <= 1'b0;
      alloc_rsp_i   <= '0;
    end else begin
      if (alloc_valid_o && alloc_ready_i) begin
        if (popped_q.size() == 0 || grant_q.size() == 0) begin
          check(1'b0, "handle requested without a popped record and a grant");
        end else begin
          automatic int id;
          automatic int node;
          id   = popped_q.pop_front();
          node = grant_q.pop_front();
          check(alloc_req_o.l1id == events[id].l1id, "handle request L1ID");
          check(int'(alloc_req_o.node) == node, "handle request node");
          expect_record(id, alloc_req_o.node, alloc_rsp_i.handle, alloc_rsp_i.gen);
          if (debug)
            $display("%0d: handle for event %0d present %h", cycle, id, events[id].present);
          event_q.push_back(id);
          rpt_q.push_back('{id: id, node: alloc_req_o.node});
        end
      end
      alloc_ready_i <= chance(p_alloc);
      alloc_rsp_i   <= alloc_rsp_t'(rnd());
    end
  end

  // ==========================================================================
  // Page store
  // ==========================================================================

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              last;
    longint            ready_at;
  } page_beat_t;

  page_beat_t page_q              [$];
  longint     page_last_ready = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cmd_ready_i <= 1'b0;
      rd_valid_i     <= 1'b0;
      rd_beat_i      <= '0;
    end else begin
      automatic bit cmd_fire;
      automatic bit beat_fire;
      cmd_fire  = rd_cmd_valid_o && rd_cmd_ready_i;
      beat_fire = rd_valid_i && rd_ready_o;

      if (cmd_fire) begin
        automatic int head;
        head = int'(rd_cmd_o.head);
        if (!frag_event.exists(head)) begin
          check(1'b0, $sformatf("read of unknown chain %0d", head));
        end else begin
          automatic int id;
          automatic int k;
          automatic int n;
          id = frag_event[head];
          k  = frag_link[head];
          n  = events[id].desc[k].words;
          check(int'(rd_cmd_o.beats) == (n + 3) / 4, "read command beats");
          if (debug)
            $display("%0d: read head %0d event %0d link %0d words %0d", cycle, head, id, k, n);
          frag_event.delete(head);
          frag_link.delete(head);
          for (int b = 0; b < (n + 3) / 4; b++) begin
            automatic page_beat_t pb;
            automatic longint ready_at;
            for (int i = 0; i < 4; i++) begin
              // Words past the fragment end hold stale page data
              pb.data[32*i+:32] = (4 * b + i < n) ? events[id].data[k][4*b+i] : rnd();
            end
            pb.last  = (b == (n + 3) / 4 - 1);
            ready_at = cycle + pick(1, page_latency_max);
            if (ready_at > page_last_ready) page_last_ready = ready_at;
            pb.ready_at = page_last_ready;
            page_q.push_back(pb);
          end
        end
      end
      rd_cmd_ready_i <= chance(p_cmd);

      if (beat_fire) begin
        void'(page_q.pop_front());
      end
      if (rd_valid_i && !beat_fire) begin
        // Hold
      end else if (page_q.size() > 0 && page_q[0].ready_at <= cycle && chance(p_beat)) begin
        rd_valid_i     <= 1'b1;
        rd_beat_i.data <= page_q[0].data;
        rd_beat_i.last <= page_q[0].last;
      end else begin
        rd_valid_i <= 1'b0;
        rd_beat_i  <= rd_beat_t'({rnd(), rnd(), rnd(), rnd(), rnd()});
      end
    end
  end

  // ==========================================================================
  // Notices
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_valid_i <= 1'b0;
      notice_i       <= '0;
    end else begin
      automatic bit fire;
      fire = notice_valid_i && notice_ready_o;
      if (quiesce_i) begin
        check(!notice_ready_o, "notice taken under quiesce");
      end
      if (fire) begin
        notice_q.push_back(notice_i);
        notice_fires++;
      end
      if (notice_valid_i && !fire) begin
        // Hold
      end else if (chance(p_notice)) begin
        notice_valid_i <= 1'b1;
        notice_i       <= notice_t'({rnd(), rnd()});
      end else begin
        notice_valid_i <= 1'b0;
        notice_i       <= notice_t'({rnd(), rnd()});
      end
    end
  end

  // ==========================================================================
  // Record stream
  // ==========================================================================

  bit                  in_packet = 1'b0;
  bit                  in_record = 1'b0;
  int                  record_beat_index = 0;
  int                  record_id;
  logic                last_valid = 1'b0;
  logic                last_ready = 1'b0;
  logic   [BEAT_W-1:0] last_data;
  logic   [KEEP_W-1:0] last_keep;
  logic                last_last;
  logic   [NODE_W-1:0] last_dest;
  longint              first_beat_cycle = -1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_tready_i <= 1'b0;
      in_packet    <= 1'b0;
      in_record    <= 1'b0;
      last_valid   <= 1'b0;
      last_ready   <= 1'b0;
    end else begin
      automatic bit fire;
      automatic bit record_beat;
      fire = rec_tvalid_o && rec_tready_i;
      record_beat = 1'b0;

      // Protocol
      if (last_valid && !last_ready) begin
        check(rec_tvalid_o, "TVALID dropped before TREADY");
        check(
            rec_tdata_o == last_data && rec_tkeep_o == last_keep &&
              rec_tlast_o == last_last && rec_tdest_o == last_dest,
            "record beat changed before TREADY");
      end
      last_valid <= rec_tvalid_o;
      last_ready <= rec_tready_i;
      last_data  <= rec_tdata_o;
      last_keep  <= rec_tkeep_o;
      last_last  <= rec_tlast_o;
      last_dest  <= rec_tdest_o;
      if (rec_tvalid_o && first_beat_cycle < 0) begin
        first_beat_cycle = cycle;
      end

      if (fire) begin
        if (!in_packet) begin
          automatic logic [3:0] kind;
          kind = rec_tdata_o[115:112];
          // Every packet on the port was committed, as its event shows,
          // and nothing is committed under quiesce.
          packet_starts++;
          check(packet_starts <= committed + int'(evt_o.record) + int'(evt_o.notice),
                "packet without an event");
          if (kind == 4'd1) begin
            in_record = 1'b1;
          end else begin
            check(kind == 4'd2, $sformatf("packet kind %0d", kind));
            in_record = 1'b0;
          end
        end

        if (in_record) begin
          automatic beat_exp_t exp;
          record_beat = 1'b1;
          if (record_q.size() == 0) begin
            check(1'b0, "record beat not expected");
          end else begin
            exp = record_q.pop_front();
            check(rec_tdata_o == exp.data, $sformatf(
                  "record %0d beat %0d data %h, expected %h",
                  record_ids[0],
                  record_beat_index,
                  rec_tdata_o,
                  exp.data
                  ));
            record_beat_index++;
            check(rec_tkeep_o == exp.keep, $sformatf(
                  "record TKEEP %h, expected %h", rec_tkeep_o, exp.keep));
            check(rec_tlast_o == exp.last, "record TLAST");
            check(rec_tdest_o == exp.dest, "record TDEST");
            check(side_valid_o, "sideband with a record beat");
            check(side_o.roi == exp.roi, $sformatf("RoI words %b, expected %b", side_o.roi, exp.roi
                  ));
            check(side_o.link == exp.link, "sideband link");
            check(side_o.first == exp.first, "sideband first");
            check(side_o.last == exp.side_last, "sideband last");
            if (exp.last) begin
              record_beat_index = 0;
              void'(record_ids.pop_front());
              records_out++;
              live--;
            end
          end
        end else begin
          automatic notice_t n;
          check(notice_q.size() > 0, "notice not expected");
          if (notice_q.size() > 0) begin
            n = notice_q.pop_front();
            check(rec_tdata_o[31:0] == n.l1id, "notice L1ID");
            check(rec_tdata_o[65:52] == n.handle, "notice handle");
            check(rec_tdata_o[68:66] == n.gen, "notice generation");
            check(rec_tdata_o[70:69] == n.epoch, "notice epoch");
            check(rec_tdata_o[79:72] == n.node, "notice node");
            check(rec_tdata_o[115:112] == 4'd2, "notice kind");
            check(rec_tdata_o[124:116] == 9'd1, "notice length");
            check(
                {rec_tdata_o[127:125], rec_tdata_o[111:80], rec_tdata_o[71],
                   rec_tdata_o[51:32]} == '0,
                "notice zero fields");
            check(rec_tdest_o == n.node, "notice TDEST");
            check(rec_tkeep_o == '1, "notice TKEEP");
            check(rec_tlast_o, "notice TLAST");
            notices_out++;
          end
        end
        in_packet = !rec_tlast_o;
      end
      check(side_valid_o == record_beat, "sideband only with record beats");

      rec_tready_i <= chance(p_ready);
    end
  end

  // ==========================================================================
  // Event outputs
  // ==========================================================================

  int   packet_starts = 0;
  int   committed = 0;
  logic quiesce_seen = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_seen   <= 1'b0;
      committed      <= 0;
      mon_last_valid <= 1'b0;
      mon_sel_q      <= mon_sel_i;
      mon_open = 1'b0;
      mon_in_packet = 1'b0;
    end else begin
      committed <= committed + int'(evt_o.record) + int'(evt_o.notice);
      // A packet committed in the cycle before quiesce shows its event in
      // the first quiesce cycle.
      quiesce_seen <= quiesce_i;
      if (quiesce_i && quiesce_seen) begin
        check(!evt_o.record && !evt_o.notice, "packet committed under quiesce");
      end
      last_record_id = -1;
      if (evt_o.record) begin
        record_events++;
        rpt_event_at.push_back(cycle);
        if (event_q.size() == 0) begin
          check(1'b0, "record event without a record");
        end else begin
          automatic int id;
          id = event_q.pop_front();
          last_record_id = id;
          check(evt_o.tout == events[id].tout, "timed-out record event");
          for (int k = 0; k < int'(LINKS); k++) begin
            check(link_evt_o[k].bcmm == events[id].bcmm[k], $sformatf("BCMM event link %0d", k));
            check(link_evt_o[k].missing == events[id].missing[k], $sformatf(
                  "missing event link %0d", k));
          end
        end
      end else begin
        check(!evt_o.tout && (link_evt_o == '0), "record events without a record");
      end
      if (evt_o.notice) begin
        notice_events++;
      end
      report_model();
      monitor_model();
      monitor_stream();
      mon_sel_q <= mon_sel_i;
    end
  end

  // ==========================================================================
  // Error-log report
  // ==========================================================================

  // One report per record, in record order, carrying its L1ID, node, TOUT,
  // missing links and BCMM links. It is due within RptLatency cycles of the
  // record's event output.
  localparam int RptLatency = 2;

  int rpt_seen = 0;
  int rpt_tout = 0;
  int rpt_bcmm = 0;
  int rpt_delay_max = -1;

  function automatic void report_model();
    if (rpt_o.valid) begin
      rpt_seen++;
      if (rpt_q.size() == 0) begin
        check(1'b0, "error-log report without a record");
      end else begin
        automatic rpt_exp_t exp;
        automatic int id;
        exp = rpt_q.pop_front();
        id  = exp.id;
        check(rpt_o.l1id == events[id].l1id && rpt_o.node == exp.node, $sformatf(
              "report L1ID %h node %0d, expected %h node %0d",
              rpt_o.l1id,
              rpt_o.node,
              events[id].l1id,
              exp.node
              ));
        check(rpt_o.tout == events[id].tout && rpt_o.missing == events[id].missing, $sformatf(
              "report TOUT %0b missing %h, expected %0b %h",
              rpt_o.tout,
              rpt_o.missing,
              events[id].tout,
              events[id].missing
              ));
        check(rpt_o.bcmm == events[id].bcmm, $sformatf(
              "report BCMM links %h, expected %h", rpt_o.bcmm, events[id].bcmm));
        rpt_tout += int'(rpt_o.tout);
        rpt_bcmm += int'(rpt_o.bcmm != '0);
      end
      if (rpt_event_at.size() == 0) begin
        check(1'b0, "error-log report before its record event");
      end else begin
        automatic longint delay;
        delay = cycle - rpt_event_at.pop_front();
        if (delay > rpt_delay_max) rpt_delay_max = int'(delay);
      end
    end
    if (rpt_event_at.size() != 0) begin
      check(cycle - rpt_event_at[0] <= RptLatency, "error-log report missing after a record");
    end
  endfunction

  // ==========================================================================
  // Monitor model
  // ==========================================================================

  localparam int MonDepth = 512;

  beat_exp_t mon_q[$];  // expected monitor beats
  int mon_prescale = 0;  // matching records since the restart
  int mon_reserved = 0;  // beats of every copy taken
  int mon_popped = 0;  // beats taken, cycles before this one
  int mon_popped_prev = 0;  // beats taken, up to two cycles back
  int mon_copies = 0;
  int mon_skips = 0;
  int mon_matches = 0;
  int mon_error_matches = 0;
  int mon_error_unmatched = 0;
  mon_sel_t mon_sel_q = '0;  // selector in the decision cycle
  int mon_unmatched = 0;
  int mon_records_out = 0;
  bit mon_in_packet = 1'b0;
  bit mon_open = 1'b0;
  int last_record_id = -1;
  logic mon_last_valid = 1'b0;
  logic mon_last_ready = 1'b0;
  logic [BEAT_W-1:0] mon_last_data;
  logic [KEEP_W-1:0] mon_last_keep;
  logic mon_last_last;

  // The copy decision is made in the cycle of the header beat, from the
  // monitor space known then, and shows on evt_o one cycle later. The space
  // freed by the monitor port counts up to the cycle before the decision.
  function automatic void monitor_model();
    bit match;
    bit selected;
    int space;
    int id;
    // A restart in the decision cycle already applies to that decision
    if (mon_sel_q.restart) begin
      mon_prescale = 0;
    end
    if (!evt_o.record) begin
      check(!evt_o.mon_copy && !evt_o.mon_skip, "monitor event without a record");
      return;
    end
    if (last_record_id < 0) return;
    id = last_record_id;
    match = mon_sel_q.enable &&
        ((((events[id].ttype ^ mon_sel_q.ttype_value) & mon_sel_q.ttype_mask) == '0) ||
         (mon_sel_q.errors && events[id].err_any));
    selected = match && (mon_prescale == 0);
    if (match) begin
      mon_matches++;
      if (((events[id].ttype ^ mon_sel_q.ttype_value) & mon_sel_q.ttype_mask) != '0) begin
        mon_error_matches++;
      end
      mon_prescale = (mon_sel_q.prescale <= 1) ? 0 : (mon_prescale + 1) % int'(mon_sel_q.prescale);
    end else begin
      mon_unmatched++;
      if (mon_sel_q.enable && events[id].err_any) mon_error_unmatched++;
    end
    space = MonDepth - (mon_reserved - mon_popped_prev);
    check(evt_o.mon_copy == (selected && events[id].length <= space), $sformatf(
          "monitor copy %0d, expected %0d (match %0d length %0d space %0d)",
          evt_o.mon_copy,
          selected && events[id].length <= space,
          match,
          events[id].length,
          space
          ));
    check(evt_o.mon_skip == (selected && events[id].length > space), $sformatf(
          "monitor skip %0d, expected %0d", evt_o.mon_skip, selected && events[id].length > space));
    if (evt_o.mon_copy) begin
      mon_copies++;
      mon_reserved += events[id].length;
      for (int i = 0; i < copy_beats[id].size(); i++) begin
        mon_q.push_back(copy_beats[id][i]);
      end
    end
    if (evt_o.mon_skip) begin
      mon_skips++;
    end
  endfunction

  // Monitor port against the copies expected, bit for bit
  function automatic void monitor_stream();
    bit fire;
    fire = mon_tvalid_o && mon_tready_i;
    if (mon_last_valid && !mon_last_ready) begin
      check(mon_tvalid_o, "monitor TVALID dropped before TREADY");
      check(
          mon_tdata_o == mon_last_data && mon_tkeep_o == mon_last_keep &&
            mon_tlast_o == mon_last_last,
          "monitor beat changed before TREADY");
    end
    mon_last_valid <= mon_tvalid_o;
    mon_last_ready <= mon_tready_i;
    mon_last_data  <= mon_tdata_o;
    mon_last_keep  <= mon_tkeep_o;
    mon_last_last  <= mon_tlast_o;
    if (mon_tvalid_o && !mon_open && quiesce_i) begin
      check(1'b0, "monitor copy started under quiesce");
    end

    mon_popped_prev = mon_popped;
    if (fire) begin
      mon_popped++;
      if (mon_q.size() == 0) begin
        check(1'b0, "monitor beat without a copy");
      end else begin
        automatic beat_exp_t exp;
        exp = mon_q.pop_front();
        check(mon_tdata_o == exp.data, $sformatf(
              "monitor data %h, expected %h", mon_tdata_o, exp.data));
        check(mon_tkeep_o == exp.keep, "monitor TKEEP");
        check(mon_tlast_o == exp.last, "monitor TLAST");
        if (exp.last) mon_records_out++;
      end
      mon_in_packet = !mon_tlast_o;
    end
    // A copy is open from its first presented beat to its TLAST transfer
    if (fire) begin
      mon_open = !mon_tlast_o;
    end else if (mon_tvalid_o) begin
      mon_open = 1'b1;
    end
    mon_tready_i <= chance(p_mon_ready);
  endfunction

  // ==========================================================================
  // Latency and gaps
  // ==========================================================================

  bit     latency_armed = 1'b0;
  longint latency_start = -1;
  longint latency_first = -1;
  bit     check_gaps = 1'b0;
  bit     monitor_in_packet = 1'b0;
  longint record_first_cycle = -1;
  longint last_page_cycle = -1;
  int     record_page_beats = 0;
  int     early_records = 0;

  always @(posedge clk) begin
    if (latency_armed && close_valid_i && latency_start < 0) begin
      latency_start = cycle;
    end
    if (latency_armed && rec_tvalid_o && latency_start >= 0 && latency_first < 0) begin
      latency_first = cycle;
    end
    if (rd_valid_i && rd_ready_o) begin
      last_page_cycle = cycle;
      record_page_beats++;
    end
    if (check_gaps && rst_n) begin
      check(!monitor_in_packet || rec_tvalid_o, "gap inside a record with TREADY high");
      if (rec_tvalid_o && !monitor_in_packet) begin
        record_first_cycle = cycle;
        record_page_beats  = 0;
      end
      // The first beat leaves before the last page beat of a long record
      if (rec_tvalid_o && rec_tready_i && rec_tlast_o && record_page_beats >= 8) begin
        check(record_first_cycle < last_page_cycle, "record waited for its last page beat");
        early_records++;
      end
    end
    if (!rst_n) begin
      monitor_in_packet <= 1'b0;
    end else if (rec_tvalid_o && rec_tready_i) begin
      monitor_in_packet <= !rec_tlast_o;
    end
  end

  // ==========================================================================
  // Sequences
  // ==========================================================================

  function automatic void clear_model();
    pending_q.delete();
    popped_q.delete();
    grant_q.delete();
    release_q.delete();
    event_q.delete();
    rpt_q.delete();
    rpt_event_at.delete();
    record_q.delete();
    notice_q.delete();
    record_ids.delete();
    frag_event.delete();
    frag_link.delete();
    page_q.delete();
    live = 0;
    record_beat_index = 0;
    pops = 0;
    grants = 0;
    notice_fires = 0;
    notice_events = 0;
    record_events = 0;
    packet_starts = 0;
    mon_q.delete();
    mon_prescale = 0;
    mon_reserved = 0;
    mon_popped = 0;
    mon_popped_prev = 0;
  endfunction

  function automatic bit drained();
    return pending_q.size() == 0 && popped_q.size() == 0 && record_q.size() == 0 &&
        notice_q.size() == 0 && !notice_valid_i && !rec_tvalid_o && quiet_o &&
        release_q.size() == 0 && event_q.size() == 0 && mon_q.size() == 0 && !mon_tvalid_o &&
        rpt_q.size() == 0;
  endfunction

  task automatic wait_drained(int limit = 200000);
    int waited = 0;
    int saved_notice = p_notice;
    p_notice = 0;
    while (!drained()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        $fatal(1, "lrb_record_tb: not drained after %0d cycles (pending %0d popped %0d beats %0d)",
               limit, pending_q.size(), popped_q.size(), record_q.size());
      end
    end
    repeat (4) @(posedge clk);
    p_notice = saved_notice;
    check(notice_events == notice_fires, "notice events");
  endtask

  // Keep a window of events in flight
  task automatic stream(int count, int n_present = 0);
    int made = 0;
    while (made < count) begin
      @(posedge clk);
      if (live < Ring / 2 && pending_q.size() < 4) begin
        void'(new_event(n_present));
        made++;
      end
    end
  endtask

  function automatic void random_backpressure();
    p_close = pick(30, 100);
    p_grant = pick(20, 100);
    p_alloc = pick(20, 100);
    p_release = pick(10, 100);
    p_cmd = pick(20, 100);
    p_beat = pick(30, 100);
    p_ready = pick(20, 100);
    page_latency_max = pick(1, 6);
  endfunction

  function automatic void all_ready();
    p_close = 100;
    p_grant = 100;
    p_alloc = 100;
    p_release = 100;
    p_cmd = 100;
    p_beat = 100;
    p_ready = 100;
    page_latency_max = 2;
  endfunction

  task automatic reset_dut(int cycles = 4);
    #1 rst_n = 1'b0;
    clear_model();
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic test_single();
    for (int n = 1; n <= int'(LINKS); n++) begin
      for (int i = 0; i < 12; i++) begin
        random_backpressure();
        void'(new_event(n));
        wait_drained();
      end
    end
  endtask

  task automatic test_majority();
    logic [MAX_LINKS-1:0] all = MAX_LINKS'((1 << LINKS) - 1);

    // Even split, lowest link's value wins
    for (int k = 0; k < MAX_LINKS; k++) forced_bcid[k] = (k % 2 == 0) ? 12'h111 : 12'h222;
    void'(new_event(0, all, 1'b1));
    for (int k = 0; k < MAX_LINKS; k++) forced_bcid[k] = (k % 2 == 0) ? 12'h222 : 12'h111;
    void'(new_event(0, all, 1'b1));

    // Tie between values that are not on link 0
    for (int k = 0; k < MAX_LINKS; k++) forced_bcid[k] = 12'h700 + 12'(k);
    forced_bcid[1] = 12'h0AA;
    forced_bcid[2] = 12'h0BB;
    forced_bcid[3] = 12'h0AA;
    forced_bcid[LINKS-1] = 12'h0BB;
    void'(new_event(0, all, 1'b1));

    // A clear majority on the upper links
    for (int k = 0; k < MAX_LINKS; k++) forced_bcid[k] = (k >= 1 && k != 2) ? 12'hFFF : 12'(k);
    void'(new_event(0, all, 1'b1));

    // Absent links carry the value that would otherwise win
    for (int k = 0; k < MAX_LINKS; k++) forced_bcid[k] = 12'h321;
    forced_bcid[LINKS-1] = 12'h123;
    if (LINKS > 2) forced_bcid[LINKS-2] = 12'h456;
    void'(new_event(0, MAX_LINKS'(3) << (LINKS - 2), 1'b1));

    // One link only, and the highest link alone
    void'(new_event(1));
    void'(new_event(0, MAX_LINKS'(1) << (LINKS - 1)));

    // Every link differs
    for (int k = 0; k < MAX_LINKS; k++) forced_bcid[k] = 12'h800 - 12'(k);
    void'(new_event(0, all, 1'b1));
    wait_drained();

    // Random events over few values
    for (int mode = 1; mode <= 3; mode++) begin
      bcid_mode = mode;
      random_backpressure();
      stream(120);
      wait_drained();
    end
    bcid_mode = 0;
  endtask

  task automatic test_random(int count);
    p_notice = 3;
    p_tout   = 20;
    for (int round = 0; round < 6; round++) begin
      random_backpressure();
      stream(count / 6);
    end
    wait_drained();
  endtask

  task automatic test_notice();
    p_notice = 30;
    for (int round = 0; round < 4; round++) begin
      random_backpressure();
      stream(60, pick(1, 3));
    end
    wait_drained();
    // Notices alone
    repeat (300) @(posedge clk);
    wait_drained();
  endtask

  // Quiesce once a record is partly sent, check that it ends and nothing
  // starts, then either resume or reset.
  task automatic quiesce_mid_record(bit then_reset);
    int waited = 0;
    p_ready  = 30;
    p_notice = 10;
    while (!(in_record && record_q.size() > 2 && !record_q[0].last && pending_q.size() > 0)) begin
      @(posedge clk);
      if (live < Ring / 2 && pending_q.size() < 4) void'(new_event(0));
      waited++;
      if (waited > 20000) $fatal(1, "lrb_record_tb: no record in flight to quiesce");
    end
    #1 quiesce_i = 1'b1;
    @(posedge clk);
    waited = 0;
    while (!quiet_o) begin
      @(posedge clk);
      waited++;
      if (waited > 5000) $fatal(1, "lrb_record_tb: quiet never asserted");
    end
    // Quiet only once the record has ended and the output is empty
    check(!in_packet, "quiet before TLAST");
    check(!rec_tvalid_o, "quiet with a beat pending");
    repeat (200) begin
      @(posedge clk);
      check(!rec_tvalid_o && quiet_o, "output moved under quiesce");
    end
    if (then_reset) begin
      reset_dut();
      #1 quiesce_i = 1'b0;
    end else begin
      #1 quiesce_i = 1'b0;
    end
    p_notice = 0;
  endtask

  task automatic test_quiesce();
    for (int i = 0; i < 6; i++) begin
      random_backpressure();
      quiesce_mid_record(1'b0);
      wait_drained();
    end
    for (int i = 0; i < 6; i++) begin
      random_backpressure();
      quiesce_mid_record(1'b1);
      // A close entry in the first cycle after reset
      void'(new_event(0));
      wait_drained();
    end
  endtask

  task automatic test_reset();
    for (int i = 0; i < 8; i++) begin
      random_backpressure();
      p_notice = 5;
      stream(pick(3, 30));
      repeat (pick(0, 40)) @(posedge clk);
      reset_dut(pick(1, 5));
      p_notice = 0;
      void'(new_event(0));
      wait_drained();
    end
  endtask

  // Latency from close_valid_i to the first record beat with the output idle,
  // then one beat per cycle to TLAST.
  task automatic test_latency();
    int worst = 0;
    int best = 1000;
    all_ready();
    p_tout = 0;
    check_gaps = 1'b1;
    for (int i = 0; i < 60; i++) begin
      int latency;
      wait_drained();
      latency_start = -1;
      latency_first = -1;
      latency_armed = 1'b1;
      void'(new_event((i % 3 == 0) ? int'(LINKS) : 0));
      while (latency_first < 0) @(posedge clk);
      latency_armed = 1'b0;
      latency = int'(latency_first - latency_start);
      if (latency > worst) worst = latency;
      if (latency < best) best = latency;
      check(latency <= LatencyBudget, $sformatf("latency %0d cycles", latency));
    end
    wait_drained();
    check_gaps = 1'b0;
    check(early_records > 0, "records started before their last page beat");
    $display("lrb_record_tb: latency close_valid_i to first beat %0d to %0d cycles (budget %0d)",
             best, worst, LatencyBudget);
  endtask

  // --------------------------------------------------------------------------
  // Monitor tests
  // --------------------------------------------------------------------------

  // Selector write, with the prescale restart that every register write
  // brings
  task automatic set_monitor(bit enable, bit errors, logic [7:0] mask, logic [7:0] value,
                             int prescale);
    #1;
    mon_sel_i.enable      = enable;
    mon_sel_i.errors      = errors;
    mon_sel_i.ttype_mask  = mask;
    mon_sel_i.ttype_value = value;
    mon_sel_i.prescale    = 16'(prescale);
    mon_sel_i.restart     = 1'b1;
    @(posedge clk);
    #1 mon_sel_i.restart = 1'b0;
  endtask

  // Records leave the record stream, whatever the monitor does
  task automatic wait_records(int limit = 100000);
    int waited = 0;
    while (!(pending_q.size() == 0 && popped_q.size() == 0 && record_q.size() == 0 &&
             event_q.size() == 0 && !rec_tvalid_o)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "lrb_record_tb: records not out after %0d cycles", limit);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic test_mon_select();
    int copies_before = mon_copies;
    ttype_mode = 1;
    for (int round = 0; round < 8; round++) begin
      random_backpressure();
      p_mon_ready = pick(40, 100);
      case (round)
        0: set_monitor(1'b1, 1'b0, 8'h00, 8'h00, 0);
        1: set_monitor(1'b1, 1'b0, 8'hFF, 8'h12, 1);
        2: set_monitor(1'b1, 1'b0, 8'hF0, 8'h20, 0);
        3: set_monitor(1'b1, 1'b0, 8'h0F, 8'h01, 1);
        4: set_monitor(1'b1, 1'b0, 8'hFF, 8'h33, 0);
        5: set_monitor(1'b1, 1'b0, 8'h00, 8'hFF, 0);
        default: set_monitor(1'b1, 1'b0, 8'(rnd()) & 8'h33, 8'(rnd()), 0);
      endcase
      stream(50);
    end
    // Selector changed under traffic
    for (int i = 0; i < 30; i++) begin
      set_monitor(1'b1, chance(30), 8'(rnd()) & 8'h33, 8'(rnd()), pick(0, 2));
      stream(pick(1, 8));
    end
    wait_drained();
    check(mon_copies > copies_before, "records copied by trigger type");
    check(mon_unmatched > 0 && mon_matches > 0, "records both matched and not matched");
    $display("lrb_record_tb: %0d matched, %0d not matched, %0d copies, %0d skips", mon_matches,
             mon_unmatched, mon_copies, mon_skips);
  endtask

  task automatic test_mon_errors();
    ttype_mode = 1;
    for (int round = 0; round < 6; round++) begin
      random_backpressure();
      p_mon_ready = pick(50, 100);
      p_err = (round % 2 == 0) ? 2 : 20;
      p_tout = (round < 3) ? 5 : 30;
      bcid_mode = (round % 3 == 0) ? 2 : 1;
      set_monitor(1'b1, 1'b1, 8'hFF, 8'h33, 0);
      stream(50, (round % 2 == 0) ? pick(1, 2) : 0);
    end
    // Errors or a trigger type
    p_err = 5;
    set_monitor(1'b1, 1'b1, 8'hF0, 8'h10, 0);
    stream(60, 1);
    // Without ERRORS an error record is copied only by its trigger type
    set_monitor(1'b1, 1'b0, 8'hFF, 8'h33, 0);
    stream(40);
    wait_drained();
    check(mon_error_matches > 0, "records copied for their errors alone");
    check(mon_error_unmatched > 0, "error records not copied without ERRORS");
    check(mon_unmatched > 0, "records without errors not copied");
  endtask

  // One copy for each N matching records, first one included
  task automatic test_mon_prescale();
    int values[6] = '{0, 1, 3, 2, 7, 3};
    foreach (values[v]) begin
      int matches_before = mon_matches;
      int copies_before = mon_copies;
      int skips_before = mon_skips;
      int n = (values[v] <= 1) ? 1 : values[v];
      random_backpressure();
      set_monitor(1'b1, 1'b0, 8'h00, 8'h00, values[v]);
      stream(pick(40, 70), pick(1, 3));
      wait_drained();
      check(mon_skips == skips_before, "no skip with the monitor ready");
      check(mon_copies - copies_before == (mon_matches - matches_before + n - 1) / n, $sformatf(
            "prescale %0d: %0d copies of %0d matches",
            values[v],
            mon_copies - copies_before,
            mon_matches - matches_before
            ));
    end
    // A prescale write restarts the count under traffic
    set_monitor(1'b1, 1'b0, 8'h00, 8'h00, 3);
    for (int i = 0; i < 20; i++) begin
      stream(pick(1, 5));
      set_monitor(1'b1, 1'b0, 8'h00, 8'h00, 3);
    end
    wait_drained();
  endtask

  task automatic test_mon_off();
    int copies_before = mon_copies;
    int matches_before = mon_matches;
    p_err  = 60;
    p_tout = 30;
    for (int round = 0; round < 4; round++) begin
      random_backpressure();
      set_monitor(1'b0, 1'b1, 8'h00, 8'h00, round);
      stream(40);
    end
    wait_drained();
    check(mon_copies == copies_before && mon_matches == matches_before, "copies with ENABLE clear");
  endtask

  // The monitor port stalls: records still leave one beat per cycle, copies
  // stop when the FIFO cannot take a whole record, and skips are counted.
  task automatic test_mon_full();
    int skips_before = mon_skips;
    int copies_before = mon_copies;
    int made = 0;
    all_ready();
    p_tout = 0;
    set_monitor(1'b1, 1'b0, 8'h00, 8'h00, 0);
    p_mon_ready = 0;
    repeat (2) @(posedge clk);
    check_gaps = 1'b1;
    while (mon_skips - skips_before < 6) begin
      void'(new_event((made % 3 == 0) ? int'(LINKS) : 0));
      wait_records();
      made++;
      if (made > 400) $fatal(1, "lrb_record_tb: monitor FIFO never filled");
    end
    check_gaps = 1'b0;
    check(mon_copies > copies_before, "copies before the monitor FIFO filled");
    check(!mon_tready_i && mon_tvalid_o, "monitor stalled with a copy waiting");

    // Under load with backpressure
    for (int round = 0; round < 3; round++) begin
      random_backpressure();
      stream(40);
    end
    wait_records();
    check(mon_reserved - mon_popped <= MonDepth, "monitor FIFO within its depth");

    // Release and drain
    p_mon_ready = 70;
    wait_drained();
    check(mon_records_out == mon_copies, "every copy delivered");
    $display("lrb_record_tb: monitor stalled, %0d copies and %0d skips over %0d records",
             mon_copies - copies_before, mon_skips - skips_before, made);
  endtask

  function automatic int mon_copies_queued();
    int count = 0;
    foreach (mon_q[i]) begin
      if (mon_q[i].last) count++;
    end
    return count;
  endfunction

  // Quiesce with a copy open on the monitor port
  task automatic test_mon_quiesce();
    set_monitor(1'b1, 1'b0, 8'h00, 8'h00, 0);
    for (int i = 0; i < 8; i++) begin
      int waited = 0;
      random_backpressure();
      p_mon_ready = pick(5, 30);
      p_notice = 10;
      // Another copy waits behind the open one
      while (!(mon_open && in_record && pending_q.size() > 0 && mon_copies_queued() >= 2)) begin
        @(posedge clk);
        if (live < Ring / 2 && pending_q.size() < 4) void'(new_event(0));
        waited++;
        if (waited > 50000) $fatal(1, "lrb_record_tb: no copy in flight to quiesce");
      end
      #1 quiesce_i = 1'b1;
      @(posedge clk);
      waited = 0;
      while (!quiet_o) begin
        @(posedge clk);
        waited++;
        if (waited > 20000) $fatal(1, "lrb_record_tb: quiet never asserted");
      end
      check(!mon_open && !mon_in_packet, "quiet before the copy reached TLAST");
      check(!in_packet && !rec_tvalid_o, "quiet before the record ended");
      repeat (100) begin
        @(posedge clk);
        check(!mon_tvalid_o && !rec_tvalid_o && quiet_o, "output moved under quiesce");
      end
      if (i % 2 == 1) begin
        reset_dut();
        #1 quiesce_i = 1'b0;
        set_monitor(1'b1, 1'b0, 8'h00, 8'h00, 0);
      end else begin
        #1 quiesce_i = 1'b0;
      end
      p_notice = 0;
      wait_drained();
    end
  endtask

  function automatic void defaults();
    all_ready();
    p_notice = 0;
    p_tout = 10;
    bcid_mode = 0;
    check_gaps = 1'b0;
    latency_armed = 1'b0;
    p_err = 30;
    ttype_mode = 0;
    p_mon_ready = 100;
    mon_sel_i = '0;
  endfunction

  function automatic void split(input string list, ref string parts[$]);
    string part = "";
    parts.delete();
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        parts.push_back(part);
        part = "";
      end else begin
        part = {part, string'(list[i])};
      end
    end
    parts.push_back(part);
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string name;
    string test;
    string scenarios[$];
    int unsigned seed;

    if (!$value$plusargs("LRB_TEST=%s", name)) name = "record";
    if (!$value$plusargs("test=%s", test)) test = name;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = seed * 32'h9E37_79B9 + 1;
    end else begin
      rng_state = $urandom() | 1;
    end

    debug = $test$plusargs("debug");
    quiesce_i = 1'b0;
    mon_tready_i = 1'b1;
    mon_sel_i = '0;
    epoch_i = EPOCH_W'(rnd());
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    // Scenarios run in the order listed, each from its own reset
    split(test, scenarios);
    foreach (scenarios[i]) begin
      if (i > 0) begin
        reset_dut();
      end
      defaults();
      $display("lrb_record_tb: scenario %s", scenarios[i]);
      case (scenarios[i])
        "record_single":       test_single();
        "record_majority":     test_majority();
        "record_random":       test_random(1200);
        "record_notice":       test_notice();
        "record_quiesce":      test_quiesce();
        "record_reset":        test_reset();
        "record_latency":      test_latency();
        "record_mon_select":   test_mon_select();
        "record_mon_errors":   test_mon_errors();
        "record_mon_prescale": test_mon_prescale();
        "record_mon_off":      test_mon_off();
        "record_mon_full":     test_mon_full();
        "record_mon_quiesce":  test_mon_quiesce();
        default:               $fatal(1, "lrb_record_tb: unknown scenario %s", scenarios[i]);
      endcase
    end

    check(records_out > 0, "records seen");
    if (errors == 0) begin
      $display("lrb_record_tb: %0d records, %0d notices", records_out, notices_out);
      $display(
          "lrb_record_tb: %0d reports, %0d with TOUT, %0d with BCMM, up to %0d cycles after the record event",
          rpt_seen, rpt_tout, rpt_bcmm, rpt_delay_max);
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, checks, errors);
    end
    $finish;
  end

endmodule

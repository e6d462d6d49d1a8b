// ============================================================================
// link_rx_tb_pkg.sv
// Fragment builder and reference model for the link receiver
// ============================================================================

package link_rx_tb_pkg;

  import lrb_pkg::*;

  typedef struct {
    logic [WORD_W-1:0] data;
    logic              ctrl;
  } link_word_t;

  typedef struct {
    logic [WORD_W-1:0] data;
    logic              ctrl;
    logic              enable;
    int                cycle;
  } seen_word_t;

  typedef struct {
    rx_entry_t entry;
    int        end_cycle;
  } expect_t;

  typedef struct {
    rx_evt_t           evt;
    logic [L1ID_W-1:0] l1id;
    int                cycle;
  } rpt_expect_t;

  typedef enum int {
    DROPS_NONE,
    DROPS_PREDICT,
    DROPS_ACCEPT
  } drop_mode_e;

  // The model follows the receive rules of the interface specification,
  // sections 4.2 and 4.3. FIFO capacity is counted in entries of four words,
  // and a fragment's first stored word also reserves its tail entry.
  class link_rx_env;

    string                   label;
    int                      entries;
    int                      latency_budget;
    int                      cycle               = 0;
    int                      checks              = 0;
    int                      errors              = 0;
    rx_cfg_t                 cfg;
    logic       [WORD_W-1:0] src_id;
    drop_mode_e              drop_mode           = DROPS_NONE;
    chip_t                   chip                = CHIP_SINGLE;
    int                      slots               = 1;
    link_word_t              send_q         [$];

    function new(input string label, input int entries, input int latency_budget);
      this.label = label;
      this.entries = entries;
      this.latency_budget = latency_budget;
    endfunction

    // Model
    seen_word_t               seen_q           [$];
    expect_t                  expect_q         [$];
    rx_entry_t                got_q            [$];
    int                       got_cycle_q      [$];
    bit                       m_in_frag             = 1'b0;
    bit                       m_mark                = 1'b0;
    int                       m_received            = 0;
    logic        [WORD_W-1:0] m_stored         [$];
    rx_check_t                m_check;
    int                       m_entries_done        = 0;
    bit                       xoff_expect           = 1'b0;
    bit                       xoff_expect_valid     = 1'b0;

    // Error-log reports: the L1ID of the last stored header, whether the
    // current garbage run has been reported, and the reports due
    logic        [L1ID_W-1:0] m_last_header         = '0;
    bit                       m_run_reported        = 1'b0;
    rpt_expect_t              rpt_q            [$];
    int                       rpt_latency           = 0;
    int                       n_rpt                 = 0;
    int                       n_rpt_delay_max       = -1;

    // Totals
    int                       n_frags               = 0;
    int                       n_tails               = 0;
    int                       n_short               = 0;
    int                       n_garbage             = 0;
    int                       n_drops               = 0;
    int                       n_readback            = 0;
    int                       n_xoff_cycles         = 0;
    int                       lat_max               = 0;
    int                       lat_min               = 1000;
    int                       lat_count             = 0;
    int                       lat_hist         [8];
    bit                       measure_latency       = 1'b0;

    function void check(input bit ok, input string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("link_rx %s cycle %0d: %s", label, cycle, what);
      end
    endfunction

    // ==========================================================================
    // Fragment building
    // ==========================================================================

    function logic [WORD_W-1:0] rnd32();
      return {$urandom(), $urandom()} >> $urandom_range(32, 0);
    endfunction

    function void push_word(input logic [WORD_W-1:0] data, input logic ctrl);
      link_word_t w;
      w.data = data;
      w.ctrl = ctrl;
      send_q.push_back(w);
    endfunction

    function void push_start();
      push_word(cfg.start_word, 1'b1);
    endfunction

    function void push_end();
      push_word(cfg.end_word, 1'b1);
    endfunction

    // Stored words of a well-formed fragment
    function void build_words(output logic [WORD_W-1:0] words[$], input int data_count,
                              input int status_count, input bit data_first,
                              input logic [L1ID_W-1:0] l1id);
      logic [WORD_W-1:0] data  [$];
      logic [WORD_W-1:0] status[$];
      words = {};
      words.push_back(cfg.hdr_marker);
      words.push_back(cfg.hdr_size);
      words.push_back(cfg.fmt_version);
      words.push_back(src_id);
      words.push_back(l1id);
      words.push_back(rnd32());
      words.push_back(rnd32());
      words.push_back(rnd32());
      for (int i = 0; i < data_count; i++) begin
        data.push_back(rnd32());
      end
      // Data words may carry the control values without the control flag.
      if (data_count > 0 && $urandom_range(3, 0) == 0) begin
        data[$urandom_range(data_count-1, 0)] = $urandom_range(1, 0) ? cfg.start_word :
            cfg.end_word;
      end
      for (int i = 0; i < status_count; i++) begin
        status.push_back(rnd32());
      end
      if (data_first) begin
        foreach (data[i]) words.push_back(data[i]);
        foreach (status[i]) words.push_back(status[i]);
      end else begin
        foreach (status[i]) words.push_back(status[i]);
        foreach (data[i]) words.push_back(data[i]);
      end
      words.push_back(WORD_W'(status_count));
      words.push_back(WORD_W'(data_count));
      // Only bit 0 of the flag word counts.
      words.push_back({rnd32() & 32'hFFFF_FFFE} | WORD_W'(data_first));
    endfunction

    function void send_words(input logic [WORD_W-1:0] words[$], input bit with_end);
      push_start();
      foreach (words[i]) push_word(words[i], 1'b0);
      if (with_end) begin
        push_end();
      end
    endfunction

    function void send_good(input int data_count, input int status_count, input bit data_first);
      logic [WORD_W-1:0] words[$];
      build_words(words, data_count, status_count, data_first, rnd32());
      send_words(words, 1'b1);
    endfunction

    function void send_random_good();
      int total = $urandom_range(50, 0);
      int status_count = $urandom_range(total, 0);
      send_good(total - status_count, status_count, $urandom_range(1, 0));
    endfunction

    // Damage kinds used by the random mix
    function void send_damaged(input int kind);
      logic [WORD_W-1:0] words[$];
      int total = $urandom_range(50, 0);
      int status_count = $urandom_range(total, 0);
      build_words(words, total - status_count, status_count, $urandom_range(1, 0), rnd32());
      case (kind)
        0, 1, 2, 3: begin
          words[kind] = words[kind] ^ (32'h1 << $urandom_range(31, 0));
          send_words(words, 1'b1);
        end
        4: begin
          // Count error
          words[words.size()-2] = words[words.size()-2] + WORD_W'($urandom_range(3, 1));
          send_words(words, 1'b1);
        end
        5: begin
          // Oversize
          while (words.size() < 62 + $urandom_range(
              6, 0
          )) begin
            words.push_back(rnd32());
          end
          send_words(words, 1'b1);
        end
        6: begin
          // End word missing, cut by the next start word
          send_words(words, 1'b0);
        end
        7: begin
          // Early end
          words = words[0:$urandom_range(words.size()-1, 0)];
          send_words(words, 1'b1);
        end
        8: begin
          // Garbage between fragments
          repeat ($urandom_range(
              4, 1
          )) begin
            if ($urandom_range(3, 0) == 0) begin
              push_word($urandom_range(1, 0) ? cfg.end_word : rnd32(), 1'b1);
            end else begin
              push_word(rnd32(), 1'b0);
            end
          end
          send_words(words, 1'b1);
        end
        9: begin
          // Short
          words = words[0:$urandom_range(4, 0)];
          if ($urandom_range(3, 0) == 0) begin
            words = {};
          end
          send_words(words, 1'b1);
        end
        10: begin
          // Foreign control word stored inside a fragment
          words.insert($urandom_range(words.size() - 1, 8), 32'h1234_5678);
          send_words(words, 1'b1);
        end
        default: begin
          send_words(words, 1'b1);
        end
      endcase
    endfunction

    // ==========================================================================
    // Reference model
    // ==========================================================================

    function int entry_count(input int words);
      return (words + 3) / 4;
    endfunction

    // Entries held now: finished fragments, the open one and its tail
    function int model_held();
      int held = m_entries_done;
      if (m_in_frag && m_stored.size() > 0) begin
        held += entry_count(m_stored.size()) + 1;
      end
      return held;
    endfunction

    // Free entries below which XOFF is raised. Margins above 245 act as 245,
    // and the threshold never passes the FIFO less three entries (one entry
    // in the formal build).
    function int xoff_threshold();
      int margin = (cfg.skid_margin > 245) ? 245 : int'(cfg.skid_margin);
      int cap = (entries > 4) ? entries - 3 : 1;
      if (margin == 0) begin
        return 0;
      end
      return (margin / 2 + 3 > cap) ? cap : margin / 2 + 3;
    endfunction

    function void model_begin();
      m_in_frag       = 1'b1;
      m_received      = 0;
      m_stored        = {};
      m_check         = '0;
      m_check.garbage = m_mark;
      m_mark          = 1'b0;
      m_run_reported  = 1'b0;
    endfunction

    // Ownership by the divide of the simulator
    function own_t own_of(input logic [L1ID_W-1:0] l1id);
      own_t want = '0;
      want.rem   = CHIP_INDEX_W'(l1id % L1ID_W'(chip.count));
      want.slot  = SLOT_W'((l1id / L1ID_W'(chip.count)) % L1ID_W'(slots));
      want.owner = (want.rem == chip.index);
      return want;
    endfunction

    // Returns 1 if the fragment was short.
    function bit model_finish(input bit truncated, input int end_cycle);
      int                    n = m_stored.size();
      rx_tail_t              tail;
      expect_t               item;
      logic     [WORD_W-1:0] s_word;
      logic     [WORD_W-1:0] d_word;
      bit                    count_ok;
      bit                    extract;
      own_t                  own;
      int                    d;
      int                    s;
      m_in_frag = 1'b0;
      if (n < int'(FRAG_MIN_STORED)) begin
        return 1'b1;
      end

      // First entry with L1ID and BCID
      item.end_cycle = -1;
      item.entry = '0;
      item.entry.first = 1'b1;
      item.entry.nwords = 3'd4;
      item.entry.l1id = m_stored[4];
      item.entry.bcid = (n > 5) ? m_stored[5][BCID_W-1:0] : '0;
      for (int i = 0; i < 4; i++) begin
        item.entry.payload[32*i+:32] = m_stored[i];
      end
      expect_q.push_back(item);

      // Data entries and the tail carry the ownership of the L1ID
      own = own_of(m_stored[4]);
      for (int base = 4; base < n; base += 4) begin
        item.entry = '0;
        item.entry.own = own;
        item.entry.nwords = 3'((n - base) < 4 ? (n - base) : 4);
        for (int i = 0; i < 4 && base + i < n; i++) begin
          item.entry.payload[32*i+:32] = m_stored[base+i];
        end
        expect_q.push_back(item);
      end

      // Tail
      tail = '0;
      tail.check = m_check;
      tail.check.truncated = truncated;
      tail.check.marker_err = (m_stored[0] !== cfg.hdr_marker);
      tail.check.size_err = (m_stored[1] !== cfg.hdr_size);
      tail.check.version_err = (m_stored[2] !== cfg.fmt_version);
      tail.check.src_id_err = (m_stored[3] !== src_id);
      count_ok = 1'b0;
      if (n >= 11) begin
        s_word = m_stored[n-3];
        d_word = m_stored[n-2];
        if (s_word < 64 && d_word < 64) begin
          s = int'(s_word);
          d = int'(d_word);
          count_ok = (n == 8 + d + s + 3);
        end
      end
      tail.check.count_err = !count_ok;
      extract = count_ok && !truncated && !m_check.oversize;
      tail.words = WCNT_W'(n);
      tail.ttype = (n > 6) ? m_stored[6][TTYPE_W-1:0] : '0;
      if (extract) begin
        tail.status_count = WCNT_W'(s);
        tail.data_count   = WCNT_W'(d);
        tail.data_first   = m_stored[n-1][0];
        if (tail.data_first && s > 0) begin
          n_readback++;
        end
        if (s >= 1) begin
          tail.status0 = tail.data_first ? m_stored[8+d] : m_stored[8];
        end
        if (s >= 2) begin
          tail.status1 = tail.data_first ? m_stored[9+d] : m_stored[9];
        end
      end
      item.entry = '0;
      item.entry.tail = 1'b1;
      item.entry.own = own;
      item.entry.payload = BEAT_W'(tail);
      item.end_cycle = end_cycle;
      expect_q.push_back(item);
      m_entries_done += entry_count(n) + 1;
      n_frags++;
      return 1'b0;
    endfunction

    // One link word, in order, with the DUT's drop report for it
    function void model_word(input seen_word_t w, input bit dropped, input bit garbage_seen,
                             input bit short_seen);
      bit is_start = w.ctrl && (w.data == cfg.start_word);
      bit is_end = w.ctrl && !is_start && (w.data == cfg.end_word);
      bit garbage = 1'b0;
      bit short_frag = 1'b0;
      bit drop_ok = 1'b0;
      bit drop_expect = 1'b0;
      bit first_drop = 1'b0;
      rpt_expect_t rpt;
      int need;
      if (!m_in_frag) begin
        if (w.enable) begin
          if (is_start) begin
            model_begin();
          end else begin
            garbage = 1'b1;
            m_mark  = 1'b1;
          end
        end
      end else if (is_start) begin
        short_frag = model_finish(1'b1, w.cycle);
        if (w.enable) begin
          model_begin();
        end
      end else if (is_end) begin
        short_frag = model_finish(1'b0, w.cycle);
      end else if (m_received >= int'(FRAG_MAX_STORED)) begin
        m_check.oversize = 1'b1;
      end else begin
        m_received++;
        need = (m_stored.size() == 0) ? 2 : ((m_stored.size() % 4 == 0) ? 1 : 0);
        drop_expect = (model_held() + need > entries);
        drop_ok = 1'b1;
        if (drop_mode == DROPS_PREDICT) begin
          check(dropped == drop_expect, $sformatf(
                "word %h: drop %0b, model expects %0b with %0d entries held",
                w.data,
                dropped,
                drop_expect,
                model_held()
                ));
        end
        if (dropped) begin
          first_drop = !m_check.fifo_ovf;
          m_check.fifo_ovf = 1'b1;
        end else begin
          m_stored.push_back(w.data);
        end
      end

      if (dropped) begin
        n_drops++;
        check(drop_mode != DROPS_NONE, $sformatf("word %h dropped with the FIFO not full", w.data));
        check(drop_ok, $sformatf("drop reported for word %h that is not a stored word", w.data));
      end
      check(garbage_seen == garbage, $sformatf(
            "garbage pulse %0b for word %h, model %0b", garbage_seen, w.data, garbage));
      check(short_seen == short_frag, $sformatf(
            "short-drop pulse %0b at word %h, model %0b", short_seen, w.data, short_frag));
      n_garbage += int'(garbage);
      n_short += int'(short_frag);

      // Report of the word, with the header stored before it
      rpt.evt = '0;
      rpt.evt.garbage = garbage && !m_run_reported;
      rpt.evt.short_drop = short_frag;
      rpt.evt.fifo_ovf = first_drop;
      rpt.l1id = m_last_header;
      rpt.cycle = w.cycle;
      if (rpt.evt != '0) begin
        rpt_q.push_back(rpt);
      end
      m_run_reported |= garbage;
      if (!dropped && m_in_frag && m_stored.size() == 5 && drop_ok) begin
        m_last_header = m_stored[4];
      end

      if (drop_mode == DROPS_PREDICT) begin
        xoff_expect = (entries - model_held() < xoff_threshold());
        xoff_expect_valid = 1'b1;
      end
    endfunction

    // Reports from the receiver, in word order, each within rpt_latency
    // cycles of its word
    function void compare_report(input rx_rpt_t got);
      rpt_expect_t want;
      if (got.evt != '0) begin
        n_rpt++;
        if (rpt_q.size() == 0) begin
          check(1'b0, $sformatf("report %p with none expected", got));
        end else begin
          want = rpt_q.pop_front();
          check(got.evt == want.evt && got.l1id == want.l1id, $sformatf(
                "report garbage %0b short %0b FIFO full %0b L1ID %h, model %0b %0b %0b %h",
                got.evt.garbage,
                got.evt.short_drop,
                got.evt.fifo_ovf,
                got.l1id,
                want.evt.garbage,
                want.evt.short_drop,
                want.evt.fifo_ovf,
                want.l1id
                ));
          if (cycle - want.cycle > n_rpt_delay_max) n_rpt_delay_max = cycle - want.cycle;
        end
      end
      if (rpt_q.size() > 0) begin
        check(cycle - rpt_q[0].cycle <= rpt_latency, $sformatf(
              "report of the word of cycle %0d missing", rpt_q[0].cycle));
      end
    endfunction

    function string entry_text(input rx_entry_t e);
      return $sformatf(
          "tail %0b first %0b nwords %0d l1id %h bcid %h payload %h",
          e.tail,
          e.first,
          e.nwords,
          e.l1id,
          e.bcid,
          e.payload
      );
    endfunction

    function void compare_entries();
      expect_t   want;
      rx_entry_t got;
      int        got_at;
      while (expect_q.size() > 0 && got_q.size() > 0) begin
        want = expect_q.pop_front();
        got = got_q.pop_front();
        got_at = got_cycle_q.pop_front();
        check(got === want.entry, $sformatf(
              "entry\n  got  %s\n  want %s", entry_text(got), entry_text(want.entry)));
        if (got.tail) begin
          n_tails++;
          if (measure_latency && want.end_cycle >= 0) begin
            lat_count++;
            lat_max = (got_at - want.end_cycle > lat_max) ? got_at - want.end_cycle : lat_max;
            lat_min = (got_at - want.end_cycle < lat_min) ? got_at - want.end_cycle : lat_min;
            if (got_at - want.end_cycle < 8) begin
              lat_hist[got_at-want.end_cycle]++;
            end
            check(got_at - want.end_cycle <= latency_budget, $sformatf(
                  "tail %0d cycles after the end word, budget %0d",
                  got_at - want.end_cycle,
                  latency_budget
                  ));
          end
        end
      end
    endfunction


    // Fragments of 5, 11 and 13 stored words take 3, 4 and 5 entries.
    function void send_entries(input int entries);
      logic [WORD_W-1:0] words[$];
      int left = entries;
      while (left > 8) begin
        send_good(0, 0, 1'b0);
        left -= 4;
      end
      case (left)
        3, 6: send_entries_short(left / 3);
        4: send_good(0, 0, 1'b1);
        5: send_good(1, 1, 1'b1);
        7: begin
          send_entries_short(1);
          send_good(0, 0, 1'b0);
        end
        8: begin
          send_good(0, 0, 1'b1);
          send_good(0, 0, 1'b0);
        end
        default: ;
      endcase
    endfunction

    function void send_entries_short(input int count);
      logic [WORD_W-1:0] words[$];
      repeat (count) begin
        build_words(words, 0, 0, 1'b0, rnd32());
        words = words[0:4];
        send_words(words, 1'b1);
      end
    endfunction

  endclass

endpackage

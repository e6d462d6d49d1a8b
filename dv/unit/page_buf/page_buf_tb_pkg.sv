// ============================================================================
// page_buf_tb_pkg.sv
// Fragment stream and page contents model for the page store
// ============================================================================

package page_buf_tb_pkg;

  import lrb_pkg::*;

  localparam int MaxLinks = 16;

  // One fragment as the receiver hands it over, and what became of it
  class frag_rec;
    int                    link;
    logic     [L1ID_W-1:0] l1id;
    logic     [BCID_W-1:0] bcid;
    own_t                  own;
    rx_tail_t              tail;
    int                    words;
    logic     [BEAT_W-1:0] beats       [$];
    int                    tail_cycle       = -1;
    int                    commit_cycle     = -1;
    // From the commit
    int                    head;
    int                    pages;
    int                    kept_words;
    bit                    cut;
  endclass

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic              last;
  } read_expect_t;

  class page_buf_env;

    string        label;
    int           links;
    int           pages;
    int           cycle                             = 0;
    int           checks                            = 0;
    int           errors                            = 0;

    // Per-link entries still to present, and fragments awaiting their commit
    rx_entry_t    send_q            [MaxLinks] [$];
    int           avail_q           [MaxLinks] [$];
    frag_rec      pending_q         [MaxLinks] [$];

    // Committed chains that hold pages
    frag_rec      held_q            [       $];
    int           held_pages                        = 0;

    // Commands and beats of the reader
    rd_cmd_t      cmd_q             [       $];
    read_expect_t read_q            [       $];
    chain_t       free_q            [       $];

    // Options
    bit           allow_cut                         = 1'b0;
    bit           status_random                     = 1'b1;
    int           l1id_next                         = 32'h0100_0000;

    // Totals
    int           n_frags                           = 0;
    int           n_commits                         = 0;
    int           n_cut                             = 0;
    int           n_empty                           = 0;
    int           n_read_chains                     = 0;
    int           n_read_beats                      = 0;
    int           n_freed_chains                    = 0;
    int           max_commit_latency                = 0;
    int           last_commit_cycle                 = 0;

    function new(input string label, input int links, input int pages);
      this.label = label;
      this.links = links;
      this.pages = pages;
    endfunction

    function void check(input bit ok, input string what);
      checks++;
      if (!ok) begin
        errors++;
        $error("page_buf %s cycle %0d: %s", label, cycle, what);
      end
    endfunction

    function logic [WORD_W-1:0] rnd32();
      return $urandom();
    endfunction

    // ========================================================================
    // Fragment stream
    // ========================================================================

    // Ownership by the divide of the simulator, as the receiver hands it over
    chip_t chip = CHIP_SINGLE;
    int    slots = 1;

    function own_t own_of(input logic [L1ID_W-1:0] l1id);
      own_t want = '0;
      want.rem   = CHIP_INDEX_W'(l1id % L1ID_W'(chip.count));
      want.slot  = SLOT_W'((l1id / L1ID_W'(chip.count)) % L1ID_W'(slots));
      want.owner = (want.rem == chip.index);
      return want;
    endfunction

    // A fragment of n stored words with a random tail
    function frag_rec add_fragment(input int link, input int n, input logic [L1ID_W-1:0] l1id);
      frag_rec f = new();
      rx_entry_t e;
      logic [WORD_W-1:0] words[$];
      f.link  = link;
      f.l1id  = l1id;
      f.bcid  = BCID_W'($urandom());
      f.own   = own_of(l1id);
      f.words = n;
      for (int i = 0; i < n; i++) begin
        words.push_back(rnd32());
      end
      for (int base = 0; base < n; base += 4) begin
        e = '0;
        e.first = (base == 0);
        e.nwords = 3'((n - base) < 4 ? (n - base) : 4);
        for (int i = 0; i < 4 && base + i < n; i++) begin
          e.payload[32*i+:32] = words[base+i];
        end
        // Unused words of a last beat must come back exactly as written.
        if ($urandom_range(3, 0) == 0) begin
          for (int i = int'(e.nwords); i < 4; i++) begin
            e.payload[32*i+:32] = rnd32();
          end
        end
        if (e.first) begin
          e.l1id = l1id;
          e.bcid = f.bcid;
        end else begin
          e.own = f.own;
        end
        f.beats.push_back(e.payload);
        send_q[link].push_back(e);
        avail_q[link].push_back(0);
      end
      f.tail = '0;
      f.tail.words = WCNT_W'(n);
      f.tail.ttype = TTYPE_W'($urandom());
      f.tail.data_count = WCNT_W'($urandom());
      if (status_random) begin
        f.tail.status_count = WCNT_W'($urandom());
        f.tail.data_first = $urandom_range(1, 0);
        f.tail.status0 = ($urandom_range(3, 0) == 0) ? rnd32() : (rnd32() & 32'hFFFF_FFE0);
        f.tail.status1 = rnd32();
        if ($urandom_range(3, 0) == 0) begin
          f.tail.check = rx_check_t'(1 << $urandom_range($bits(rx_check_t) - 1, 0));
        end
      end
      e = '0;
      e.tail = 1'b1;
      e.own = f.own;
      e.payload = BEAT_W'(f.tail);
      send_q[link].push_back(e);
      avail_q[link].push_back(0);
      pending_q[link].push_back(f);
      n_frags++;
      return f;
    endfunction

    // Entries of the link's last fragment appear as a receiver would hand
    // them over for a start word at cycle base and one word per cycle: a
    // beat two cycles after its last word, the first beat once word 5 is in,
    // and the tail three cycles after the end word.
    function void set_timing(input int link, input int base, input int n);
      int entries = (n + 3) / 4 + 1;
      int first = avail_q[link].size() - entries;
      for (int j = 0; j < entries - 1; j++) begin
        int last_word = (j == 0) ? 5 : ((4 * j + 3 < n) ? 4 * j + 3 : n - 1);
        avail_q[link][first+j] = base + 1 + last_word + 2;
      end
      avail_q[link][first+entries-1] = base + 1 + n + 3;
    endfunction

    function void add_random(input int link, input int min_words, input int max_words);
      frag_rec f = add_fragment(link, $urandom_range(max_words, min_words), l1id_next);
      l1id_next++;
    endfunction

    // ========================================================================
    // Commit check
    // ========================================================================

    function int beats_of(input int words);
      return (words + 3) / 4;
    endfunction

    function int pages_of(input int words);
      return (beats_of(words) + 3) / 4;
    endfunction

    function string commit_text(input frag_commit_t c);
      return $sformatf(
          "link %0d l1id %h bcid %h ttype %h head %0d pages %0d words %0d status %0d df %0b err %b check %b",
          c.link,
          c.l1id,
          c.bcid,
          c.ttype,
          c.head,
          c.pages,
          c.words,
          c.status_count,
          c.data_first,
          c.err,
          c.check
      );
    endfunction

    function void on_commit(input frag_commit_t c);
      frag_rec         f;
      err_sum_t        want_err;
      logic     [31:0] s0;
      logic     [31:0] s1;
      int              link = int'(c.link);
      check(link < links, $sformatf("commit for link %0d", link));
      if (link >= links) return;
      check(pending_q[link].size() > 0, $sformatf("commit with nothing pending: %s", commit_text(c)
            ));
      if (pending_q[link].size() == 0) return;
      f = pending_q[link].pop_front();
      f.commit_cycle = cycle;
      n_commits++;
      last_commit_cycle = cycle;
      if (f.tail_cycle >= 0 && cycle - f.tail_cycle > max_commit_latency) begin
        max_commit_latency = cycle - f.tail_cycle;
      end

      // Pages never run short outside the exhaustion tests.
      f.cut = (int'(c.words) != f.words);
      f.kept_words = int'(c.words);
      f.pages = int'(c.pages);
      f.head = int'(c.head);
      if (f.cut) begin
        n_cut++;
        check(allow_cut, $sformatf("fragment cut with pages to spare: %s", commit_text(c)));
        check(int'(c.words) < f.words && int'(c.words) == 16 * int'(c.pages), $sformatf(
              "cut fragment of %0d words committed as %s", f.words, commit_text(c)));
      end else begin
        check(int'(c.pages) == pages_of(f.words), $sformatf(
              "fragment of %0d words committed as %s", f.words, commit_text(c)));
      end
      if (c.pages == 0) begin
        n_empty++;
      end
      check(c.pages == 0 || int'(c.head) < pages, $sformatf(
            "head past the store: %s", commit_text(c)));

      // Header fields and checks
      check(
          c.l1id == f.l1id && c.bcid == f.bcid && c.ttype == f.tail.ttype &&
            c.check == f.tail.check && c.own == f.own,
          $sformatf(
          "fields of %s, expected l1id %h bcid %h ttype %h check %b",
          commit_text(
              c
          ),
          f.l1id,
          f.bcid,
          f.tail.ttype,
          f.tail.check
          ));

      // Status words are dropped with a cut.
      s0 = f.cut ? '0 : f.tail.status0;
      s1 = f.cut ? '0 : f.tail.status1;
      want_err = '0;
      want_err.bcmm = s0[0];
      want_err.evmm = s0[1];
      want_err.tout = s0[2];
      want_err.idte = s0[3] | f.tail.check.marker_err | f.tail.check.size_err |
          f.tail.check.version_err | f.tail.check.src_id_err | f.tail.check.count_err |
          f.tail.check.truncated | f.tail.check.garbage;
      want_err.dofl = s0[4] | f.tail.check.oversize | f.tail.check.fifo_ovf | f.cut;
      want_err.lrs = s1[1];
      check(c.err == want_err, $sformatf("err %b, expected %b: %s", c.err, want_err, commit_text(c)
            ));
      check(
          c.status_count == (f.cut ? '0 : f.tail.status_count) &&
            c.data_first == (f.cut ? 1'b0 : f.tail.data_first),
          $sformatf(
          "status count and order of %s, expected %0d %0b",
          commit_text(
              c
          ),
          f.tail.status_count,
          f.tail.data_first
          ));
      held_q.push_back(f);
      held_pages += f.pages;
    endfunction

    // ========================================================================
    // Chain read and free
    // ========================================================================

    function void read_chain(input frag_rec f);
      rd_cmd_t cmd;
      int      beats = beats_of(f.kept_words);
      held_pages -= f.pages;
      if (beats == 0) begin
        return;
      end
      cmd.head  = PAGE_W'(f.head);
      cmd.beats = FRAG_BEATS_W'(beats);
      cmd_q.push_back(cmd);
      for (int i = 0; i < beats; i++) begin
        read_expect_t r;
        r.data = f.beats[i];
        r.last = (i == beats - 1);
        read_q.push_back(r);
      end
      n_read_chains++;
      n_read_beats += beats;
    endfunction

    function void free_chain(input frag_rec f);
      chain_t c;
      held_pages -= f.pages;
      c.head  = PAGE_W'(f.head);
      c.pages = FRAG_PAGES_W'(f.pages);
      free_q.push_back(c);
      n_freed_chains++;
    endfunction

    // Read back or free every held chain, in a random order.
    function void release_all(input int read_percent);
      held_q.shuffle();
      while (held_q.size() > 0) begin
        frag_rec f = held_q.pop_front();
        if ($urandom_range(99, 0) < read_percent) begin
          read_chain(f);
        end else begin
          free_chain(f);
        end
      end
    endfunction

    function void release_some(input int count, input int read_percent);
      held_q.shuffle();
      repeat (count) begin
        if (held_q.size() > 0) begin
          frag_rec f = held_q.pop_front();
          if ($urandom_range(99, 0) < read_percent) begin
            read_chain(f);
          end else begin
            free_chain(f);
          end
        end
      end
    endfunction

    function void on_beat(input rd_beat_t b);
      read_expect_t r;
      check(read_q.size() > 0, "read beat with none expected");
      if (read_q.size() == 0) return;
      r = read_q.pop_front();
      check(b.data === r.data && b.last === r.last, $sformatf(
            "read beat %h last %0b, expected %h last %0b", b.data, b.last, r.data, r.last));
    endfunction

    function int pending_total();
      int total = 0;
      for (int k = 0; k < links; k++) begin
        total += send_q[k].size() + pending_q[k].size();
      end
      return total;
    endfunction

  endclass

endpackage

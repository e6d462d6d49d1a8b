// ============================================================================
// lrb_link_bfm.sv
// Level-1 link source with XOFF reaction and damage
// ============================================================================

module lrb_link_bfm
  import lrb_pkg::*;
  import lrb_frag_pkg::*;
#(
    parameter int unsigned LINK = 0
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [WORD_W-1:0] data_o,
    output logic              ctrl_o,
    output logic              valid_o,
    input  logic              xoff_i
);

  localparam int unsigned HISTORY = 32;

  // ==========================================================================
  // Settings and statistics
  // ==========================================================================

  int unsigned                   xoff_delay = 4;

  // Words the source may still present after the first cycle of each XOFF
  // run, or -1 to react by xoff_delay instead
  int                            xoff_words = -1;
  logic            [ WORD_W-1:0] start_word = RST_START_WORD;
  logic            [ WORD_W-1:0] end_word = RST_END_WORD;

  longint unsigned               cycles = 0;
  longint unsigned               xoff_cycles = 0;
  longint unsigned               words_sent = 0;
  longint unsigned               frags_sent = 0;
  longint unsigned               frags_silenced = 0;
  longint unsigned               late_words = 0;
  longint unsigned               silent_until = 0;

  // Claims on the next edge by put_word, compared by time stamp so the
  // release of a finished send does not depend on the order in which
  // processes wake at one edge
  bit                            word_waiting = 1'b0;
  realtime                       wait_since = 0.0;
  realtime                       driven_at = -1.0;

  logic            [HISTORY-1:0] xoff_history = '0;

  // Budget of the current XOFF run: XOFF in the last cycle, the words
  // presented since the first cycle of the run with that cycle's word
  // excluded, and whether the budget is spent
  logic                          xoff_last = 1'b0;
  int unsigned                   run_words = 0;
  int unsigned                   xoff_runs = 0;
  int unsigned                   run_words_max = 0;
  bit                            budget_spent = 1'b0;

  initial begin
    data_o  = '0;
    ctrl_o  = 1'b0;
    valid_o = 1'b0;
  end

  // ==========================================================================
  // XOFF sampling
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycles <= cycles + 1;
      if (xoff_i === 1'b1) xoff_cycles <= xoff_cycles + 1;
      xoff_history <= {xoff_history[HISTORY-2:0], xoff_i === 1'b1};
    end else begin
      xoff_history <= '0;
    end
  end

  // Counted mid-cycle, where XOFF and the word of the cycle are stable, so
  // the edge that drives the next word reads a settled budget
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      xoff_last    = 1'b0;
      run_words    = 0;
      budget_spent = 1'b0;
    end else begin
      if (xoff_i !== 1'b1) begin
        run_words = 0;
      end else if (!xoff_last) begin
        run_words = 0;
        xoff_runs++;
      end else begin
        run_words += int'(valid_o === 1'b1);
      end
      xoff_last = xoff_i === 1'b1;
      if (run_words > run_words_max) run_words_max = run_words;
      budget_spent = xoff_last && xoff_words >= 0 && run_words >= xoff_words;
      if (xoff_words >= 0) begin
        no_word_past_budget_a :
        assert (run_words <= xoff_words)
        else $error("lrb_link_bfm[%0d] word sent past the XOFF word budget", LINK);
      end
    end
  end

  // Called right after an edge: the word driven now is sampled at the next
  // edge, which must come no more than xoff_delay edges after XOFF was seen.
  function automatic bit paused();
    if (xoff_words >= 0) return budget_spent;
    if (xoff_delay == 0) return xoff_i === 1'b1;
    if (xoff_delay >= HISTORY) return xoff_history[HISTORY-2];
    return xoff_history[xoff_delay-1];
  endfunction

  function automatic bit silent();
    return cycles < silent_until;
  endfunction

  // ==========================================================================
  // Word level
  // ==========================================================================

  task automatic idle();
    @(posedge clk_i);
    valid_o <= 1'b0;
    ctrl_o  <= 1'b0;
  endtask

  task automatic put_word(input link_word_t word);
    word_waiting = 1'b1;
    wait_since   = $realtime;
    @(posedge clk_i);
    while (paused()) begin
      valid_o <= 1'b0;
      ctrl_o  <= 1'b0;
      @(posedge clk_i);
    end
    data_o     <= word[WORD_W-1:0];
    ctrl_o     <= word[CTRL_BIT];
    valid_o    <= 1'b1;
    words_sent <= words_sent + 1;
    driven_at    = $realtime;
    word_waiting = 1'b0;
  endtask

  // A put_word owns the current edge if it drove at it, or if it was
  // already waiting before the edge came
  function automatic bit edge_claimed();
    return driven_at == $realtime || (word_waiting && wait_since < $realtime);
  endfunction

  task automatic put_words(input link_word_t words[$]);
    if (silent()) begin
      frags_silenced++;
      return;
    end
    foreach (words[i]) put_word(words[i]);
    idle_release();
    frags_sent++;
  endtask

  // Drops valid at the edge after the last word without holding up the
  // caller, so fragments sent back to back keep the full word rate. A send
  // that starts at that edge drives its first word one edge later, so the
  // end word is released then and is never presented twice.
  task automatic idle_release();
    fork
      begin
        @(posedge clk_i);
        if (!edge_claimed()) begin
          valid_o <= 1'b0;
          ctrl_o  <= 1'b0;
        end
      end
    join_none
  endtask

  // ==========================================================================
  // Public tasks
  // ==========================================================================

  task automatic send(input link_word_t words[$]);
    put_words(words);
  endtask

  task automatic gap(input int unsigned n);
    repeat (n) idle();
  endtask

  // Waits until the link cycle count reaches the given value, then sends
  task automatic send_at(input longint unsigned cycle, input link_word_t words[$]);
    while (cycles < cycle) idle();
    send(words);
  endtask

  // Field 0 marker, 1 size, 2 version, 3 source id, 4 L1ID, 5 BCID. A zero
  // mask picks a random nonzero one.
  task automatic send_bad_header(input link_word_t words[$], input int field,
                                 input logic [WORD_W-1:0] mask = '0);
    logic [WORD_W-1:0] flip;
    int unsigned position;
    flip = mask;
    if (field == 5) begin
      while (flip[BCID_W-1:0] == '0) flip[BCID_W-1:0] = BCID_W'($urandom);
    end else begin
      while (flip == '0) flip = $urandom;
    end
    position = stored_pos(field == 5 ? HDR_POS_BCID : field);
    if (field < 0 || field > 5 || position >= words.size()) begin
      $error("lrb_link_bfm[%0d] send_bad_header: no field %0d", LINK, field);
      return;
    end
    words[position][WORD_W-1:0] ^= flip;
    send(words);
  endtask

  // Keeps the start word and the first keep stored words, then the end word
  task automatic send_truncated(input link_word_t words[$], input int keep);
    link_word_t cut[$];
    cut.push_back(words[0]);
    for (int i = 1; i <= keep && i < words.size() - 1; i++) cut.push_back(words[i]);
    cut.push_back(words[words.size()-1]);
    send(cut);
  endtask

  // Pads the data block so the fragment is 63 + extra words with both
  // control words, and raises the data count to match.
  task automatic send_oversize(input link_word_t words[$], input int extra);
    int unsigned total;
    int unsigned pad;
    int unsigned insert_at;
    link_word_t grown[$];
    logic [WORD_W-1:0] data_count;
    total = FRAG_MAX_WORDS + ((extra < 1) ? 1 : extra);
    pad = (total > words.size()) ? total - words.size() : 0;
    data_count = words[words.size()-3][WORD_W-1:0] + WORD_W'(pad);
    insert_at = stored_pos(FRAG_HDR_WORDS);
    if (!words[words.size()-2][0]) insert_at += int'(words[words.size()-4][WCNT_W-1:0]);
    for (int i = 0; i < words.size(); i++) begin
      if (i == insert_at) repeat (pad) grown.push_back(data_word($urandom));
      if (i == words.size() - 3) grown.push_back(data_word(data_count));
      else grown.push_back(words[i]);
    end
    send(grown);
  endtask

  task automatic send_no_end(input link_word_t words[$]);
    void'(words.pop_back());
    send(words);
  endtask

  // Data or control words, never the start word
  task automatic send_garbage(input int n);
    link_word_t junk[$];
    repeat (n) begin
      link_word_t word;
      word = {($urandom_range(7) == 0), 32'($urandom)};
      if (word[CTRL_BIT] && word[WORD_W-1:0] == start_word) word[0] = ~word[0];
      junk.push_back(word);
    end
    send(junk);
  endtask

  task automatic send_duplicate(input link_word_t words[$]);
    send(words);
    send(words);
  endtask

  // Returns at once. Every send in the next n cycles is discarded, so a
  // stream that keeps calling send leaves the link silent.
  task automatic go_silent(input int unsigned n);
    silent_until = cycles + longint'(n);
  endtask

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A word taken at edge t needs XOFF low at edge t - xoff_delay - 1
  always @(posedge clk_i) begin
    if (rst_ni && valid_o && xoff_words < 0 && xoff_delay < HISTORY - 1) begin
      if (xoff_history[xoff_delay]) late_words <= late_words + 1;
    end
  end

  no_late_word_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(valid_o && xoff_words < 0 && xoff_delay < HISTORY - 1 && xoff_history[xoff_delay]))
  else $error("lrb_link_bfm[%0d] word sent past the XOFF reaction delay", LINK);

  no_x_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o));
`endif

endmodule

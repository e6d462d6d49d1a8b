// ============================================================================
// lrb_sys_behind_tests.svh
// Fragments held behind L at a short TIMEOUT
// ============================================================================

// Trials per TIMEOUT, order and gap. With a step of 5 L1IDs per trial the
// damaged event falls on every chip at N = 2 and N = 3.
localparam int unsigned BEHIND_TRIALS = 6;
localparam int unsigned BEHIND_STEP = 5;
localparam int unsigned BEHIND_DATA = 2;

// Link words of every fragment of these tests: start, header, data, one
// status word, trailer and end
localparam int unsigned BEHIND_LENGTH = FRAG_HDR_WORDS + BEHIND_DATA + 1 + FRAG_TRL_WORDS + 2;

typedef struct {
  int unsigned       timeout;
  bit                first;
  bit                long_gap;
  logic [L1ID_W-1:0] l1id;
  int unsigned       late;
  longint unsigned   delay;
  longint unsigned   gap;
  longint unsigned   follow;
} behind_trial_t;

// Event l1id with link late's copy naming bad, every copy of one length,
// BCID and trigger type. The copy starts at late_at, the other links at
// others_at.
function automatic void behind_event(logic [L1ID_W-1:0] l1id, int unsigned late,
                                     logic [L1ID_W-1:0] bad, longint unsigned others_at,
                                     longint unsigned late_at);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    frag = make_frag(k, l1id, bcid, ttype, BEHIND_DATA, 1);
    if (k == late) begin
      push_job(k, SJ_AT, no_words, late_at);
      push_job(k, SJ_BAD_HEADER, frag.build(), 4, l1id ^ bad);
    end else begin
      push_job(k, SJ_AT, no_words, others_at);
      push_job(k, SJ_SEND, frag.build());
    end
  end
endfunction

// One trial from cycle at. Every link has sent l1id - 1. Link late's copy of
// l1id names an event behind it, delay cycles after the other links or,
// with first set, delay cycles before them. Every link sends l1id + 1 gap
// cycles after the start of the copy, l1id + 2 follow cycles later, then
// l1id + 3 and l1id + 4.
function automatic void behind_send(behind_trial_t trial, logic [L1ID_W-1:0] bad,
                                    inout longint unsigned at);
  longint unsigned late_at;
  longint unsigned next_at;
  late_at = trial.first ? at : at + trial.delay;
  next_at = late_at + trial.gap;

  // The owner of l1id places the copy there with EVMM at once. Within
  // TIMEOUT every other chip places it there too, as foreign, when the
  // link's next fragment shows it damaged. Past TIMEOUT the others have
  // dropped it into WINDOW.
  if (trial.long_gap) board.expect_placed_by_owner(bad, trial.late, trial.l1id);
  else board.expect_placed(bad, trial.late, trial.l1id);
  behind_event(trial.l1id, trial.late, bad, trial.first ? at + trial.delay : at, late_at);
  for (int i = 1; i < BEHIND_STEP; i++) begin
    send_links(trial.l1id + 32'(i), '1, next_at, 0, -1, '0, BEHIND_DATA);
    next_at += (i == 1) ? trial.follow : HOLD_SPACING;
  end
  at = next_at;
endfunction

function automatic string behind_name(behind_trial_t trial);
  return $sformatf(
      "TIMEOUT %0d, link %0d's copy %0d cycles %s, next after %0d and %0d cycles",
      trial.timeout,
      trial.late,
      trial.delay,
      trial.first ? "before" : "after",
      trial.gap,
      trial.follow
  );
endfunction

// The event with the damaged copy leaves once, complete, with EVMM on that
// link alone, and its first beat comes within the latency bound of its
// last end word. The events after it leave complete.
function automatic void behind_judge(behind_trial_t trial, ref longint unsigned worst);
  string what;
  longint unsigned last_end;
  what = behind_name(trial);
  expect_record(trial.l1id, 1'b0, '1, LINKS'(1) << trial.late, what);
  for (int i = 1; i < BEHIND_STEP; i++) begin
    expect_record(trial.l1id + 32'(i), 1'b0, '1, '0, {what, ", event after"});
  end
  if (board.records_of(trial.l1id) != 1) return;
  last_end = 0;
  for (int k = 0; k < LINKS; k++) begin
    if (board.frags[trial.l1id].exists(k) && board.frags[trial.l1id][k].finish > last_end)
      last_end = board.frags[trial.l1id][k].finish;
  end
  if (board.records[trial.l1id][0].first_valid - last_end > worst)
    worst = board.records[trial.l1id][0].first_valid - last_end;
  board.check(board.records[trial.l1id][0].first_valid <= last_end + HOLD_LATENCY, $sformatf(
              "%s: first beat of L1ID 0x%08h %0d cycles after its last end word, bound %0d",
              what,
              trial.l1id,
              board.records[trial.l1id][0].first_valid - last_end,
              HOLD_LATENCY
              ));
endfunction

// ============================================================================
// sys_hold_behind_open
// ============================================================================

// TIMEOUT of half and all of the slot count. Each round of trials takes one
// order of the damaged copy and one gap before the link's next fragment,
// longer than TIMEOUT or inside it. The owner of the damaged event takes
// the copy with EVMM, while every other chip drops it into WINDOW after
// TIMEOUT or places it as foreign at the next fragment. Either way every
// chip's L of that link is l1id + 1 once the next event has been placed.
task automatic test_hold_behind_open();
  longint unsigned at;
  logic [L1ID_W-1:0] l1id;
  int unsigned timeouts[2];
  int unsigned count;
  int unsigned window[CHIPS][LINKS];
  int unsigned evmm[CHIPS][LINKS];
  hold_prologue(HOLD_BASE, at);
  timeouts = '{CFG.slots / 2, CFG.slots};
  l1id = HOLD_BASE + 5;
  count = 0;
  foreach (window[c, k]) begin
    window[c][k] = 0;
    evmm[c][k]   = 0;
  end

  foreach (timeouts[t]) begin
    while (links_busy()) @(posedge clk);
    wait_record(l1id - 1, cycle + 20_000);
    for (int c = 0; c < CHIPS; c++) write_reg(c, SYS_REG_TIMEOUT, 32'(timeouts[t]));
    repeat (2 * CFG.slots) @(posedge clk);

    for (int round = 0; round < 4; round++) begin
      behind_trial_t trial_q[$];
      longint unsigned worst;
      string label;
      at = cycle + 20;
      for (int i = 0; i < BEHIND_TRIALS; i++) begin
        behind_trial_t trial;
        logic [L1ID_W-1:0] bad;
        trial.timeout = timeouts[t];
        trial.first = round[1];
        trial.long_gap = !round[0];
        trial.l1id = l1id;
        trial.late = count % LINKS;
        trial.delay = $urandom_range(timeouts[t] / 8, 2);

        // A short gap puts the next end word between half and three
        // quarters of TIMEOUT after the copy's, so the next fragment is
        // decided well inside the hold
        if (trial.long_gap) trial.gap = 2 * timeouts[t] + HOLD_SPACING / 2;
        else trial.gap = timeouts[t] / 2 + 4 + $urandom_range(timeouts[t] / 8);

        // After a long gap every chip but the owners of l1id and l1id + 1
        // still holds l1id + 1 ahead of its L + 1. A short follow resolves
        // that hold by l1id + 2, a long one by the hold time-out.
        if (i % 2 == 1) trial.follow = BEHIND_LENGTH + timeouts[t] / 4;
        else trial.follow = HOLD_SPACING;
        bad = l1id - 2 - 32'(i % 3);
        behind_send(trial, bad, at);
        trial_q.push_back(trial);

        evmm[owner_of(l1id, CHIPS)][trial.late]++;
        if (trial.long_gap) begin
          for (int c = 0; c < CHIPS; c++) if (c != owner_of(l1id, CHIPS)) window[c][trial.late]++;
        end
        l1id += BEHIND_STEP;
        count++;
      end
      while (links_busy()) @(posedge clk);
      wait_record(l1id - 1, cycle + 20_000);
      repeat (4 * CFG.slots) @(posedge clk);

      worst = 0;
      foreach (trial_q[i]) behind_judge(trial_q[i], worst);
      label = $sformatf("timeout%0d_%s_%s", timeouts[t], round[1] ? "first" : "after",
                        round[0] ? "short" : "long");
      figure({label, "_latency"}, $sformatf("%0d", worst));

      // Counts so far on every chip
      for (int c = 0; c < CHIPS; c++) begin
        for (int k = 0; k < LINKS; k++) begin
          expect_link_counter(c, k, SYS_LC_WINDOW, window[c][k], {label, " WINDOW"});
          expect_link_counter(c, k, SYS_LC_EVMM, evmm[c][k], {label, " EVMM"});
          expect_link_counter(c, k, SYS_LC_LATE, 0, {label, " LATE"});
          expect_link_counter(c, k, SYS_LC_DUP, 0, {label, " DUP"});
        end
      end
    end
  end

  // Complete events again at the longer TIMEOUT
  for (int c = 0; c < CHIPS; c++) write_reg(c, SYS_REG_TIMEOUT, 32'(HOLD_TIMEOUT));
  repeat (2 * CFG.slots) @(posedge clk);
  hold_epilogue(l1id);
  system_checks(1'b1);
endtask

// ============================================================================
// lrb_tb_order_tests.svh
// Order and closure of slots that time out together
// ============================================================================

// ============================================================================
// Common steps
// ============================================================================

// One event on the links of mask, then a gap so that the next event starts
// `spacing` link cycles after this one. A negative size is drawn per link
// from 0 to 2.
function automatic void push_spaced_event(logic [L1ID_W-1:0] l1id, logic [LINKS-1:0] mask,
                                          int unsigned spacing, int data_words = -1);
  logic [ BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    link_word_q_t words;
    int unsigned data;
    int unsigned status;
    if (!mask[k]) continue;
    data   = (data_words >= 0) ? data_words : $urandom_range(2);
    status = (data_words >= 0) ? 0 : $urandom_range(2);
    frag   = new_frag(k, l1id, bcid, ttype, data, status, 1'($urandom));
    words  = frag.build();
    push_job(k, JOB_SEND, words);
    if (spacing > words.size()) push_gap(k, spacing - words.size());
  end
endfunction

// Records from index `from` on: every one timed out without `missing`, and
// their L1IDs run from `first` in steps of one
task automatic check_tout_sequence(string where, int unsigned from, logic [L1ID_W-1:0] first,
                                   int unsigned count, logic [LINKS-1:0] missing);
  int unsigned seen;
  bit reported;
  seen = model.records.size() - from;
  tb_check(seen == count, $sformatf("%s: %0d records, expected %0d", where, seen, count));
  reported = 1'b0;
  for (int unsigned i = 0; i < seen && i < count; i++) begin
    rec_info_t info;
    info = model.records[from+i];
    if (!reported && info.l1id != first + i) begin
      reported = 1'b1;
      model.fail($sformatf(
                 "%s: TOUT record %0d is 0x%08h (left at %0d), expected 0x%08h",
                 where,
                 i,
                 info.l1id,
                 info.cycle,
                 first + i
                 ));
    end
    tb_check(info.tout && info.missing == MAX_LINKS'(missing), $sformatf(
             "%s: record 0x%08h TOUT %0b, missing 0x%04h, expected missing 0x%04h",
             where,
             info.l1id,
             info.tout,
             info.missing,
             missing
             ));
  end
  tb_check(
      model.tout_judged == count, $sformatf(
      "%s: %0d records judged for order and closure, expected %0d", where, model.tout_judged, count
      ));
endtask

// ============================================================================
// top_order_timeout_write
// ============================================================================

localparam int unsigned ORDER_TRIALS = 8;

// Half the slot count of events on every link but link 1, opened 25 cycles
// apart under a long timeout. After a wait of up to 300 cycles TIMEOUT is
// written to 300, so the events are overdue together from the next round's
// reference time, and their records must leave in L1ID order. The wait is
// drawn for each trial, so that the write meets the sweep at several points
// of its round.
task automatic test_order_timeout_write();
  logic [L1ID_W-1:0] first;
  logic [LINKS-1:0] senders;
  int unsigned count;
  int unsigned records_before;
  int unsigned wait_cycles;
  longint unsigned written;
  string where;

  reset_block();
  calibrate_time();
  enable_nodes(4, 64);
  u_farm.latency_mean = 0;
  u_farm.latency_dist = LAT_FIXED;
  model.tout_order = 1'b1;
  count = CFG.slots / 2;
  senders = ALL_LINKS;
  senders[1] = 1'b0;
  first = (CFG.slots == 256) ? 32'h0000_0105 : 32'h0000_0001;

  for (int unsigned trial = 0; trial < ORDER_TRIALS; trial++) begin
    apb_write(REG_TIMEOUT, 32'd60000);
    records_before = model.records.size();
    model.tout_judged = 0;
    wait_cycles = (trial == 0) ? 300 : $urandom_range(300);
    where = $sformatf("TIMEOUT write, trial %0d, wait %0d", trial, wait_cycles);
    for (int unsigned i = 0; i < count; i++) push_spaced_event(first + i, senders, 25);
    wait_links();
    repeat (wait_cycles) @(posedge clk);
    tb_check(model.records.size() == records_before, $sformatf(
             "%s: %0d records before the write", where, model.records.size() - records_before));

    apb_write(REG_TIMEOUT, 32'd300);
    written = cycle;
    wait_records(model.emitted + count, 64 * CFG.slots + 200 * count);
    drain(50000);
    $display("tb: %s: written at %0d, the last of %0d records at %0d", where, written,
             model.records.size() - records_before, model.records[model.records.size()-1].cycle);
    check_tout_sequence(where, records_before, first, count, ~senders);
    log_drain();
    log_compare(where);
    first += count;
  end
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// top_order_running
// ============================================================================

// Events of two data words back to back on link 0, with link 2 five cycles
// behind and link 1 silent, under a fixed TIMEOUT set before the first. Link
// 0 opens every slot, so the slots fall due in L1ID order 15 cycles apart
// while later ones are still being opened, and the rounds close them in L1ID
// order within the stated bound.
task automatic test_order_running();
  logic [L1ID_W-1:0] first;
  logic [LINKS-1:0] senders;
  int unsigned count;
  int unsigned records_before;
  int unsigned timeout_cycles;

  reset_block();
  calibrate_time();
  enable_nodes(4, 64);
  u_farm.latency_mean = 0;
  u_farm.latency_dist = LAT_FIXED;
  set_links(LINKS'(3'b111));
  count = CFG.slots * 3 / 4;
  timeout_cycles = count * 15 / 2;
  apb_write(REG_TIMEOUT, 32'(timeout_cycles));
  model.tout_order = 1'b1;

  first = 32'h0000_0201;
  senders = LINKS'(3'b101);
  records_before = model.records.size();
  push_gap(2, 5);
  for (int unsigned i = 0; i < count; i++) push_spaced_event(first + i, senders, 0, 2);
  wait_links();
  wait_records(count, 4 * timeout_cycles + 64 * CFG.slots);
  drain(50000);

  check_tout_sequence("running count", records_before, first, count, LINKS'(3'b010));
  log_drain();
  log_compare("timed-out records");
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_order_test(string name);
  return name inside {"top_order_timeout_write", "top_order_timeout_write_reduced",
                      "top_order_running", "top_order_running_reduced"};
endfunction

task automatic run_order_test(string name);
  case (name)
    "top_order_timeout_write", "top_order_timeout_write_reduced": test_order_timeout_write();
    "top_order_running", "top_order_running_reduced": test_order_running();
    default: $fatal(1, "tb: no order test named %s", name);
  endcase
endtask

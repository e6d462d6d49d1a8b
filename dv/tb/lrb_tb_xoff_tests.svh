// ============================================================================
// lrb_tb_xoff_tests.svh
// Link sources that keep the skid margin rule
// ============================================================================

// ============================================================================
// Source and traffic
// ============================================================================

// Words already presented when XOFF is first seen, which the margin covers
localparam int unsigned XOFF_LAG = 3;

// Largest margin that takes effect
localparam int unsigned SKID_MARGIN_MAX = 245;

// Cycles of XOFF on link 0 before the record stream is released
localparam longint unsigned XOFF_STALL = 3000;

typedef enum int {
  XOFF_WELL_FORMED,
  XOFF_MIXED,
  XOFF_SMALLEST
} xoff_traffic_e;

int unsigned xoff_placed = 0;
bit xoff_traffic_done = 1'b0;
longint unsigned xoff_stall_start = 0;
longint unsigned xoff_stall_end = 0;
bit xoff_overflow_seen = 1'b0;

function automatic int unsigned xoff_budget(int unsigned margin);
  return margin - XOFF_LAG;
endfunction

// Fragment of n stored words on link 0. Below eleven words it is cut from a
// fragment without data or status, so it fails the count check, and below
// five it is dropped as short and takes no L1ID.
function automatic void push_sized(int unsigned n, inout logic [L1ID_W-1:0] l1id);
  lrb_frag frag;
  int unsigned extra;
  int unsigned status_words;
  if (n >= FRAG_HDR_WORDS + FRAG_TRL_WORDS) begin
    extra = n - FRAG_HDR_WORDS - FRAG_TRL_WORDS;
    status_words = $urandom_range((extra < 4) ? extra : 4);
    frag = new_frag(
        0,
        l1id,
        BCID_W'($urandom),
        TTYPE_W'($urandom),
        extra - status_words,
        status_words,
        1'($urandom)
    );
    push_job(0, JOB_SEND, frag.build());
  end else begin
    frag = new_frag(0, l1id, BCID_W'($urandom), TTYPE_W'($urandom), 0, 0, 1'b1);
    push_job(0, JOB_TRUNCATED, frag.build(), int'(n));
  end
  if (n >= FRAG_MIN_STORED) begin
    l1id++;
    xoff_placed++;
  end
endfunction

// Start word and five stored words, ended by the next fragment's start word
function automatic void push_five_open(inout logic [L1ID_W-1:0] l1id);
  lrb_frag frag;
  link_word_q_t words;
  link_word_q_t cut;
  frag  = new_frag(0, l1id, BCID_W'($urandom), TTYPE_W'($urandom), 0, 0, 1'b1);
  words = frag.build();
  for (int i = 0; i <= FRAG_MIN_STORED; i++) cut.push_back(words[i]);
  push_job(0, JOB_SEND, cut);
  l1id++;
  xoff_placed++;
endfunction

task automatic push_traffic(xoff_traffic_e kind, int unsigned count, logic [L1ID_W-1:0] first);
  logic [L1ID_W-1:0] l1id;
  l1id = first;
  for (int unsigned i = 0; i < count; i++) begin
    case (kind)
      XOFF_WELL_FORMED: push_sized(FRAG_HDR_WORDS + FRAG_TRL_WORDS, l1id);
      XOFF_MIXED:       push_sized($urandom_range(40, 1), l1id);
      XOFF_SMALLEST:    push_five_open(l1id);
      default:          $fatal(1, "tb: traffic kind %0d", kind);
    endcase
  end

  // The last open fragment needs an end word
  if (kind == XOFF_SMALLEST) push_sized(FRAG_HDR_WORDS + FRAG_TRL_WORDS, l1id);
endtask

// ============================================================================
// Record stream stall and overflow watch
// ============================================================================

// The record stream is held until XOFF of link 0 has been high for
// XOFF_STALL cycles in a row, or until the traffic is through
task automatic hold_records();
  longint unsigned run;
  run = 0;
  u_rec_sink.ready_pct = 0;
  while (run < XOFF_STALL && !xoff_traffic_done) begin
    @(posedge clk);
    run = (link_xoff[0] === 1'b1) ? run + 1 : 0;
    if (run == 1) xoff_stall_start = cycle;
  end
  xoff_stall_end = cycle;
  u_rec_sink.ready_pct = 100;
  tb_check(run >= XOFF_STALL, $sformatf(
           "XOFF of link 0 was never high for %0d cycles in a row", XOFF_STALL));
endtask

// FIFO_OVF of link 0 polled while the traffic runs, so a loss is reported
// when it happens
task automatic watch_overflow();
  logic [31:0] value;
  while (!xoff_traffic_done) begin
    repeat (128) @(posedge clk);
    apb_read(REG_LINK_CNT + 16'(4 * LC_FIFO_OVF), value);
    if (value != 0 && !xoff_overflow_seen) begin
      xoff_overflow_seen = 1'b1;
      model.fail($sformatf(
                 "link 0 FIFO_OVF reads %0d at cycle %0d, source budget %0d words, %0d XOFF runs, longest run %0d words",
                 value,
                 cycle,
                 g_link[0].u_bfm.xoff_words,
                 g_link[0].u_bfm.xoff_runs,
                 g_link[0].u_bfm.run_words_max
                 ));
    end
  end
endtask

// ============================================================================
// Log
// ============================================================================

// Popped entries against the predictions as a set, without their times:
// placements wait through the stall for longer than the time windows of the
// log checks allow. Entries lost to a full log are the predictions never
// popped.
task automatic xoff_log_check(string where);
  logic [31:0] lost;
  int unsigned fifo_entries;
  int unsigned unpredicted;
  int unsigned unpopped;
  apb_read(REG_LOG_LOST, lost);
  log_drain();
  fifo_entries = 0;
  unpredicted  = 0;
  foreach (popped[i]) begin
    int index;
    if (popped[i].code inside {ERR_FIFO_FULL, ERR_FIFO_OVF}) fifo_entries++;
    index = model.log.find(popped[i]);
    if (index < 0) begin
      if (unpredicted == 0) begin
        model.fail($sformatf(
                   "%s: log entry %s was not predicted", where, model.log.entry_text(popped[i])));
      end
      unpredicted++;
      continue;
    end
    model.log.expected.delete(index);
  end
  unpopped = 0;
  foreach (model.log.expected[i]) if (!model.log.expected[i].optional) unpopped++;
  tb_check(fifo_entries == 0, $sformatf(
           "%s: %0d FIFO_FULL or FIFO_OVF entries in the log", where, fifo_entries));
  tb_check(unpredicted == 0, $sformatf(
           "%s: %0d of %0d log entries not predicted", where, unpredicted, popped.size()));
  tb_check(unpopped == lost, $sformatf(
           "%s: %0d predicted entries never popped, LOG_LOST counts %0d", where, unpopped, lost));
  $display("tb: %s: %0d log entries popped, %0d lost", where, popped.size(), lost);
  model.log.expected.delete();
  popped.delete();
endtask

// ============================================================================
// Common run
// ============================================================================

// Link 0 alone sends back to back with the record stream held, so the slots
// fill, the link's fragments wait and its FIFO fills. Its source keeps the
// word budget of the skid margin rule and uses all of it. Nodes answer at
// once, and the slot mark is out of reach, so XOFF comes from the FIFO only.
task automatic xoff_run(string where, int unsigned margin, int unsigned budget, xoff_traffic_e kind,
                        int unsigned count);
  logic [31:0] value;
  int unsigned records_before;
  int unsigned dofl_records;

  reset_block();
  calibrate_time();
  set_links(LINKS'(1));
  apb_write(REG_SKID_MARGIN, 32'(margin));
  apb_write(REG_SLOT_MARKS, 32'h01FF_01FF);
  enable_nodes(4, 64);
  u_farm.latency_mean = 0;
  u_farm.latency_dist = LAT_FIXED;
  g_link[0].u_bfm.xoff_words = int'(budget);
  records_before = model.records.size();
  xoff_placed = 0;
  xoff_traffic_done = 1'b0;

  push_traffic(kind, count, 32'h0000_0100);
  fork
    hold_records();
    watch_overflow();
    begin
      wait_links();
      xoff_traffic_done = 1'b1;
    end
  join
  drain(100000);

  // Loss
  apb_read(REG_LINK_CNT + 16'(4 * LC_FIFO_OVF), value);
  tb_check(value == 0, $sformatf("%s: link 0 FIFO_OVF reads %0d, expected 0", where, value));
  dofl_records = 0;
  for (int i = records_before; i < model.records.size(); i++) begin
    if (model.records[i].summary[0][ES_DOFL]) dofl_records++;
  end
  tb_check(dofl_records == 0, $sformatf("%s: %0d records carry DOFL", where, dofl_records));
  tb_check(model.records.size() - records_before == xoff_placed, $sformatf(
           "%s: %0d records, %0d fragments placed",
           where,
           model.records.size() - records_before,
           xoff_placed
           ));

  // The source used its whole budget at least once
  tb_check(g_link[0].u_bfm.xoff_runs > 0 && g_link[0].u_bfm.run_words_max == budget, $sformatf(
           "%s: %0d XOFF runs, longest %0d words after the first cycle, budget %0d",
           where,
           g_link[0].u_bfm.xoff_runs,
           g_link[0].u_bfm.run_words_max,
           budget
           ));
  $display(
      "tb: %s: margin %0d, budget %0d, %0d fragments placed, %0d XOFF runs, XOFF held %0d cycles from %0d",
      where, margin, budget, xoff_placed, g_link[0].u_bfm.xoff_runs,
      xoff_stall_end - xoff_stall_start, xoff_stall_start);

  xoff_log_check(where);
  check_quiet_registers(1'b0);
endtask

// ============================================================================
// Tests
// ============================================================================

// 456 fragments of eleven stored words against the reset margin, with a
// source that stops one word inside its budget
task automatic test_xoff_well_formed();
  xoff_run("eleven-word fragments", 64, xoff_budget(64) - 1, XOFF_WELL_FORMED, 456);
endtask

task automatic test_xoff_mixed();
  xoff_run("fragments of 1 to 40 words", 64, xoff_budget(64), XOFF_MIXED, 456);
endtask

task automatic test_xoff_smallest();
  xoff_run("open five-word fragments", 64, xoff_budget(64), XOFF_SMALLEST, CFG.slots + 200);
endtask

task automatic test_xoff_wide_margin();
  xoff_run("widest margin", SKID_MARGIN_MAX, xoff_budget(SKID_MARGIN_MAX), XOFF_MIXED, 456);
endtask

task automatic test_xoff_narrow_margin();
  xoff_run("margin of 16", 16, xoff_budget(16), XOFF_MIXED, 456);
endtask

task automatic test_xoff_reduced();
  xoff_run("fragments of 1 to 40 words", 64, xoff_budget(64), XOFF_MIXED, CFG.slots + 200);
endtask

// ============================================================================
// Selection
// ============================================================================

function automatic bit is_xoff_test(string name);
  return name inside {"top_xoff_well_formed", "top_xoff_mixed", "top_xoff_smallest",
                      "top_xoff_wide_margin", "top_xoff_narrow_margin", "top_xoff_reduced_r"};
endfunction

task automatic run_xoff_test(string name);
  case (name)
    "top_xoff_well_formed":   test_xoff_well_formed();
    "top_xoff_mixed":         test_xoff_mixed();
    "top_xoff_smallest":      test_xoff_smallest();
    "top_xoff_wide_margin":   test_xoff_wide_margin();
    "top_xoff_narrow_margin": test_xoff_narrow_margin();
    "top_xoff_reduced_r":     test_xoff_reduced();
    default:                  $fatal(1, "tb: no XOFF test named %s", name);
  endcase
endtask

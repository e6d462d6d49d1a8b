// ============================================================================
// lrb_tb_logorder_tests.svh
// Error log order across sources
// ============================================================================

// ============================================================================
// Order model
// ============================================================================

// One report as popped: its source, its time and its entries in the popped
// list
typedef struct {
  int unsigned source;
  longint      stamp;
  int unsigned first;
  int unsigned count;
} order_report_t;

// Section 14.3: a report takes part in the turn from the second cycle after
// its time, and no cycle passes between two reports.
localparam int unsigned ORDER_DELAY_MIN = 2;
localparam int unsigned ORDER_DELAY_MAX = 2;
localparam int unsigned ORDER_GAPS = 1;

bit order_pair_ok[ORDER_DELAY_MAX+1][ORDER_GAPS];
int unsigned order_last = LOG_SOURCES - 1;
int unsigned order_reports = 0;
int unsigned order_contested = 0;
int unsigned order_overtaken = 0;
int unsigned order_same_cycle = 0;
int unsigned order_next_cycle = 0;
int unsigned order_mixed_cycle = 0;

// After a pin reset the turn starts at source 0
function automatic void order_reset();
  order_last = LOG_SOURCES - 1;
  foreach (order_pair_ok[d, g]) order_pair_ok[d][g] = (d >= ORDER_DELAY_MIN);
endfunction

// Reports of the popped entries, in popped order. Returns 0 if one report's
// entries are split.
function automatic bit order_group(output order_report_t reports[$]);
  bit seen[string];
  reports.delete();
  foreach (popped[i]) begin
    int unsigned source;
    string key;
    source = code_source(popped[i].code, popped[i].link);
    if (reports.size() > 0 && reports[$].source == source &&
        reports[$].stamp == longint'(popped[i].stamp)) begin
      reports[$].count++;
      continue;
    end
    key = $sformatf("%0d/%0d", source, popped[i].stamp);
    if (seen.exists(key)) return 1'b0;
    seen[key] = 1'b1;
    reports.push_back('{source: source, stamp: longint'(popped[i].stamp), first: i, count: 1});
  end
  return 1'b1;
endfunction

// Round robin of section 14.3 over the reports, with a report served no
// earlier than `delay` cycles after its time and `gap` idle cycles after
// each report. Returns the index of the first report served out of the
// popped order, or -1.
function automatic int order_replay(order_report_t reports[$], int unsigned delay, int unsigned gap,
                                    int unsigned last_in, output int contested,
                                    output int overtaken, output int unsigned last_out);
  bit     served[$];
  longint now;
  longint lag;
  int     last;
  contested = 0;
  overtaken = 0;
  last = int'(last_in);
  lag = longint'(delay);
  foreach (reports[i]) served.push_back(1'b0);
  now = -1;
  for (int step = 0; step < reports.size(); step++) begin
    int head[LOG_SOURCES];
    int pick;
    int ready;
    longint earliest;

    // The report each source holds: its oldest one not yet served
    foreach (head[s]) head[s] = -1;
    foreach (reports[i]) begin
      if (!served[i] && head[reports[i].source] < 0) head[reports[i].source] = i;
    end
    earliest = -1;
    foreach (head[s]) begin
      if (head[s] >= 0 && (earliest < 0 || reports[head[s]].stamp + lag < earliest)) begin
        earliest = reports[head[s]].stamp + lag;
      end
    end
    if (now < earliest) begin
      ready = 0;
      foreach (head[s]) begin
        if (head[s] >= 0 && reports[head[s]].stamp + lag <= now) ready++;
      end
      if (ready == 0) now = earliest;
    end

    // First source above the last one served that holds a report
    pick  = -1;
    ready = 0;
    for (int i = 1; i <= LOG_SOURCES; i++) begin
      int s;
      s = (last + i) % LOG_SOURCES;
      if (head[s] >= 0 && reports[head[s]].stamp + lag <= now) begin
        ready++;
        if (pick < 0) pick = head[s];
      end
    end
    if (pick != step) return step;
    contested += int'(ready > 1);
    foreach (head[s]) begin
      if (head[s] >= 0 && head[s] != pick && reports[head[s]].stamp + lag <= now &&
          reports[head[s]].stamp < reports[pick].stamp) begin
        overtaken++;
        break;
      end
    end
    served[pick] = 1'b1;
    now += longint'(reports[pick].count + gap);
    last = int'(reports[pick].source);
  end
  last_out = unsigned'(last);
  return -1;
endfunction

// Popped entries of one quiet spell against the round robin. The log must
// not have filled, so every report held was written.
task automatic log_order(string where);
  order_report_t reports[$];
  int unsigned last_out;
  int unsigned matched;
  string pairs;
  bit grouped;
  grouped = order_group(reports);
  if ($test$plusargs("order_debug")) begin
    foreach (reports[i]) begin
      $display("tb: order %0d source %0d time %0d entries %0d", i, reports[i].source,
               reports[i].stamp, reports[i].count);
    end
  end
  tb_check(grouped, $sformatf("%s: the entries of a report are not adjacent", where));
  if (!grouped || reports.size() == 0) return;

  matched = 0;
  pairs   = "";
  for (int unsigned d = ORDER_DELAY_MIN; d <= ORDER_DELAY_MAX; d++) begin
    for (int unsigned g = 0; g < ORDER_GAPS; g++) begin
      int contested;
      int overtaken;
      int wrong;
      int unsigned last;
      wrong = order_replay(reports, d, g, order_last, contested, overtaken, last);
      if (wrong >= 0) begin
        if (order_pair_ok[d][g]) begin
          $display(
              "tb: %s: with %0d cycles to the first write and %0d between reports, report %0d (%s) is out of turn",
              where, d, g, wrong, model.log.entry_text(popped[reports[wrong].first]));
        end
        order_pair_ok[d][g] = 1'b0;
        continue;
      end
      if (!order_pair_ok[d][g]) continue;
      if (matched == 0) begin
        order_contested += unsigned'(contested);
        order_overtaken += unsigned'(overtaken);
        last_out = last;
      end
      matched++;
      pairs = {pairs, $sformatf(" %0d/%0d", d, g)};
    end
  end
  tb_check(matched > 0, $sformatf(
           "%s: no timing of the round robin of section 14.3 gives the order of the %0d reports popped",
           where,
           reports.size()
           ));
  if (matched > 0) order_last = last_out;
  else order_last = reports[$].source;

  // Sources that reported in one cycle, and in consecutive cycles
  foreach (reports[i]) begin
    bit same;
    bit next;
    bit mixed;
    same  = 1'b0;
    next  = 1'b0;
    mixed = 1'b0;
    foreach (reports[j]) begin
      if (j == i || reports[j].source == reports[i].source) continue;
      if (reports[j].stamp == reports[i].stamp) begin
        same  = 1'b1;
        mixed = mixed || (reports[i].source >= LINKS) || (reports[j].source >= LINKS);
      end
      if (reports[j].stamp == reports[i].stamp + 1) next = 1'b1;
    end
    order_same_cycle += int'(same);
    order_next_cycle += int'(next);
    order_mixed_cycle += int'(same && mixed);
  end
  order_reports += reports.size();
  $display("tb: %s: %0d reports in turn, timings that fit (cycles to first write/between):%s",
           where, reports.size(), pairs);
endtask

// ============================================================================
// top_log_order
// ============================================================================

// Words of every link, each link starting at its own cycle from the next
// edge, ignoring XOFF
task automatic direct_lanes(link_word_q_t words[LINKS], int unsigned start[LINKS]);
  int unsigned longest;
  longest = 0;
  for (int k = 0; k < LINKS; k++) begin
    if (words[k].size() > 0 && start[k] + words[k].size() > longest) begin
      longest = start[k] + words[k].size();
    end
  end
  direct_sel = '1;
  for (int unsigned i = 0; i < longest; i++) begin
    for (int k = 0; k < LINKS; k++) begin
      if (i >= start[k] && i < start[k] + words[k].size()) begin
        direct_data[k]  = words[k][i-start[k]][WORD_W-1:0];
        direct_ctrl[k]  = words[k][i-start[k]][WORD_W];
        direct_valid[k] = 1'b1;
      end else begin
        direct_valid[k] = 1'b0;
        direct_ctrl[k]  = 1'b0;
      end
    end
    @(negedge clk);
  end
  direct_valid = '0;
  direct_ctrl  = '0;
  direct_sel   = '0;
endtask

// One event on every link, each fragment led by a report of its link's own
// (garbage or a short fragment) or carrying a report for the assembler (a
// header field off) or the record builder (a BCID off). Links start within
// three cycles of each other.
task automatic order_round(logic [L1ID_W-1:0] l1id);
  link_word_q_t words[LINKS];
  int unsigned start[LINKS];
  logic [BCID_W-1:0] bcid;
  logic [TTYPE_W-1:0] ttype;
  bcid  = BCID_W'($urandom);
  ttype = TTYPE_W'($urandom);
  for (int k = 0; k < LINKS; k++) begin
    lrb_frag frag;
    link_word_q_t body;
    int unsigned kind;
    frag =
        new_frag(k, l1id, bcid, ttype, $urandom_range(2, 12), $urandom_range(0, 2), 1'($urandom));
    kind = $urandom_range(0, 99);
    if (kind >= 85) frag.bcid = bcid ^ BCID_W'(1);
    body = frag.build();
    if (kind >= 70 && kind < 85) begin
      // Marker, header size, version or source identifier
      body[1+$urandom_range(0, 3)][WORD_W-1:0] ^= WORD_W'(32'h1) << $urandom_range(0, 31);
    end
    words[k].delete();
    if (kind < 40) begin
      repeat ($urandom_range(1, 3)) words[k].push_back(data_word($urandom));
    end else if (kind < 70) begin
      words[k].push_back(ctrl_word(model.reg_value(REG_START_WORD)));
      repeat ($urandom_range(0, 3)) words[k].push_back(data_word($urandom));
      words[k].push_back(ctrl_word(model.reg_value(REG_END_WORD)));
    end
    foreach (body[i]) words[k].push_back(body[i]);
    start[k] = $urandom_range(0, 2);
  end
  @(negedge clk);
  direct_lanes(words, start);
endtask

// Rounds of reports from every link, the assembler, the record builder and
// the decision table in the same and adjacent cycles, popped in spells of a
// few rounds and replayed against the round robin of section 14.3
task automatic test_log_order();
  logic [31:0] lost;
  logic [31:0] lost_before;
  int unsigned spells;
  int unsigned rounds;
  logic [L1ID_W-1:0] l1id;
  reset_block();
  order_reset();
  calibrate_time();
  enable_nodes(8);
  spells = 6;
  rounds = 5;
  l1id = 32'h0800_0010;
  lost_before = '0;

  for (int s = 0; s < spells; s++) begin
    for (int r = 0; r < rounds; r++) begin
      if ($urandom_range(0, 2) == 0) begin
        dec_word_t word;
        word        = '0;
        word.l1id   = l1id;
        word.handle = HANDLE_W'(CFG.handles - 1);
        word.node   = NODE_W'($urandom_range(NODES - 1));
        u_farm.send_decision(word);
      end
      order_round(l1id);
      l1id++;
      repeat ($urandom_range(0, 24)) @(posedge clk);
    end
    drain();
    repeat (200) @(posedge clk);
    apb_read(REG_LOG_LOST, lost);
    log_drain();
    log_order($sformatf("spell %0d", s));
    log_compare($sformatf("spell %0d", s), 1'b1, lost - lost_before);
    lost_before = lost;
  end

  $display(
      "tb: %0d reports replayed, %0d choices among several reports, %0d reports passed by a newer one",
      order_reports, order_contested, order_overtaken);
  $display(
      "tb: %0d reports shared their cycle with another source (%0d with the assembler, record builder or decision table), %0d had one in the next cycle",
      order_same_cycle, order_mixed_cycle, order_next_cycle);
  tb_check(order_contested > 0 && order_overtaken > 0, "the log never chose among several reports");
  tb_check(order_same_cycle > 0 && order_next_cycle > 0 && order_mixed_cycle > 0,
           "no reports of several sources in one cycle and in adjacent cycles");
  check_codes_seen('{ERR_GARBAGE, ERR_SHORT, ERR_MARKER, ERR_GARBAGE_BEFORE, ERR_BCMM,
                   ERR_DEC_UNKNOWN});
endtask

function automatic bit is_logorder_test(string name);
  return name inside {"top_log_order"};
endfunction

task automatic run_logorder_test(string name);
  u_apb.ready_limit = 20000;
  case (name)
    "top_log_order": test_log_order();
    default:         $fatal(1, "tb: no test named %s", name);
  endcase
endtask

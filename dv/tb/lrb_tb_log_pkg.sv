// ============================================================================
// lrb_tb_log_pkg.sv
// Reference model of the error log and per-node counters
// ============================================================================

package lrb_tb_log_pkg;

  import lrb_pkg::*;

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [15:0] REG_LOG_STATUS = 16'h2800;
  localparam logic [15:0] REG_LOG_LOST = 16'h2804;
  localparam logic [15:0] REG_TIME = 16'h2808;
  localparam logic [15:0] REG_LOG_L1ID = 16'h2810;
  localparam logic [15:0] REG_LOG_TIME = 16'h2814;
  localparam logic [15:0] REG_LOG_INFO = 16'h2818;
  localparam logic [15:0] REG_LOG_POP = 16'h281C;
  localparam logic [15:0] REG_NODE_CNT = 16'h4000;

  localparam int unsigned LOG_DEPTH = 256;
  localparam int unsigned LOG_SOURCES = 20;
  localparam int unsigned SOURCE_ASSEMBLER = 16;
  localparam int unsigned SOURCE_RECORD = 17;
  localparam int unsigned SOURCE_DECIDE = 18;
  localparam int unsigned SOURCE_DISPATCH = 19;

  // ==========================================================================
  // Error codes
  // ==========================================================================

  typedef enum int {
    ERR_GARBAGE        = 'h01,
    ERR_SHORT          = 'h02,
    ERR_FIFO_FULL      = 'h03,
    ERR_MARKER         = 'h10,
    ERR_HDR_SIZE       = 'h11,
    ERR_VERSION        = 'h12,
    ERR_SRC_ID         = 'h13,
    ERR_COUNT          = 'h14,
    ERR_TRUNCATED      = 'h15,
    ERR_GARBAGE_BEFORE = 'h16,
    ERR_OVERSIZE       = 'h17,
    ERR_FIFO_OVF       = 'h18,
    ERR_DOFL           = 'h19,
    ERR_EVMM           = 'h1A,
    ERR_DUPLICATE      = 'h1B,
    ERR_LATE           = 'h1C,
    ERR_WINDOW         = 'h1D,
    ERR_DOFL_STATUS    = 'h1E,
    ERR_TOUT           = 'h20,
    ERR_BCMM           = 'h21,
    ERR_DEC_UNKNOWN    = 'h30,
    ERR_DEC_STALE      = 'h31,
    ERR_DEC_DUPLICATE  = 'h32,
    ERR_DEC_WRONG_NODE = 'h33,
    ERR_FORCED         = 'h34,
    ERR_REASSIGNED     = 'h35,
    ERR_NODE_DEAD      = 'h38
  } err_code_e;

  localparam int unsigned CODE_SPACE = 256;

  // Source that reports a code
  function automatic int unsigned code_source(int unsigned code, int unsigned link);
    if (code < 'h10) return link;
    if (code < 'h20) return SOURCE_ASSEMBLER;
    if (code < 'h30) return SOURCE_RECORD;
    if (code < 'h38) return SOURCE_DECIDE;
    return SOURCE_DISPATCH;
  endfunction

  // ==========================================================================
  // Per-node counters, by word within the node's block
  // ==========================================================================

  localparam int unsigned NC_RECORDS = 0;
  localparam int unsigned NC_FORWARDED = 1;
  localparam int unsigned NC_UNKNOWN = 2;
  localparam int unsigned NC_STALE = 3;
  localparam int unsigned NC_DUPLICATE = 4;
  localparam int unsigned NC_WRONG_NODE = 5;
  localparam int unsigned NC_REASSIGNED = 6;
  localparam int unsigned NC_FORCED = 7;
  localparam int unsigned NC_MISSES = 8;
  localparam int unsigned NODE_COUNTERS = 9;

  function automatic string node_counter_name(int unsigned index);
    case (index)
      NC_RECORDS:    return "RECORDS";
      NC_FORWARDED:  return "FORWARDED";
      NC_UNKNOWN:    return "DISC_UNKNOWN";
      NC_STALE:      return "DISC_STALE";
      NC_DUPLICATE:  return "DISC_DUPLICATE";
      NC_WRONG_NODE: return "DISC_WRONG_NODE";
      NC_REASSIGNED: return "REASSIGNED";
      NC_FORCED:     return "FORCED";
      NC_MISSES:     return "MISSES";
      default:       return "?";
    endcase
  endfunction

  function automatic logic [15:0] node_counter_addr(int unsigned node, int unsigned counter);
    return REG_NODE_CNT + 16'(64 * node + 4 * counter);
  endfunction

  // ==========================================================================
  // Log entries
  // ==========================================================================

  // Entry predicted by the model. An optional entry may be missing, because
  // the model cannot tell on which side of a timeout its fragment fell. An
  // entry with a choice may carry either code, and the one popped settles
  // the outcome of that decision in the transaction model.
  typedef struct {
    longint unsigned   cycle;
    err_code_e         code;
    int unsigned       link;
    logic [L1ID_W-1:0] l1id;
    logic [15:0]       detail;
    bit                optional;
    int unsigned       choice;
    err_code_e         other_code;
  } log_expect_t;

  // Entry popped through the registers
  typedef struct {
    logic [31:0]       stamp;
    int unsigned       code;
    int unsigned       link;
    logic [L1ID_W-1:0] l1id;
    logic [15:0]       detail;
    logic [31:0]       info;
    longint unsigned   cycle;
  } log_entry_t;

  // ==========================================================================
  // Model
  // ==========================================================================

  class lrb_log_model;

    cfg_t cfg;

    // Entries predicted and not yet popped, in the order the model found them
    log_expect_t expected[$];
    longint unsigned predicted = 0;
    int unsigned popped_code[CODE_SPACE];

    // Links whose words may be lost to a full FIFO: entries of theirs that
    // the model cannot predict are accepted
    logic [MAX_LINKS-1:0] loose_links = '0;

    // Receive side per link: L1ID of the last header and an open garbage run
    logic [L1ID_W-1:0] last_header[MAX_LINKS];
    bit garbage_run[MAX_LINKS];

    // Per-node counters, compared modulo 2^32
    longint unsigned node_count[MAX_NODES][NODE_COUNTERS];

    function new(cfg_t cfg);
      this.cfg = cfg;
      foreach (popped_code[i]) popped_code[i] = 0;
      pin_reset();
    endfunction

    function void clear_receivers();
      foreach (last_header[k]) begin
        last_header[k] = '0;
        garbage_run[k] = 1'b0;
      end
    endfunction

    function void clear_counters();
      foreach (node_count[n, c]) node_count[n][c] = 0;
    endfunction

    // The pin reset empties the log, a flush keeps it
    function void pin_reset();
      expected.delete();
      clear_receivers();
      clear_counters();
    endfunction

    function void flush();
      clear_receivers();
      clear_counters();
    endfunction

    // ------------------------------------------------------------------------
    // Prediction
    // ------------------------------------------------------------------------

    function void add(err_code_e code, int unsigned link, logic [L1ID_W-1:0] l1id,
                      logic [15:0] detail, longint unsigned now, bit optional = 1'b0);
      log_expect_t entry;
      entry.cycle      = now;
      entry.code       = code;
      entry.link       = link;
      entry.l1id       = l1id;
      entry.detail     = detail;
      entry.optional   = optional;
      entry.choice     = 0;
      entry.other_code = code;
      expected.push_back(entry);
      predicted++;
    endfunction

    function void node_event(int unsigned node, int unsigned counter);
      if (node < cfg.nodes) node_count[node][counter]++;
    endfunction

    function int unsigned lowest(logic [MAX_LINKS-1:0] links);
      for (int k = 0; k < MAX_LINKS; k++) if (links[k]) return k;
      return 0;
    endfunction

    // ------------------------------------------------------------------------
    // Hooks called by the transaction model
    // ------------------------------------------------------------------------

    // Only the first word of a run discarded while hunting is logged
    function void garbage_word(int unsigned link, longint unsigned now);
      if (!garbage_run[link]) add(ERR_GARBAGE, link, last_header[link], '0, now);
      garbage_run[link] = 1'b1;
    endfunction

    function void fragment_start(int unsigned link);
      garbage_run[link] = 1'b0;
    endfunction

    function void short_fragment(int unsigned link, longint unsigned now);
      add(ERR_SHORT, link, last_header[link], '0, now);
    endfunction

    // Fragment that stored its L1ID word
    function void fragment_end(int unsigned link, logic [L1ID_W-1:0] l1id);
      last_header[link] = l1id;
    endfunction

    // Codes 0x10 to 0x17 of a fragment leaving the slot pipeline
    function void fragment_checks(int unsigned link, logic [L1ID_W-1:0] l1id, rx_check_t check,
                                  longint unsigned now);
      if (check.marker_err) add(ERR_MARKER, link, l1id, '0, now);
      if (check.size_err) add(ERR_HDR_SIZE, link, l1id, '0, now);
      if (check.version_err) add(ERR_VERSION, link, l1id, '0, now);
      if (check.src_id_err) add(ERR_SRC_ID, link, l1id, '0, now);
      if (check.count_err) add(ERR_COUNT, link, l1id, '0, now);
      if (check.truncated) add(ERR_TRUNCATED, link, l1id, '0, now);
      if (check.garbage) add(ERR_GARBAGE_BEFORE, link, l1id, '0, now);
      if (check.oversize) add(ERR_OVERSIZE, link, l1id, '0, now);
    endfunction

    // A placed fragment also reports DOFL and EVMM as its error summary
    // carries them. At placement a DOFL that no receive check explains can
    // only come from the first status word, because a page cut is seen later.
    function void fragment_placed(int unsigned link, logic [L1ID_W-1:0] l1id, rx_check_t check,
                                  bit dofl, bit evmm, longint unsigned now);
      fragment_checks(link, l1id, check, now);
      if (dofl && !check.oversize && !check.fifo_ovf) add(ERR_DOFL_STATUS, link, l1id, '0, now);
      if (evmm) add(ERR_EVMM, link, l1id, '0, now);
    endfunction

    // Fragment found cut by the page store once its record is out. The cut
    // took its status words, so a status DOFL predicted at placement is gone.
    function void page_cut(int unsigned link, logic [L1ID_W-1:0] l1id, longint unsigned now);
      foreach (expected[i]) begin
        if (expected[i].code == ERR_DOFL_STATUS && expected[i].link == link &&
            expected[i].l1id == l1id) begin
          expected.delete(i);
          predicted--;
          break;
        end
      end
      add(ERR_DOFL, link, l1id, '0, now);
    endfunction

    function void fragment_dropped(int unsigned link, logic [L1ID_W-1:0] l1id, rx_check_t check,
                                   err_code_e code, longint unsigned now);
      fragment_checks(link, l1id, check, now);
      add(code, link, l1id, '0, now);
    endfunction

    function void record_out(logic [L1ID_W-1:0] l1id, int unsigned node, bit tout,
                             logic [MAX_LINKS-1:0] missing, logic [MAX_LINKS-1:0] bcmm,
                             longint unsigned now);
      if (tout) add(ERR_TOUT, lowest(missing), l1id, missing, now);
      if (bcmm != '0) add(ERR_BCMM, lowest(bcmm), l1id, bcmm, now);
    endfunction

    function void dispatched(int unsigned node);
      node_event(node, NC_RECORDS);
    endfunction

    function void decision_forwarded(int unsigned node);
      node_event(node, NC_FORWARDED);
    endfunction

    function void decision_discarded(err_code_e code, int unsigned node, logic [L1ID_W-1:0] l1id,
                                     longint unsigned now);
      case (code)
        ERR_DEC_UNKNOWN:    node_event(node, NC_UNKNOWN);
        ERR_DEC_STALE:      node_event(node, NC_STALE);
        ERR_DEC_DUPLICATE:  node_event(node, NC_DUPLICATE);
        ERR_DEC_WRONG_NODE: node_event(node, NC_WRONG_NODE);
        default:            ;
      endcase
      add(code, 0, l1id, 16'(node), now);
    endfunction

    // A discard whose code is open between two outcomes leaves the node
    // counters until it is settled
    function void node_event_undo(int unsigned node, int unsigned counter);
      if (node < cfg.nodes && node_count[node][counter] > 0) node_count[node][counter]--;
    endfunction

    function int unsigned discard_counter(err_code_e code);
      case (code)
        ERR_DEC_UNKNOWN:   return NC_UNKNOWN;
        ERR_DEC_STALE:     return NC_STALE;
        ERR_DEC_DUPLICATE: return NC_DUPLICATE;
        default:           return NC_WRONG_NODE;
      endcase
    endfunction

    // Latest prediction of one discard, which is then open between two codes
    function void open_choice(err_code_e code, int unsigned node, logic [L1ID_W-1:0] l1id,
                              longint unsigned now, err_code_e other, int unsigned choice);
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (expected[i].code == code && expected[i].detail == 16'(node) &&
            expected[i].l1id == l1id && expected[i].cycle == now && expected[i].choice == 0) begin
          expected[i].choice     = choice;
          expected[i].other_code = other;
          return;
        end
      end
    endfunction

    // A choice settled by the counters fixes the code still to be popped
    function void close_choice(int unsigned choice, err_code_e code);
      foreach (expected[i]) begin
        if (expected[i].choice == choice) begin
          expected[i].code       = code;
          expected[i].other_code = code;
          expected[i].choice     = 0;
        end
      end
    endfunction

    // A discard predicted with one code that the order seen later changed
    function void recode(err_code_e code, int unsigned node, logic [L1ID_W-1:0] l1id,
                         longint unsigned now, err_code_e fixed);
      for (int i = expected.size() - 1; i >= 0; i--) begin
        if (expected[i].code == code && expected[i].detail == 16'(node) &&
            expected[i].l1id == l1id && expected[i].cycle == now) begin
          expected[i].code       = fixed;
          expected[i].other_code = fixed;
          node_event_undo(node, discard_counter(code));
          node_event(node, discard_counter(fixed));
          return;
        end
      end
    endfunction

    function void reassigned(int unsigned old_node, int unsigned new_node, logic [L1ID_W-1:0] l1id,
                             longint unsigned now);
      node_event(old_node, NC_REASSIGNED);
      add(ERR_REASSIGNED, 0, l1id, {8'(new_node), 8'(old_node)}, now);
    endfunction

    function void forced(int unsigned node, logic [L1ID_W-1:0] l1id, longint unsigned now);
      node_event(node, NC_FORCED);
      add(ERR_FORCED, 0, l1id, 16'(node), now);
    endfunction

    function void missed(int unsigned node);
      node_event(node, NC_MISSES);
    endfunction

    function void node_dead(int unsigned node, longint unsigned now);
      add(ERR_NODE_DEAD, 0, '0, 16'(node), now);
    endfunction

    // ------------------------------------------------------------------------
    // Comparison
    // ------------------------------------------------------------------------

    function int unsigned required_count();
      int unsigned n;
      n = 0;
      foreach (expected[i]) if (!expected[i].optional) n++;
      return n;
    endfunction

    // Earliest prediction that the popped entry fits
    function int find(log_entry_t entry);
      foreach (expected[i]) begin
        if ((int'(expected[i].code) == entry.code || int'(expected[i].other_code) == entry.code) &&
            expected[i].link == entry.link &&
            expected[i].l1id == entry.l1id && expected[i].detail == entry.detail) begin
          return i;
        end
      end
      return -1;
    endfunction

    // Codes of links whose words a full FIFO may have cut
    function bit loose_entry(int unsigned code, int unsigned link);
      return code < 'h20 && link < MAX_LINKS && loose_links[link];
    endfunction

    function string expect_text(log_expect_t entry);
      return $sformatf(
          "%s link %0d L1ID 0x%08h detail 0x%04h, model cycle %0d%s",
          entry.code.name(),
          entry.link,
          entry.l1id,
          entry.detail,
          entry.cycle,
          entry.optional ? " (optional)" : ""
      );
    endfunction

    function string entry_text(log_entry_t entry);
      err_code_e code;
      code = err_code_e'(entry.code);
      return $sformatf(
          "%s (0x%02h) link %0d L1ID 0x%08h detail 0x%04h time %0d",
          code.name(),
          entry.code,
          entry.link,
          entry.l1id,
          entry.detail,
          entry.stamp
      );
    endfunction

    // ------------------------------------------------------------------------
    // Register map
    // ------------------------------------------------------------------------

    function bit is_node_counter(logic [15:0] addr);
      return addr >= REG_NODE_CNT && addr < REG_NODE_CNT + 16'(64 * cfg.nodes) &&
          addr[1:0] == 0 && addr[5:2] < NODE_COUNTERS;
    endfunction

    function bit is_mapped(logic [15:0] addr);
      if (addr inside {REG_LOG_STATUS, REG_LOG_LOST, REG_TIME, REG_LOG_L1ID, REG_LOG_TIME,
                       REG_LOG_INFO, REG_LOG_POP}) begin
        return 1'b1;
      end
      return is_node_counter(addr);
    endfunction

    function logic [31:0] rw_mask(logic [15:0] addr);
      return '0;
    endfunction

    function bit has_side_effect(logic [15:0] addr);
      return addr == REG_LOG_POP;
    endfunction

    // Values after a pin reset with nothing logged, where they are fixed
    function bit reset_value(logic [15:0] addr, output logic [31:0] value);
      value = '0;
      if (addr inside {REG_LOG_STATUS, REG_LOG_LOST, REG_LOG_L1ID, REG_LOG_TIME, REG_LOG_INFO})
        return 1'b1;
      if (is_node_counter(addr)) begin
        value = node_counter((addr - REG_NODE_CNT) / 64, ((addr - REG_NODE_CNT) % 64) / 4);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function logic [31:0] node_counter(int unsigned node, int unsigned counter);
      return 32'(node_count[node][counter]);
    endfunction

  endclass

endpackage

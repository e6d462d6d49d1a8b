// ============================================================================
// lrb_tb_pkg.sv
// Top-level reference model and scoreboard
// ============================================================================

package lrb_tb_pkg;

  import lrb_pkg::*;
  import lrb_frag_pkg::*;
  import lrb_tb_log_pkg::*;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CTRL = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_LINK_EN = 16'h0010;
  localparam logic [15:0] REG_EPOCH = 16'h0014;
  localparam logic [15:0] REG_START_WORD = 16'h0018;
  localparam logic [15:0] REG_END_WORD = 16'h001C;
  localparam logic [15:0] REG_HDR_MARKER = 16'h0020;
  localparam logic [15:0] REG_HDR_SIZE = 16'h0024;
  localparam logic [15:0] REG_FMT_VERSION = 16'h0028;
  localparam logic [15:0] REG_SKID_MARGIN = 16'h002C;
  localparam logic [15:0] REG_TIMEOUT = 16'h0030;
  localparam logic [15:0] REG_SLOT_MARKS = 16'h0034;
  localparam logic [15:0] REG_PAGE_MARKS = 16'h0038;
  localparam logic [15:0] REG_DEC_MARKS = 16'h003C;
  localparam logic [15:0] REG_RESERVE = 16'h0040;
  localparam logic [15:0] REG_DEC_CTRL = 16'h0044;
  localparam logic [15:0] REG_NODE_REVIVE = 16'h0048;
  localparam logic [15:0] REG_CHIP = 16'h004C;
  localparam logic [15:0] REG_SLOTS_USED = 16'h0050;
  localparam logic [15:0] REG_FREE_PAGES = 16'h0054;
  localparam logic [15:0] REG_DEC_USED = 16'h0058;
  localparam logic [15:0] REG_MON_SEL = 16'h0060;
  localparam logic [15:0] REG_MON_PRESCALE = 16'h0064;
  localparam logic [15:0] REG_SRC_ID = 16'h0100;
  localparam logic [15:0] REG_NODE_CFG = 16'h0400;
  localparam logic [15:0] REG_NODE_STAT = 16'h0800;
  localparam logic [15:0] REG_LINK_CNT = 16'h1000;
  localparam logic [15:0] REG_BLOCK_CNT = 16'h2000;

  // ID of release 1.0
  localparam logic [23:0] ID_BLOCK = "LRB";
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd0;
  localparam logic [31:0] ID_VALUE = 32'h4C52_4210;

  localparam int unsigned CTRL_FLUSH = 0;
  localparam int unsigned CTRL_MODE = 1;
  localparam int unsigned CTRL_RUN = 2;
  localparam int unsigned STATUS_FLUSH_DONE = 0;
  localparam int unsigned STATUS_DP_RESET = 1;
  localparam int unsigned STATUS_BUSY = 2;
  localparam int unsigned STATUS_HELD = 3;

  // CHIP fields: written value and value in effect
  localparam int unsigned CHIP_COUNT_LSB = 0;
  localparam int unsigned CHIP_INDEX_LSB = 8;
  localparam int unsigned CHIP_COUNT_EFF_LSB = 16;
  localparam int unsigned CHIP_INDEX_EFF_LSB = 24;

  // Monitor selector fields
  localparam int unsigned MON_ERRORS = 16;
  localparam int unsigned MON_ENABLE = 17;
  localparam int unsigned MON_FIFO_BEATS = 512;

  // Coarse decision time, in cycles
  localparam longint unsigned DEC_UNIT = 64'd1 << DEC_TIME_SHIFT;

  // Link counters, by word within the link's block
  localparam int unsigned LC_FRAGS = 0;
  localparam int unsigned LC_GARBAGE = 1;
  localparam int unsigned LC_SHORT = 2;
  localparam int unsigned LC_IDTE = 3;
  localparam int unsigned LC_DOFL = 4;
  localparam int unsigned LC_DUP = 5;
  localparam int unsigned LC_LATE = 6;
  localparam int unsigned LC_EVMM = 7;
  localparam int unsigned LC_BCMM = 8;
  localparam int unsigned LC_MISSING = 9;
  localparam int unsigned LC_WINDOW = 10;
  localparam int unsigned LC_FIFO_OVF = 11;
  localparam int unsigned LC_FOREIGN = 12;
  localparam int unsigned LINK_COUNTERS = 13;

  // Block counters
  localparam int unsigned BC_RECORDS = 0;
  localparam int unsigned BC_TOUT_RECORDS = 1;
  localparam int unsigned BC_NOTICES = 2;
  localparam int unsigned BC_DEC_IN = 3;
  localparam int unsigned BC_DEC_FORWARDED = 4;
  localparam int unsigned BC_DEC_FORCED = 5;
  localparam int unsigned BC_DEC_REASSIGNED = 6;
  localparam int unsigned BC_DEC_UNKNOWN = 7;
  localparam int unsigned BC_DEC_STALE = 8;
  localparam int unsigned BC_DEC_DUPLICATE = 9;
  localparam int unsigned BC_DEC_WRONG_NODE = 10;
  localparam int unsigned BC_MON_COPIES = 11;
  localparam int unsigned BC_MON_SKIPS = 12;
  localparam int unsigned BLOCK_COUNTERS = 13;

  // Error summary bits
  localparam int unsigned ES_BCMM = 0;
  localparam int unsigned ES_EVMM = 1;
  localparam int unsigned ES_TOUT = 2;
  localparam int unsigned ES_IDTE = 3;
  localparam int unsigned ES_DOFL = 4;
  localparam int unsigned ES_LRS = 5;

  function automatic string link_counter_name(int unsigned index);
    case (index)
      LC_FRAGS:    return "FRAGS";
      LC_GARBAGE:  return "GARBAGE";
      LC_SHORT:    return "SHORT";
      LC_IDTE:     return "IDTE";
      LC_DOFL:     return "DOFL";
      LC_DUP:      return "DUP";
      LC_LATE:     return "LATE";
      LC_EVMM:     return "EVMM";
      LC_BCMM:     return "BCMM";
      LC_MISSING:  return "MISSING";
      LC_WINDOW:   return "WINDOW";
      LC_FIFO_OVF: return "FIFO_OVF";
      LC_FOREIGN:  return "FOREIGN";
      default:     return "?";
    endcase
  endfunction

  function automatic string block_counter_name(int unsigned index);
    case (index)
      BC_RECORDS:        return "RECORDS";
      BC_TOUT_RECORDS:   return "TOUT_RECORDS";
      BC_NOTICES:        return "NOTICES";
      BC_DEC_IN:         return "DEC_IN";
      BC_DEC_FORWARDED:  return "DEC_FORWARDED";
      BC_DEC_FORCED:     return "DEC_FORCED";
      BC_DEC_REASSIGNED: return "DEC_REASSIGNED";
      BC_DEC_UNKNOWN:    return "DEC_UNKNOWN";
      BC_DEC_STALE:      return "DEC_STALE";
      BC_DEC_DUPLICATE:  return "DEC_DUPLICATE";
      BC_DEC_WRONG_NODE: return "DEC_WRONG_NODE";
      BC_MON_COPIES:     return "MON_COPIES";
      BC_MON_SKIPS:      return "MON_SKIPS";
      default:           return "?";
    endcase
  endfunction

  // ==========================================================================
  // Timing tolerances
  // ==========================================================================

  // The model sees a fragment when its end word is on the link, some tens of
  // cycles before the block places it. Fragments placed this close to a
  // slot's timeout may join or be late, and the record decides.
  localparam longint unsigned EARLY_MARGIN = 96;
  localparam longint unsigned LATE_MARGIN = 160;
  localparam longint unsigned RELEASE_MARGIN = 0;
  localparam longint unsigned ORDER_MARGIN = 96;

  // The block opens a slot at most this long after the model sees the end
  // word, and starts a record at most this long after its slot closes with
  // the stream idle, as the latency bound covers both together.
  localparam longint unsigned TOUT_SLACK = 48;

  // A fragment that the model places this close to the end of a flush may
  // have been placed before the datapath reset or lost in it, so its link
  // counters are predicted as a range.
  localparam longint unsigned FLUSH_MARGIN = 96;

  // A held record or request stream hides picks and credit charges from the
  // model, so the choice made at a retry is judged only when neither stream
  // nor the decisions moved for this long before and after it.
  localparam longint unsigned VIEW_SETTLE = 2048;

  // The table can take a retry or an allocation ahead of a decision that
  // the ports show first. A decision waits in the input stage for at most
  // two takes, each behind at most four sweep reads, one retry and one cycle
  // without output room, plus the stage cycle itself. A retry is in flight
  // for three cycles, the output FIFO and the table pipeline hold at most six
  // beats, and a notice waits behind the record in progress and the three
  // picked ahead of it.
  localparam longint unsigned RACE_STAGE = 15;
  localparam longint unsigned RACE_PIPE = 3;
  localparam longint unsigned RACE_FIFO = 6;
  localparam longint unsigned RACE_RECORDS = 4;

  // Decisions kept per handle for those windows
  localparam longint unsigned SEEN_SPAN = 64'd1 << 20;

  // Outcome of a decision that passes every check
  localparam int DEC_FORWARD = 0;
  // Cycles after the access cycle of a NODE_CFG or NODE_REVIVE write, and
  // after the check cycle of a retry's miss, from which the scan and the
  // grant check see the change
  localparam longint unsigned CHOICE_CFG_SETTLE = 1;
  localparam longint unsigned CHOICE_REVIVE_SETTLE = 2;
  localparam longint unsigned CHOICE_DEATH_SETTLE = 2;
  localparam longint unsigned CHOICE_NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // ==========================================================================
  // Transactions
  // ==========================================================================

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic [NODE_W-1:0] dest;
    longint unsigned   cycle;
  } beat_t;

  typedef beat_t beat_q_t[$];

  typedef struct {
    logic [L1ID_W-1:0]    l1id;
    int unsigned          handle;
    int unsigned          node;
    int unsigned          gen;
    int unsigned          epoch;
    bit                   tout;
    logic [MAX_LINKS-1:0] present;
    logic [MAX_LINKS-1:0] missing;
    logic [7:0]           summary[MAX_LINKS];
    longint unsigned      cycle;
    longint unsigned      completed;
  } rec_info_t;

  typedef struct {
    bit                 valid;
    logic [L1ID_W-1:0]  l1id;
    logic [NODE_W-1:0]  node;
    logic [GEN_W-1:0]   gen;
    logic [EPOCH_W-1:0] epoch;
    longint unsigned    t_assign;
    int unsigned        reassigns;
    bit                 late_reported;
  } dec_entry_t;

  // Decision accepted on the port, kept while a retry or an allocation of
  // its entry may still show up at the ports after it
  typedef struct {
    longint unsigned       cycle;
    dec_word_t             word;
    int                    outcome;
    int unsigned           choice;
    longint unsigned       held_at;
    longint unsigned       blocked_at;
    dec_entry_t            entry;
    int unsigned           misses;
    bit                    marked;
    longint unsigned       mark;
    logic [DEC_DATA_W-1:0] beat;
  } dec_seen_t;

  // Discard open between the outcomes of the two orders
  typedef struct {
    err_code_e         first;
    err_code_e         second;
    int unsigned       node;
    logic [L1ID_W-1:0] l1id;
    longint unsigned   cycle;
  } dec_choice_t;

  // Reassignment notice or forced accept, as seen on the ports
  typedef struct {
    logic [L1ID_W-1:0] l1id;
    int unsigned       handle;
    int unsigned       old_node;
    int unsigned       node;
    int unsigned       gen;
    bit                forced;
    longint unsigned   cycle;
  } overdue_info_t;

  // Retry outcome waiting for the dispatch view to settle
  typedef struct {
    longint unsigned cycle;
    bit              forced;
    bit              ok;
    string           text;
  } view_check_t;

  // Node state before a change whose cycle the ports give only as a range:
  // the new state may be seen from `early` on, the old one up to `late`.
  // Picks are added to every kept state, because a pick always sees the
  // picks before it.
  typedef struct {
    longint unsigned early;
    longint unsigned late;
    int unsigned     out;
    logic [31:0]     node_cfg;
    bit              alive;
    longint unsigned id;
  } node_change_t;

  typedef struct {
    int unsigned     node;
    longint unsigned id;
  } change_ref_t;

  // Record's node judged once no notice can still add a charge before it
  typedef struct {
    longint unsigned cycle;
    bit              ok;
    bit              second;
    string           text;
  } choice_check_t;

  // Record selected for a monitor copy
  typedef enum int {
    COPY_MUST,
    COPY_MAY,
    COPY_NEVER
  } copy_e;

  class mon_cand;
    beat_t              beats[$];
    copy_e              copy;
    logic  [L1ID_W-1:0] l1id;
  endclass

  // Serial-number arithmetic on 32 bits
  function automatic bit serial_newer(logic [31:0] x, logic [31:0] y);
    logic [31:0] diff;
    diff = x - y;
    return diff != 0 && diff < 32'h8000_0000;
  endfunction

  // Stored words per 64-byte page
  localparam int unsigned PAGE_WORDS = BEATS_PER_PAGE * WORDS_PER_BEAT;

  function automatic int unsigned ceil4(int unsigned n);
    return (n + 3) / 4;
  endfunction

  // ==========================================================================
  // Link source jobs
  // ==========================================================================

  typedef enum int {
    JOB_SEND,
    JOB_GAP,
    JOB_BAD_HEADER,
    JOB_TRUNCATED,
    JOB_OVERSIZE,
    JOB_NO_END,
    JOB_GARBAGE,
    JOB_DUPLICATE,
    JOB_SILENT,
    JOB_AT
  } job_kind_e;

  class tb_link_job;
    job_kind_e               kind;
    link_word_t              words[$];
    int                      arg;
    logic       [WORD_W-1:0] mask;
    logic       [L1ID_W-1:0] l1id;
    int                      tag       = -1;
  endclass

  // ==========================================================================
  // Received fragment
  // ==========================================================================

  class tb_frag;
    int unsigned                   link;
    logic            [ WORD_W-1:0] words        [$];
    bit                            truncated;
    bit                            oversize;
    bit                            garbage;
    bit                            header_error;
    bit                            count_error;
    logic            [ WORD_W-1:0] status0;
    logic            [ WORD_W-1:0] status1;
    int unsigned                   status_count;
    bit                            data_first;
    logic            [ L1ID_W-1:0] l1id;
    logic            [ BCID_W-1:0] bcid;
    logic            [TTYPE_W-1:0] ttype;
    bit                            evmm;
    bit                            loose;
    bit                            page_cut;
    bit                            foreign;
    longint unsigned               t_end;

    function bit idte();
      return truncated || garbage || header_error || count_error;
    endfunction

    function bit dofl();
      return oversize || page_cut;
    endfunction

    function logic [WORD_W-1:0] word(int unsigned index);
      return (index < words.size()) ? words[index] : '0;
    endfunction
  endclass

  // ==========================================================================
  // Event in assembly
  // ==========================================================================

  class tb_event;
    logic            [   L1ID_W-1:0] l1id;
    longint unsigned                 t_open;
    logic            [MAX_LINKS-1:0] expected;
    logic            [MAX_LINKS-1:0] present;
    logic            [MAX_LINKS-1:0] maybe;
    tb_frag                          frag      [MAX_LINKS];
    bit                              closed;
    bit                              tout;
    bit                              held_join;
    longint unsigned                 t_close;
  endclass

  // ==========================================================================
  // Record observer
  // ==========================================================================

  // Sees every checked record, every datapath reset and every APB access
  // before the model. An access that it claims is not judged by the model.
  virtual class lrb_record_hook;
    pure virtual function void record_out(tb_event tb_ev, logic [MAX_LINKS-1:0] present,
                                          beat_q_t beats, longint unsigned now);
    pure virtual function void loose_record(beat_q_t beats, longint unsigned now);
    pure virtual function void datapath_reset(bit flush, longint unsigned now);
    pure virtual function bit apb_access(bit write, logic [15:0] addr, logic [31:0] wdata,
                                         logic [3:0] strb, logic [31:0] rdata, bit slverr,
                                         bit in_reset, longint unsigned now);
  endclass

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef enum int {
    HOLD_NONE,
    HOLD_AHEAD,
    HOLD_BACK,
    HOLD_CANDIDATE
  } hold_e;

  class lrb_model;

    // Configuration
    cfg_t cfg;
    int unsigned links;
    int unsigned slots;
    bit verbose = 1'b0;

    // Checks and failures
    longint unsigned checks = 0;
    longint unsigned errors = 0;

    // Registers
    logic [31:0] regs[logic [15:0]];
    bit flush_pending = 1'b0;
    bit in_reset = 1'b1;

    // Chip split: straps, the CHIP register and the datapath's copy
    int unsigned strap_count;
    int unsigned strap_index;
    int unsigned written_count;
    int unsigned written_index;
    bit written_from_straps;
    int unsigned chip_count = 1;
    int unsigned chip_index = 0;
    bit chip_held = 1'b0;
    longint unsigned held_since = 0;
    longint unsigned run_at = 0;

    // Assembler copy of LINK_EN, one cycle behind the register
    logic [MAX_LINKS-1:0] asm_en;
    logic [MAX_LINKS-1:0] asm_en_next;
    longint unsigned asm_en_written;
    bit asm_en_pending;

    // Link receivers
    bit in_frag[MAX_LINKS];
    bit garbage_pending[MAX_LINKS];
    bit frag_garbage[MAX_LINKS];
    bit frag_oversize[MAX_LINKS];
    logic [WORD_W-1:0] frag_words[MAX_LINKS][$];
    logic [MAX_LINKS-1:0] loose_links = '0;

    // Cycle of the last end word of each L1ID, for latency
    longint unsigned end_seen[logic [L1ID_W-1:0]];

    // Set while words may be lost to a full FIFO: records of unknown L1IDs
    // and events that never leave are then accepted
    bit loose_mode = 1'b0;
    longint unsigned loose_records = 0;

    // Set while the page store may run out: a fragment may then be cut to
    // whole pages, with DOFL and without its status words
    bit page_cut_allowed = 1'b0;
    longint unsigned page_cuts = 0;

    // Sequence tracking
    bit last_valid[MAX_LINKS];
    logic [L1ID_W-1:0] last_l1id[MAX_LINKS];
    bit ref_valid;
    logic [L1ID_W-1:0] ref_l1id;
    bit ref_prev_valid;
    logic [L1ID_W-1:0] ref_prev;
    bit last_marked[MAX_LINKS];
    hold_e hold_kind[MAX_LINKS];
    tb_frag held[MAX_LINKS];
    longint unsigned cand_since[MAX_LINKS];
    longint unsigned ref_moves;
    bit hold_may_lapse[MAX_LINKS];
    longint unsigned hold_moves[MAX_LINKS];
    longint unsigned hold_half[MAX_LINKS];
    longint unsigned holds_doubled = 0;
    longint unsigned holds_dropped = 0;
    tb_frag waiting[MAX_LINKS][$];
    bit head_waits[MAX_LINKS];

    // Slots and events
    bit slot_used[];
    logic [L1ID_W-1:0] slot_tag[];
    bit slot_voted[];
    logic [L1ID_W-1:0] voted_l1id;
    bit newest_valid;
    logic [L1ID_W-1:0] newest;
    tb_event events[bit [L1ID_W-1:0]];
    longint unsigned opened = 0;
    longint unsigned emitted = 0;
    bit xoff_seen = 1'b0;

    // Order and closure of timed-out records, judged when a test sets
    // tout_order
    bit tout_order = 1'b0;
    longint unsigned timeout_written = 0;
    longint unsigned last_record_end = 0;
    longint unsigned tout_judged = 0;
    longint unsigned last_xoff = 0;

    // Counters
    longint unsigned link_count[MAX_LINKS][LINK_COUNTERS];
    longint unsigned link_slack[MAX_LINKS][LINK_COUNTERS];
    tb_frag recent_placed[$];
    longint unsigned recent_placed_at[$];
    longint unsigned block_count[BLOCK_COUNTERS];

    // Decision table
    dec_entry_t entries[int unsigned];
    int unsigned issued;
    int unsigned outstanding[MAX_NODES];
    logic [DEC_DATA_W-1:0] dec_expect[$];
    rec_info_t records[$];
    bit allow_loss = 1'b0;

    // Decisions that a retry or an allocation may have overtaken, and the
    // discards left open between the outcomes of the two orders
    dec_seen_t dec_seen[int unsigned][$];
    dec_choice_t choices[int unsigned];
    int unsigned next_choice = 1;
    longint unsigned choices_made = 0;
    longint unsigned choices_retry = 0;
    longint unsigned choices_by_log = 0;
    longint unsigned choices_by_counters = 0;
    longint unsigned forwards_undone = 0;
    longint unsigned dec_held = 0;

    // Node health and overdue events
    bit node_alive[MAX_NODES];
    int unsigned node_misses[MAX_NODES];
    overdue_info_t overdue_log[$];
    longint unsigned last_dec_activity = 0;

    // A record is picked after the first beat of the third record before
    // it was accepted, so a node that died since then may still receive it
    longint unsigned dead_at[MAX_NODES];
    bit forced_miss[MAX_NODES];
    longint unsigned first_beats[$];
    longint unsigned late_dead_records = 0;

    // Retry outcomes judged against a settled view
    longint unsigned view_moved = 0;
    longint unsigned last_notice = 0;
    longint unsigned last_forced = 0;
    view_check_t view_pending[$];
    longint unsigned views_judged = 0;
    longint unsigned views_dropped = 0;

    // Node states that a record's pick may have seen
    node_change_t node_hist[MAX_NODES][$];
    change_ref_t dec_changes[$];
    longint unsigned change_ids = 0;
    choice_check_t choice_pending[$];
    longint unsigned choices_judged = 0;
    longint unsigned choices_second = 0;
    longint unsigned choices_dropped = 0;
    bit choice_off = 1'b0;

    // Cycles in which the record or request stream was stalled. The sweep
    // waits for notice room meanwhile, so they extend the overdue bound.
    longint unsigned stream_blocked = 0;
    longint unsigned blocked_at[int unsigned];

    // The block stamps an entry at its pick or retry, which the held
    // stream can put well before the model sees it
    longint unsigned stamp_slack[int unsigned];
    longint unsigned blocked_hist[$];

    // Targets of records and notices against NODE_CFG
    longint unsigned node_cfg_written[MAX_NODES];
    longint unsigned target_settle = 0;
    longint unsigned table_full_at = 0;
    bit table_was_full = 1'b0;
    longint unsigned targets_checked = 0;
    longint unsigned targets_unchecked = 0;
    longint unsigned flood_slack = 0;

    // Entries that left the sweep's overdue queue (forced, moved, or freed
    // by a decision once they could be overdue), and the count when each
    // entry could first be overdue. Each pass that an entry loses to a full
    // queue costs 32 of them, interface.rst 8.4.
    longint unsigned left_queue = 0;
    longint unsigned left_mark[int unsigned];

    // A write of OVERDUE makes older entries overdue from the write on
    longint unsigned overdue_from = 0;

    // Monitor selector. The copy decision is taken before the record's
    // first beat, so the FIFO fill is bounded from both sides.
    int unsigned mon_ready_pct = 100;
    int unsigned mon_count = 0;
    mon_cand mon_cands[$];
    mon_cand mon_seen[$];
    longint unsigned mon_written_hi = 0;
    longint unsigned mon_written_lo = 0;
    longint unsigned mon_received_beats = 0;
    longint unsigned mon_received_at_header = 0;
    longint unsigned mon_stall_start = 0;
    bit mon_header_stalled = 1'b0;
    longint unsigned mon_selected = 0;
    longint unsigned mon_copies = 0;
    longint unsigned mon_skips = 0;

    // Error log and per-node counters
    lrb_log_model log;

    // Request model of RoIB-R, when the testbench has one
    lrb_record_hook record_hook;

    function new(cfg_t cfg, int unsigned chip_count = 1, int unsigned chip_index = 0);
      this.cfg    = cfg;
      this.links  = cfg.links;
      this.slots  = cfg.slots;
      strap_count = chip_count;
      strap_index = chip_index;
      slot_used   = new[cfg.slots];
      slot_tag    = new[cfg.slots];
      slot_voted  = new[cfg.slots];
      log         = new(cfg);
      pin_reset();
    endfunction

    // ------------------------------------------------------------------------
    // Reports
    // ------------------------------------------------------------------------

    function void fail(string text);
      errors++;
      $error("model: %s", text);
    endfunction

    function void check(bit ok, string text);
      checks++;
      if (!ok) fail(text);
    endfunction

    function void note(string text);
      if (verbose) $display("model: %s", text);
    endfunction

    // ------------------------------------------------------------------------
    // Reset and flush
    // ------------------------------------------------------------------------

    function void clear_datapath();
      for (int k = 0; k < MAX_LINKS; k++) begin
        in_frag[k]         = 1'b0;
        garbage_pending[k] = 1'b0;
        frag_garbage[k]    = 1'b0;
        frag_oversize[k]   = 1'b0;
        frag_words[k].delete();
        last_valid[k]     = 1'b0;
        last_l1id[k]      = '0;
        last_marked[k]    = 1'b0;
        hold_kind[k]      = HOLD_NONE;
        held[k]           = null;
        cand_since[k]     = 0;
        hold_may_lapse[k] = 1'b0;
        hold_moves[k]     = 0;
        hold_half[k]      = 0;
        waiting[k].delete();
        head_waits[k] = 1'b0;
      end
      ref_valid      = 1'b0;
      ref_l1id       = '0;
      ref_moves      = 0;
      ref_prev_valid = 1'b0;
      ref_prev       = '0;
      foreach (slot_used[s]) begin
        slot_used[s]  = 1'b0;
        slot_tag[s]   = '0;
        slot_voted[s] = 1'b0;
      end
      voted_l1id   = '0;
      newest_valid = 1'b0;
      newest       = '0;
      events.delete();
      entries.delete();
      issued = 0;
      foreach (outstanding[n]) outstanding[n] = 0;
      dec_expect.delete();
      dec_seen.delete();
      foreach (node_alive[n]) begin
        node_alive[n]  = 1'b1;
        node_misses[n] = 0;
        dead_at[n]     = 0;
        forced_miss[n] = 1'b0;
      end
      first_beats.delete();
      blocked_at.delete();
      stamp_slack.delete();
      left_mark.delete();
      recent_placed.delete();
      recent_placed_at.delete();
      views_dropped += view_pending.size();
      view_pending.delete();
      foreach (node_hist[n]) node_hist[n].delete();
      dec_changes.delete();
      choices_dropped += choice_pending.size();
      choice_pending.delete();
      mon_count = 0;
      mon_written_hi = 0;
      mon_written_lo = 0;
      mon_received_beats = 0;
      mon_received_at_header = 0;
    endfunction

    function void pin_reset();
      written_count       = strap_count;
      written_index       = strap_index;
      written_from_straps = 1'b1;
      chip_held           = 1'b0;
      load_chip();
      regs.delete();
      regs[REG_CTRL] = '0;
      regs[REG_LINK_EN] = 32'((64'd1 << links) - 1);
      asm_en = MAX_LINKS'(regs[REG_LINK_EN]);
      asm_en_pending = 1'b0;
      regs[REG_EPOCH] = '0;
      regs[REG_START_WORD] = RST_START_WORD;
      regs[REG_END_WORD] = RST_END_WORD;
      regs[REG_HDR_MARKER] = RST_HDR_MARKER;
      regs[REG_HDR_SIZE] = RST_HDR_SIZE;
      regs[REG_FMT_VERSION] = RST_FMT_VERSION;
      regs[REG_SKID_MARGIN] = 32'(RST_SKID_MARGIN);
      regs[REG_TIMEOUT] = 32'(RST_TIMEOUT);
      regs[REG_SLOT_MARKS] = ((cfg.slots * 3 / 4) << 16) | (cfg.slots * 7 / 8);
      regs[REG_PAGE_MARKS] = ((cfg.pages / 4) << 16) | (cfg.pages / 8);
      regs[REG_DEC_MARKS] = dec_marks_reset();
      regs[REG_RESERVE] = (32'd8 << 16) | (4 * links);
      regs[REG_DEC_CTRL]    = (32'(RST_DEAD_MISSES) << 16) | (32'(RST_MAX_REASSIGN) << 12) |
                              32'(RST_OVERDUE);
      for (int k = 0; k < links; k++) regs[REG_SRC_ID+16'(4*k)] = k;
      for (int n = 0; n < cfg.nodes; n++) begin
        regs[REG_NODE_CFG+16'(4*n)] = (32'(RST_WEIGHT) << 8) | 32'(RST_CREDIT);
      end
      foreach (link_count[k, c]) link_count[k][c] = 0;
      foreach (link_slack[k, c]) link_slack[k][c] = 0;
      foreach (block_count[c]) block_count[c] = 0;
      foreach (node_cfg_written[n]) node_cfg_written[n] = 0;
      regs[REG_MON_SEL] = '0;
      regs[REG_MON_PRESCALE] = '0;
      flush_pending = 1'b0;
      loose_links = '0;
      records.delete();
      overdue_log.delete();
      mon_cands.delete();
      mon_seen.delete();
      log.pin_reset();
      if (record_hook != null) record_hook.datapath_reset(1'b0, 0);
      clear_datapath();
    endfunction

    // ------------------------------------------------------------------------
    // Chip count and index
    // ------------------------------------------------------------------------

    function bit chip_legal(int unsigned count, int unsigned index);
      return count >= 1 && count <= MAX_CHIPS && index < count;
    endfunction

    // New straps, read at the next pin reset or at once while in reset
    function void set_straps(int unsigned count, int unsigned index);
      strap_count = count;
      strap_index = index;
      if (in_reset) begin
        written_count       = count;
        written_index       = index;
        written_from_straps = 1'b1;
        load_chip();
      end
    endfunction

    // A legal CHIP write, as the register takes it. The datapath copies it
    // when the next reset or flush ends.
    function void write_chip(int unsigned count, int unsigned index);
      written_count       = count;
      written_index       = index;
      written_from_straps = 1'b0;
    endfunction

    // Copy taken by the datapath; illegal straps give a single chip
    function void load_chip();
      if (chip_legal(written_count, written_index)) begin
        chip_count = written_count;
        chip_index = written_index;
      end else begin
        chip_count = 1;
        chip_index = 0;
      end
    endfunction

    // The links stay held after the datapath leaves its reset when the
    // written value has N above 1 or is illegal, or, at the end of a flush,
    // when the copy in effect before the flush has N above 1. A pin reset
    // reloads the copy from the straps, so only the written value counts.
    function bit hold_at_release(bit after_flush = 1'b0);
      return !chip_legal(written_count, written_index) || written_count > 1 ||
          (after_flush && chip_count > 1);
    endfunction

    function logic [31:0] chip_value();
      return (32'(chip_index) << CHIP_INDEX_EFF_LSB) | (32'(chip_count) << CHIP_COUNT_EFF_LSB) |
          (32'(written_index & 4'hF) << CHIP_INDEX_LSB) |
          (32'(written_count & 5'h1F) << CHIP_COUNT_LSB);
    endfunction

    function bit owns(logic [L1ID_W-1:0] l1id);
      return l1id % chip_count == chip_index;
    endfunction

    // The datapath leaves a reset or flush with the written value in effect
    function void chip_release(longint unsigned now, bit after_flush = 1'b0);
      chip_held = hold_at_release(after_flush);
      load_chip();
      if (chip_held) begin
        held_since = now;
        note($sformatf("links held at %0d with N %0d, k %0d", now, chip_count, chip_index));
      end
    endfunction

    // Datapath out of the pin reset
    function void leave_reset(longint unsigned now);
      in_reset = 1'b0;
      chip_release(now);
    endfunction

    function void run_written(logic [31:0] wdata, logic [3:0] strb, longint unsigned now);
      if (!strb[0] || !wdata[CTRL_RUN]) return;
      if (wdata[CTRL_FLUSH] || flush_pending || in_reset || (written_from_straps && !chip_legal(
              written_count, written_index
          ))) begin
        note($sformatf("RUN ignored at %0d", now));
        return;
      end
      if (chip_held) note($sformatf("RUN releases the links at %0d", now));
      chip_held = 1'b0;
      run_at    = now;
    endfunction

    // A held release is seen only in STATUS, as XOFF stays raised
    function void status_read(logic [31:0] rdata, longint unsigned now);
      if (in_reset && !rdata[STATUS_DP_RESET] && hold_at_release()) begin
        leave_reset(now);
      end else if (flush_pending && rdata[STATUS_FLUSH_DONE] && !rdata[STATUS_DP_RESET] &&
                   hold_at_release(
              1'b1
          )) begin
        flush_done(now);
      end
      if (in_reset || flush_pending) return;
      check(rdata[STATUS_HELD] == chip_held, $sformatf(
            "STATUS 0x%08h at %0d: HELD %0b, model %0b", rdata, now, rdata[STATUS_HELD], chip_held
            ));
      if (chip_held)
        check(rdata[STATUS_BUSY], $sformatf("STATUS 0x%08h: BUSY low while held", rdata));
    endfunction

    function logic [31:0] dec_marks_reset();
      int unsigned hi;
      int unsigned lo;
      hi = (cfg.handles > 64) ? cfg.handles - 64 : 0;
      lo = (cfg.handles > 256) ? cfg.handles - 256 : 0;
      if (lo >= hi && hi > 0) lo = hi - 1;
      return (lo << 16) | hi;
    endfunction

    // Datapath reset of a flush: registers and counters stay
    function void flush_done(longint unsigned now);
      flush_pending = 1'b0;
      regs[REG_EPOCH] = (regs[REG_EPOCH] + 1) & 32'h3;
      regs[REG_CTRL][CTRL_FLUSH] = 1'b0;
      if (events.size() > 0) note($sformatf("flush drops %0d events", events.size()));
      flush_edge(now);

      // Copies not yet started are lost with the monitor FIFO
      foreach (mon_cands[i]) if (mon_cands[i].copy == COPY_MUST) mon_cands[i].copy = COPY_MAY;
      mon_resolve(1'b1);
      log.flush();
      if (record_hook != null) record_hook.datapath_reset(1'b1, 0);
      clear_datapath();
      chip_release(now, 1'b1);
    endfunction

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------

    function bit is_node_reg(logic [15:0] addr, logic [15:0] base);
      return addr >= base && addr < base + 16'(4 * cfg.nodes) && addr[1:0] == 0;
    endfunction

    function bit is_src_reg(logic [15:0] addr);
      return addr >= REG_SRC_ID && addr < REG_SRC_ID + 16'(4 * links) && addr[1:0] == 0;
    endfunction

    // Writable bits of a read-write register, or zero
    function logic [31:0] rw_mask(logic [15:0] addr);
      case (addr)
        REG_CTRL: return 32'h0000_0003;
        REG_LINK_EN: return 32'((64'd1 << links) - 1);
        REG_EPOCH: return 32'h0000_0003;
        REG_START_WORD, REG_END_WORD, REG_HDR_MARKER, REG_HDR_SIZE, REG_FMT_VERSION:
        return 32'hFFFF_FFFF;
        REG_SKID_MARGIN: return 32'h0000_03FF;
        REG_TIMEOUT: return 32'h0001_FFFF;
        REG_SLOT_MARKS: return 32'h01FF_01FF;
        REG_PAGE_MARKS: return 32'h3FFF_3FFF;
        REG_DEC_MARKS: return 32'h7FFF_7FFF;
        REG_RESERVE: return 32'h01FF_3FFF;
        REG_DEC_CTRL: return 32'h00FF_FFFF;
        REG_MON_SEL: return 32'h0003_FFFF;
        REG_MON_PRESCALE: return 32'h0000_FFFF;
        default: begin
          if (is_src_reg(addr)) return 32'hFFFF_FFFF;
          if (is_node_reg(addr, REG_NODE_CFG)) return 32'h0001_0FFF;
          return log.rw_mask(addr);
        end
      endcase
    endfunction

    function bit is_mapped(logic [15:0] addr);
      if (addr[1:0] != 0) return 1'b0;
      if (addr <= REG_CHIP) return 1'b1;
      if (addr >= REG_SLOTS_USED && addr <= REG_DEC_USED) return 1'b1;
      if (addr == REG_MON_SEL || addr == REG_MON_PRESCALE) return 1'b1;
      if (is_src_reg(addr) || is_node_reg(addr, REG_NODE_CFG)) return 1'b1;
      if (is_node_reg(addr, REG_NODE_STAT)) return 1'b1;
      if (addr >= REG_LINK_CNT && addr < REG_LINK_CNT + 16'(64 * links) &&
          addr[5:0] < 6'(4 * LINK_COUNTERS))
        return 1'b1;
      if (addr >= REG_BLOCK_CNT && addr < REG_BLOCK_CNT + 16'(4 * BLOCK_COUNTERS)) return 1'b1;
      if (log.is_mapped(addr)) return 1'b1;
      return 1'b0;
    endfunction

    function bit is_datapath_reg(logic [15:0] addr);
      return (addr >= REG_SLOTS_USED && addr <= REG_DEC_USED) || is_node_reg(addr, REG_NODE_STAT);
    endfunction

    function logic [31:0] reg_value(logic [15:0] addr);
      return regs.exists(addr) ? regs[addr] : '0;
    endfunction

    function logic [31:0] build_value();
      return (32'(cfg.robreq) << 24) | (32'($clog2(cfg.pages)) << 16) |
          (32'($clog2(cfg.slots)) << 8) | 32'(links);
    endfunction

    // Values that are fixed between accesses: identification and settings
    function bit predict_config(logic [15:0] addr, output logic [31:0] value,
                                output logic [31:0] care);
      care = 32'hFFFF_FFFF;
      if (addr == REG_ID) begin
        value = ID_VALUE;
        return 1'b1;
      end
      if (addr == REG_BUILD) begin
        value = build_value();
        return 1'b1;
      end
      if (addr == REG_CTRL) begin
        value = reg_value(addr);
        care  = 32'hFFFF_FFFE;
        return 1'b1;
      end
      if (addr == REG_CHIP) begin
        value = chip_value();
        return 1'b1;
      end
      if (rw_mask(addr) != 0) begin
        value = reg_value(addr);
        return 1'b1;
      end
      value = '0;
      return 1'b0;
    endfunction

    // Every completed APB access, as seen on the ports
    function void apb_access(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                             logic [31:0] rdata, bit slverr, longint unsigned now);
      logic [31:0] value;
      logic [31:0] care;
      logic [31:0] bytes;
      logic [31:0] mask;
      if (record_hook != null && record_hook.apb_access(
              write, addr, wdata, strb, rdata, slverr, in_reset || flush_pending, now
          )) begin
        return;
      end
      if (!is_mapped(addr)) begin
        check(slverr, $sformatf("access to unmapped 0x%04h completed without PSLVERR", addr));
        return;
      end
      if (!write) begin
        if (addr == REG_STATUS && !slverr) status_read(rdata, now);
        if (is_datapath_reg(addr) && (in_reset || flush_pending)) return;
        check(!slverr, $sformatf("read of 0x%04h completed with PSLVERR", addr));
        if (predict_config(addr, value, care)) begin
          check((rdata & care) === (value & care), $sformatf(
                "read of 0x%04h gave 0x%08h, expected 0x%08h", addr, rdata, value));
        end
        return;
      end
      if (addr == REG_CHIP) begin
        chip_access(wdata, strb, slverr, now);
        return;
      end
      if (slverr) begin
        if (!(is_datapath_reg(addr) && (in_reset || flush_pending))) begin
          fail($sformatf("write of 0x%08h to 0x%04h completed with PSLVERR", wdata, addr));
        end
        return;
      end
      mask = rw_mask(addr);
      if (addr == REG_NODE_REVIVE && strb[0] && wdata[7:0] < cfg.nodes) begin
        void'(node_change(wdata[7:0], now + CHOICE_REVIVE_SETTLE, now + CHOICE_REVIVE_SETTLE - 1));
        node_alive[wdata[7:0]]  = 1'b1;
        node_misses[wdata[7:0]] = 0;
        note($sformatf("node %0d revived at %0d", wdata[7:0], now));
      end
      if (mask == 0) return;
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      value = (reg_value(addr) & ~bytes) | (wdata & bytes);
      value &= mask;
      if (is_node_reg(addr, REG_NODE_CFG)) begin
        node_cfg_written[(addr-REG_NODE_CFG)/4] = now;
        last_dec_activity = now;
        void'(node_change(
            (addr - REG_NODE_CFG) / 4, now + CHOICE_CFG_SETTLE, now + CHOICE_CFG_SETTLE - 1
        ));
      end
      if (addr == REG_TIMEOUT && value > 32'(MAX_TIMEOUT)) value = 32'(MAX_TIMEOUT);
      if (addr == REG_TIMEOUT) timeout_written = now;
      if (addr == REG_LINK_EN) follow_link_en(now);
      if (addr == REG_MON_PRESCALE) mon_count = 0;
      if (addr == REG_CTRL) run_written(wdata, strb, now);
      if (addr == REG_CTRL && value[CTRL_FLUSH]) begin
        flush_pending = 1'b1;
        note($sformatf("flush written at %0d", now));
      end
      regs[addr] = value;
      if (addr == REG_DEC_CTRL) overdue_written(now);
      if (addr == REG_LINK_EN) begin
        asm_en_next    = MAX_LINKS'(value);
        asm_en_written = now;
        asm_en_pending = 1'b1;
      end
    endfunction

    // COUNT and INDEX change together, so both low byte strobes are needed
    function void chip_access(logic [31:0] wdata, logic [3:0] strb, bit slverr,
                              longint unsigned now);
      int unsigned count;
      int unsigned index;
      bit legal;
      count = wdata[CHIP_COUNT_LSB+:CHIP_COUNT_W];
      index = wdata[CHIP_INDEX_LSB+:CHIP_INDEX_W];
      legal = strb[0] && strb[1] && chip_legal(count, index);
      check(slverr == !legal, $sformatf(
            "CHIP write of 0x%08h with PSTRB 0x%h: PSLVERR %0b, expected %0b",
            wdata,
            strb,
            slverr,
            !legal
            ));
      if (!legal) return;
      write_chip(count, index);
      note($sformatf("CHIP written N %0d, k %0d at %0d", count, index, now));
    endfunction

    function logic [MAX_LINKS-1:0] link_en();
      return MAX_LINKS'(regs[REG_LINK_EN]);
    endfunction

    function longint unsigned timeout();
      return longint'(regs[REG_TIMEOUT]);
    endfunction

    // The link receivers follow LINK_EN, and the slots, the completion test,
    // the vote and the freshness of a link follow the assembler's copy
    function logic [MAX_LINKS-1:0] assembler_en();
      return asm_en;
    endfunction

    function int unsigned enabled_count();
      return $countones(assembler_en());
    endfunction

    // The copy takes a write from the cycle after it
    function void follow_link_en(longint unsigned now);
      if (!asm_en_pending || now <= asm_en_written) return;
      for (int k = 0; k < links; k++) begin
        if (!asm_en[k] && asm_en_next[k]) last_valid[k] = 1'b0;
      end
      asm_en = asm_en_next;
      asm_en_pending = 1'b0;
      completion_sweep(now);

      // Every fragment waiting for the vote is decided again
      for (int k = 0; k < links; k++) begin
        if (hold_kind[k] == HOLD_CANDIDATE && head_waits[k] && waiting[k].size() > 0) begin
          head_waits[k] = 1'b0;
          release_link(k, now);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Link receiver, interface.rst 4.2 and 4.3
    // ------------------------------------------------------------------------

    function void start_fragment(int k);
      log.fragment_start(k);
      in_frag[k] = 1'b1;
      frag_words[k].delete();
      frag_oversize[k]   = 1'b0;
      frag_garbage[k]    = garbage_pending[k];
      garbage_pending[k] = 1'b0;
    endfunction

    // Words keep arriving within the skid margin after a flush is written,
    // and the receivers take them until the datapath reset.
    function void link_word(int k, logic [WORD_W-1:0] data, bit ctrl, longint unsigned now);
      bit is_start;
      bit is_end;
      if (in_reset || chip_held) return;
      is_start = ctrl && data == regs[REG_START_WORD];
      is_end   = ctrl && data == regs[REG_END_WORD];
      if (!in_frag[k]) begin
        if (!link_en() [k]) return;
        if (is_start) begin
          start_fragment(k);
        end else begin
          link_count[k][LC_GARBAGE]++;
          log.garbage_word(k, now);
          garbage_pending[k] = 1'b1;
        end
        return;
      end
      if (is_start) begin
        end_fragment(k, 1'b1, now);
        if (link_en() [k]) start_fragment(k);
      end else if (is_end) begin
        end_fragment(k, 1'b0, now);
      end else if (frag_words[k].size() < FRAG_MAX_STORED) begin
        frag_words[k].push_back(data);
      end else begin
        frag_oversize[k] = 1'b1;
      end
    endfunction

    // Receive checks of a fragment, as the error log reports them
    function rx_check_t frag_check(tb_frag frag);
      rx_check_t check;
      check             = '0;
      check.marker_err  = frag.word(HDR_POS_MARKER) != regs[REG_HDR_MARKER];
      check.size_err    = frag.word(HDR_POS_SIZE) != regs[REG_HDR_SIZE];
      check.version_err = frag.word(HDR_POS_VERSION) != regs[REG_FMT_VERSION];
      check.src_id_err  = frag.word(HDR_POS_SRC_ID) != regs[REG_SRC_ID+16'(4*frag.link)];
      check.count_err   = frag.count_error;
      check.truncated   = frag.truncated;
      check.garbage     = frag.garbage;
      check.oversize    = frag.oversize;
      return check;
    endfunction

    function void log_placed(tb_frag frag, longint unsigned now);
      log.fragment_placed(frag.link, frag.l1id, frag_check(frag),
                          frag.dofl() || frag.status0[ES_DOFL], frag.evmm || frag.status0[ES_EVMM],
                          now);
    endfunction

    function void log_dropped(tb_frag frag, err_code_e code, longint unsigned now);
      log.fragment_dropped(frag.link, frag.l1id, frag_check(frag), code, now);
    endfunction

    function void end_fragment(int k, bit truncated, longint unsigned now);
      tb_frag             frag;
      int unsigned        n;
      logic        [63:0] s_count;
      logic        [63:0] d_count;
      int unsigned        status_at;
      in_frag[k] = 1'b0;
      n = frag_words[k].size();
      if (n < FRAG_MIN_STORED) begin
        link_count[k][LC_SHORT]++;
        log.short_fragment(k, now);
        note($sformatf("link %0d short fragment of %0d words", k, n));
        return;
      end
      frag = new();
      frag.link = k;
      frag.words = frag_words[k];
      frag.truncated = truncated;
      frag.oversize = frag_oversize[k];
      frag.garbage = frag_garbage[k];
      frag.loose = loose_links[k];
      frag.t_end = now;
      frag.header_error = frag.word(HDR_POS_MARKER) != regs[REG_HDR_MARKER] ||
          frag.word(HDR_POS_SIZE) != regs[REG_HDR_SIZE] || frag.word(HDR_POS_VERSION) !=
          regs[REG_FMT_VERSION] || frag.word(HDR_POS_SRC_ID) != regs[REG_SRC_ID+16'(4*k)];
      if (n < FRAG_HDR_WORDS + FRAG_TRL_WORDS) begin
        frag.count_error = 1'b1;
      end else begin
        s_count = 64'(frag.words[n-3]);
        d_count = 64'(frag.words[n-2]);
        frag.count_error = 64'(n) != 64'(FRAG_HDR_WORDS + FRAG_TRL_WORDS) + s_count + d_count;
      end
      frag.l1id  = frag.word(HDR_POS_L1ID);
      frag.bcid  = frag.word(HDR_POS_BCID) [BCID_W-1:0];
      frag.ttype = frag.word(HDR_POS_TTYPE) [TTYPE_W-1:0];
      if (frag.oversize || frag.truncated || frag.count_error) begin
        frag.status0      = '0;
        frag.status1      = '0;
        frag.status_count = 0;
        frag.data_first   = 1'b0;
      end else begin
        frag.status_count = frag.words[n-3];
        frag.data_first = frag.words[n-1][0];
        status_at = frag.data_first ? FRAG_HDR_WORDS + frag.words[n-2] : FRAG_HDR_WORDS;
        frag.status0 = (frag.status_count >= 1) ? frag.words[status_at] : '0;
        frag.status1 = (frag.status_count >= 2) ? frag.words[status_at+1] : '0;
      end
      note($sformatf(
           "link %0d fragment L1ID 0x%08h, %0d words, idte %0b dofl %0b at %0d",
           k,
           frag.l1id,
           n,
           frag.idte(),
           frag.dofl(),
           now
           ));
      log.fragment_end(k, frag.l1id);
      if (!truncated) end_seen[frag.l1id] = now;
      follow_link_en(now);
      judge(frag, now);
    endfunction

    // ------------------------------------------------------------------------
    // Sequence rules, interface.rst 5.3
    // ------------------------------------------------------------------------

    function bit near(logic [L1ID_W-1:0] x, logic [L1ID_W-1:0] y);
      return (x - y) < slots || (y - x) < slots;
    endfunction

    function logic [L1ID_W-1:0] after_ecr(logic [L1ID_W-1:0] l1id);
      return {l1id[31:24] + 8'd1, 24'h0};
    endfunction

    // G, the value G had before its last ECR step, and the first slot count
    // of L1IDs after the next ECR
    function bit in_window(logic [L1ID_W-1:0] l1id);
      if (!ref_valid) return 1'b0;
      if (near(l1id, ref_l1id)) return 1'b1;
      if (ref_prev_valid && near(l1id, ref_prev)) return 1'b1;
      return (l1id - after_ecr(ref_l1id)) < slots;
    endfunction

    // G keeps the newest in-sequence L1ID. A vote sets it outright and
    // leaves no earlier window behind, so every released tag outside the new
    // window counts as free.
    function void set_reference(logic [L1ID_W-1:0] l1id, bit by_vote);
      if (by_vote || !ref_valid) begin
        if (!ref_valid || l1id != ref_l1id) ref_moves++;
        ref_valid      = 1'b1;
        ref_l1id       = l1id;
        ref_prev_valid = 1'b0;
        return;
      end
      if (!serial_newer(l1id, ref_l1id)) return;
      ref_moves++;
      if (l1id[31:24] != ref_l1id[31:24]) begin
        ref_prev       = ref_l1id;
        ref_prev_valid = 1'b1;
      end
      ref_l1id = l1id;
    endfunction

    function bit is_fresh(int k);
      return !last_valid[k] || !in_window(last_l1id[k]);
    endfunction

    function void set_last(int k, logic [L1ID_W-1:0] l1id, bit marked);
      last_valid[k]  = 1'b1;
      last_l1id[k]   = l1id;
      last_marked[k] = marked;
    endfunction

    function void drop_window(tb_frag frag, longint unsigned now);
      link_count[frag.link][LC_WINDOW]++;
      log_dropped(frag, ERR_WINDOW, frag.t_end);
      note($sformatf("link %0d fragment 0x%08h dropped outside the window", frag.link, frag.l1id));
    endfunction

    function void place_in_sequence(tb_frag frag, longint unsigned now);
      set_last(frag.link, frag.l1id, 1'b0);
      set_reference(frag.l1id, 1'b0);
      place(frag, frag.l1id, 1'b0, now);
    endfunction

    // Placed at L + 1 with EVMM if that is in the window, otherwise dropped.
    // A next fragment that follows the first L1ID after an ECR from L moves
    // the placement there.
    function void place_next(tb_frag frag, longint unsigned now, bit from_hold, bit by_next = 1'b0,
                             logic [L1ID_W-1:0] next_l1id = '0);
      int k;
      logic [L1ID_W-1:0] x;
      k = frag.link;
      x = last_l1id[k] + 1;
      if (by_next && next_l1id == after_ecr(last_l1id[k]) + 1) x = after_ecr(last_l1id[k]);
      if (last_valid[k] && in_window(x)) begin
        set_last(k, x, 1'b0);
        place(frag, x, 1'b1, now, from_hold);
      end else begin
        drop_window(frag, now);
      end
    endfunction

    // Held fragment of link k, resolved by the next fragment at l1id
    function void resolve_ahead(int k, logic [L1ID_W-1:0] next_l1id, longint unsigned now);
      tb_frag h;
      logic [L1ID_W-1:0] ecr;
      h = held[k];
      hold_kind[k] = HOLD_NONE;
      held[k] = null;
      if (next_l1id == h.l1id + 1) begin
        set_last(k, h.l1id, 1'b0);
        place(h, h.l1id, 1'b0, now, 1'b1);
      end else if (next_l1id == last_l1id[k] + 2) begin
        set_last(k, last_l1id[k] + 1, 1'b0);
        place(h, last_l1id[k], 1'b1, now, 1'b1);
      end else if (next_l1id == after_ecr(last_l1id[k]) + 1) begin
        ecr = after_ecr(last_l1id[k]);
        set_last(k, ecr, 1'b0);
        place(h, ecr, 1'b1, now, 1'b1);
      end else begin
        set_last(k, h.l1id, 1'b1);
        place(h, h.l1id, 1'b1, now, 1'b1);
      end
    endfunction

    // Fragment held behind L, placed at L + 1 only when the next one is newer
    function void resolve_back(int k, logic [L1ID_W-1:0] next_l1id, longint unsigned now);
      tb_frag h;
      h = held[k];
      hold_kind[k] = HOLD_NONE;
      held[k] = null;
      if (serial_newer(next_l1id, last_l1id[k] + 1)) place_next(h, now, 1'b1, 1'b1, next_l1id);
      else drop_window(h, now);
    endfunction

    // The rules in table order. Without a vote, a fragment outside the
    // window goes to L + 1 and one ahead of L + 1 is placed at once. A
    // candidate judged again at its link's next fragment gets that L1ID.
    function void judge_rules(tb_frag frag, bit vote, longint unsigned now, bit lapsed = 1'b0,
                              bit by_next = 1'b0, logic [L1ID_W-1:0] next_l1id = '0);
      int k;
      logic [L1ID_W-1:0] x;
      logic [L1ID_W-1:0] last;
      bit fresh;
      k     = frag.link;
      x     = frag.l1id;
      last  = last_l1id[k];
      fresh = is_fresh(k);
      if (last_valid[k] && (x == last + 1 || x == after_ecr(last))) begin
        place_in_sequence(frag, now);
      end else if (fresh && in_window(x)) begin
        place_in_sequence(frag, now);
      end else if (!ref_valid || !in_window(x)) begin
        if (vote && assembler_en() [k]) begin
          enter_candidate(frag, now);
        end else if (vote && !ref_valid) begin
          note($sformatf("link %0d 0x%08h disabled while the reference is unset", k, x));
          drop_window(frag, now);
        end else if (!ref_valid) begin
          note($sformatf("link %0d 0x%08h sets the reference without a vote", k, x));
          place_in_sequence(frag, now);
        end else begin
          note($sformatf("link %0d 0x%08h outside the window, judged without a vote", k, x));
          if (lapsed) drop_window(frag, now);
          else place_next(frag, now, !vote, by_next, next_l1id);
        end
      end else if (serial_newer(x, last + 1)) begin
        if (vote) begin
          note($sformatf("link %0d holds 0x%08h after 0x%08h", k, x, last));
          hold_kind[k]      = HOLD_AHEAD;
          held[k]           = frag;
          cand_since[k]     = now;
          hold_may_lapse[k] = !serial_newer(ref_l1id, last);
          hold_moves[k]     = ref_moves;
          hold_half[k]      = 0;
        end else begin
          set_last(k, x, 1'b1);
          place(frag, x, 1'b1, now, 1'b1);
        end
      end else if (x == last) begin
        link_count[k][LC_DUP]++;
        log_dropped(frag, ERR_DUPLICATE, now);
        note($sformatf("link %0d repeats its last L1ID 0x%08h", k, x));
      end else if (!last_marked[k]) begin
        note($sformatf("link %0d 0x%08h behind 0x%08h, damaged", k, x, last));
        if (vote && last_valid[k] && in_window(last + 1)) begin
          // The hold time is kept in cand_since
          hold_kind[k]  = HOLD_BACK;
          held[k]       = frag;
          cand_since[k] = now;
        end else if (lapsed) begin
          drop_window(frag, now);
        end else begin
          place_next(frag, now, !vote, by_next, next_l1id);
        end
      end else begin
        place(frag, x, 1'b0, now, !vote);
      end
    endfunction

    function void enter_candidate(tb_frag frag, longint unsigned now);
      int k;
      k = frag.link;
      note($sformatf("link %0d 0x%08h is a candidate (reference 0x%08h)", k, frag.l1id, ref_l1id));
      hold_kind[k]  = HOLD_CANDIDATE;
      held[k]       = frag;
      cand_since[k] = now;
      try_acquire(frag.l1id, now);
    endfunction

    // A candidate that no vote took, judged again. A lapsed one never takes
    // L + 1.
    function void rejudge_candidate(int k, longint unsigned now, bit lapsed = 1'b1,
                                    bit by_next = 1'b0, logic [L1ID_W-1:0] next_l1id = '0);
      tb_frag h;
      h = held[k];
      hold_kind[k] = HOLD_NONE;
      held[k] = null;
      judge_rules(h, 1'b0, now, lapsed, by_next, next_l1id);
    endfunction

    function void drop_candidate(int k, longint unsigned now);
      tb_frag h;
      h = held[k];
      hold_kind[k] = HOLD_NONE;
      held[k] = null;
      drop_window(h, now);
    endfunction

    // Fragments that waited behind a candidate, in arrival order, up to one
    // that waits again
    function void release_link(int k, longint unsigned now);
      while (waiting[k].size() > 0 && !(hold_kind[k] == HOLD_CANDIDATE && head_waits[k])) begin
        tb_frag f;
        f = waiting[k].pop_front();
        head_waits[k] = 1'b0;
        decide(f, now);
      end
    endfunction

    function void release_waiting(longint unsigned now);
      for (int k = 0; k < links; k++) release_link(k, now);
    endfunction

    // Candidates less than the slot count from the L1ID, from more than half
    // the enabled links
    function void try_acquire(logic [L1ID_W-1:0] l1id, longint unsigned now);
      int unsigned agree;
      agree = 0;
      for (int k = 0; k < links; k++) begin
        if (assembler_en() [k] && hold_kind[k] == HOLD_CANDIDATE && near(held[k].l1id, l1id)) begin
          agree++;
        end
      end
      if (2 * agree <= enabled_count()) return;
      note($sformatf("reference acquired at 0x%08h by %0d links", l1id, agree));
      set_reference(l1id, 1'b1);

      // Every released slot is judged against the voted L1ID until it opens
      // again, and is free when its tag lies outside that L1ID's window
      foreach (slot_used[s]) begin
        if (slot_used[s] && !events.exists(slot_tag[s])) slot_voted[s] = 1'b1;
      end
      voted_l1id = l1id;
      for (int k = 0; k < links; k++) begin
        if (hold_kind[k] == HOLD_CANDIDATE && near(held[k].l1id, l1id)) begin
          tb_frag h;
          h            = held[k];
          hold_kind[k] = HOLD_NONE;
          held[k]      = null;
          set_last(k, h.l1id, 1'b0);
          place(h, h.l1id, 1'b0, now, 1'b1);
        end
      end
      for (int k = 0; k < links; k++) begin
        if (hold_kind[k] == HOLD_CANDIDATE) rejudge_candidate(k, now);
      end
      release_waiting(now);
    endfunction

    // A fragment behind a waiting one stays in its link's FIFO
    function void judge(tb_frag frag, longint unsigned now);
      if (waiting[frag.link].size() > 0) begin
        waiting[frag.link].push_back(frag);
        return;
      end
      decide(frag, now);
    endfunction

    // The link's next fragment at the decision
    function void decide(tb_frag frag, longint unsigned now);
      int k;
      logic [L1ID_W-1:0] candidate;
      k = frag.link;
      if (hold_kind[k] == HOLD_CANDIDATE) begin
        candidate = held[k].l1id;
        if (frag.l1id == candidate) begin
          link_count[k][LC_DUP]++;
          log_dropped(frag, ERR_DUPLICATE, now);
          note($sformatf("link %0d repeats its candidate 0x%08h", k, candidate));
          return;
        end
        if (frag.l1id == candidate + 1 || frag.l1id == after_ecr(candidate) || !ref_valid) begin
          note($sformatf("link %0d 0x%08h waits for the vote on 0x%08h", k, frag.l1id, candidate));
          waiting[k].push_front(frag);
          head_waits[k] = 1'b1;

          // The link's own candidate is counted again
          try_acquire(candidate, now);
          return;
        end
        if (!is_fresh(k) && !serial_newer(frag.l1id, last_l1id[k] + 1)) begin
          // Stale candidate, because the next fragment does not skip L + 1
          drop_candidate(k, now);
        end else begin
          rejudge_candidate(k, now, 1'b0, 1'b1, frag.l1id);
        end
      end else if (hold_kind[k] == HOLD_AHEAD) begin
        resolve_ahead(k, frag.l1id, now);
      end else if (hold_kind[k] == HOLD_BACK) begin
        resolve_back(k, frag.l1id, now);
      end
      judge_rules(frag, 1'b1, now);
    endfunction

    // ------------------------------------------------------------------------
    // Slots, interface.rst 5.1 and 5.4
    // ------------------------------------------------------------------------

    function int unsigned slot_of(logic [L1ID_W-1:0] l1id);
      return (l1id / chip_count) % slots;
    endfunction

    function logic [MAX_LINKS-1:0] required(tb_event ev);
      return ev.expected & assembler_en();
    endfunction

    function void note_newest(logic [L1ID_W-1:0] l1id);
      if (newest_valid && !serial_newer(l1id, newest)) return;
      newest_valid = 1'b1;
      newest = l1id;
    endfunction

    // A released slot whose tag lies outside the window is free for an L1ID
    // inside it
    function bit slot_free(int unsigned s, logic [L1ID_W-1:0] x);
      if (!slot_used[s]) return 1'b1;
      if (events.exists(slot_tag[s])) return 1'b0;
      if (slot_voted[s] && !near(slot_tag[s], voted_l1id)) return 1'b1;
      return in_window(x) && !in_window(slot_tag[s]);
    endfunction

    // Placed fragments, counted with the error bits of their summary
    function bit [LINK_COUNTERS-1:0] placed_counters(tb_frag frag);
      bit [LINK_COUNTERS-1:0] counters;
      counters = '0;
      if (frag.foreign) begin
        counters[LC_FOREIGN] = 1'b1;
        return counters;
      end
      counters[LC_FRAGS] = 1'b1;
      counters[LC_IDTE]  = frag.idte() || frag.status0[ES_IDTE];
      counters[LC_DOFL]  = frag.dofl() || frag.status0[ES_DOFL];
      counters[LC_EVMM]  = frag.evmm || frag.status0[ES_EVMM];
      return counters;
    endfunction

    function void count_placed(tb_frag frag, int delta);
      bit [LINK_COUNTERS-1:0] counters;
      counters = placed_counters(frag);
      for (int c = 0; c < LINK_COUNTERS; c++) begin
        if (counters[c]) link_count[frag.link][c] += delta;
      end
    endfunction

    // Placements of the last FLUSH_MARGIN cycles
    function void note_placed(tb_frag frag, longint unsigned now);
      while (recent_placed_at.size() > 0 && recent_placed_at[0] + FLUSH_MARGIN <= now) begin
        void'(recent_placed.pop_front());
        void'(recent_placed_at.pop_front());
      end
      recent_placed.push_back(frag);
      recent_placed_at.push_back(now);
    endfunction

    // Counts of the fragments placed near the end of a flush move to the
    // slack, because the block may lose them in the datapath reset
    function void flush_edge(longint unsigned now);
      foreach (recent_placed[i]) begin
        bit [LINK_COUNTERS-1:0] counters;
        if (recent_placed_at[i] + FLUSH_MARGIN <= now) continue;
        counters = placed_counters(recent_placed[i]);
        for (int c = 0; c < LINK_COUNTERS; c++) begin
          if (!counters[c]) continue;
          link_count[recent_placed[i].link][c]--;
          link_slack[recent_placed[i].link][c]++;
        end
        note($sformatf(
             "link %0d fragment 0x%08h placed %0d cycles before the flush ended",
             recent_placed[i].link,
             recent_placed[i].l1id,
             now - recent_placed_at[i]
             ));
      end
    endfunction

    function longint unsigned counter_slack(logic [15:0] addr);
      if (addr < REG_LINK_CNT || addr >= REG_LINK_CNT + 16'(64 * links)) return 0;
      return link_slack[(addr-REG_LINK_CNT)/64][((addr-REG_LINK_CNT)%64)/4];
    endfunction

    function void place(tb_frag frag, logic [L1ID_W-1:0] x, bit evmm, longint unsigned now,
                        bit from_hold = 1'b0);
      int k;
      int unsigned s;
      tb_event ev;
      k = frag.link;
      frag.evmm = evmm;
      note_newest(x);

      // Placement of another chip: counted and dropped, no slot
      if (!owns(x)) begin
        frag.foreign = 1'b1;
        count_placed(frag, 1);
        note_placed(frag, now);
        note($sformatf("link %0d placement at 0x%08h belongs to chip %0d", k, x, x % chip_count));
        return;
      end
      if (events.exists(x) && !events[x].closed) begin
        ev = events[x];
        if (ev.present[k] || ev.maybe[k]) begin
          link_count[k][LC_DUP]++;
          log_dropped(frag, ERR_DUPLICATE, now);
          note($sformatf("link %0d duplicate for 0x%08h", k, x));
          return;
        end
        ev.frag[k] = frag;
        count_placed(frag, 1);
        note_placed(frag, now);
        ev.held_join |= from_hold;
        if (now < ev.t_open + timeout() - EARLY_MARGIN) begin
          ev.present[k] = 1'b1;
          log_placed(frag, now);
        end else begin
          ev.maybe[k] = 1'b1;
        end
        note($sformatf("link %0d joins 0x%08h%s", k, x, ev.maybe[k] ? " (maybe)" : ""));
        completion_test(ev, now);
        return;
      end
      s = slot_of(x);
      if (!slot_free(s, x) && (slot_tag[s] == x || serial_newer(slot_tag[s], x))) begin
        link_count[k][LC_LATE]++;
        log_dropped(frag, ERR_LATE, now);
        note($sformatf("link %0d late for 0x%08h (slot tag 0x%08h)", k, x, slot_tag[s]));
        return;
      end
      ev            = new();
      ev.l1id       = x;
      ev.t_open     = now;
      ev.expected   = assembler_en();
      ev.present    = '0;
      ev.maybe      = '0;
      ev.frag[k]    = frag;
      ev.present[k] = 1'b1;
      ev.held_join  = from_hold;
      count_placed(frag, 1);
      note_placed(frag, now);
      log_placed(frag, now);
      events[x]    = ev;
      slot_used[s]  = 1'b1;
      slot_tag[s]   = x;
      slot_voted[s] = 1'b0;
      opened++;
      note($sformatf("link %0d opens 0x%08h at %0d", k, x, now));
      completion_test(ev, now);
    endfunction

    function void completion_test(tb_event ev, longint unsigned now);
      if (ev.closed) return;
      if ((ev.present & required(ev)) == required(ev)) begin
        ev.closed  = 1'b1;
        ev.tout    = 1'b0;
        ev.t_close = now;
        note($sformatf("0x%08h complete at %0d", ev.l1id, now));
      end
    endfunction

    function void completion_sweep(longint unsigned now);
      foreach (events[x]) completion_test(events[x], now);
    endfunction

    // Whether a fragment let go by a hold time-out at x lands without
    // opening a slot: it joins an open slot of x or is a duplicate there, or
    // is late at a closed event x or a slot whose tag is newer. A chip that
    // does not own x has no slot to look at and takes x when it is not newer
    // than G.
    function bit hold_lands(logic [L1ID_W-1:0] x);
      int unsigned s;
      if (!owns(x)) return ref_valid && !serial_newer(x, ref_l1id);
      if (events.exists(x) && !events[x].closed) return 1'b1;
      s = slot_of(x);
      return !slot_free(s, x) && (slot_tag[s] == x || serial_newer(slot_tag[s], x));
    endfunction

    // A hold that no next fragment resolved is let go after TIMEOUT when G
    // was not ahead of L and has not moved since, and otherwise after
    // 2 x TIMEOUT, never with EVMM and never marking L. Where another link
    // holds the same L1ID ahead as it is sent, or no other link is enabled,
    // it is placed at its own L1ID and every other link that holds that L1ID
    // follows it. Otherwise it never opens a slot: where it would, it is
    // dropped into WINDOW with L and its mark unchanged, and in every other
    // case L takes the held L1ID.
    function void hold_timeout(int k, bit doubled, longint unsigned now);
      logic [L1ID_W-1:0] x;
      logic [MAX_LINKS-1:0] others;
      bit shared;
      x = held[k].l1id;
      if (doubled) holds_doubled++;
      note($sformatf(
           "link %0d hold of 0x%08h timed out at %0d%s", k, x, now, doubled ? " (2 x TIMEOUT)" : ""
           ));
      shared = 1'b0;
      for (int j = 0; j < links; j++) begin
        if (j != k && hold_kind[j] == HOLD_AHEAD && held[j].l1id == x) shared = 1'b1;
      end
      others = assembler_en();
      others[k] = 1'b0;
      if (!shared && others != '0 && !hold_lands(x)) begin
        tb_frag h;
        h = held[k];
        hold_kind[k] = HOLD_NONE;
        held[k] = null;
        holds_dropped++;
        note($sformatf("link %0d hold of 0x%08h would open its slot alone", k, x));
        drop_window(h, now);
        return;
      end
      for (int j = 0; j < links; j++) begin
        tb_frag h;
        if (hold_kind[j] != HOLD_AHEAD || held[j].l1id != x) continue;
        h = held[j];
        hold_kind[j] = HOLD_NONE;
        held[j] = null;
        set_last(j, x, 1'b0);
        place(h, x, 1'b0, now, 1'b1);
      end
    endfunction

    // Three quarters of a slot's timeout, at which a held fragment is let go
    // into it. A short TIMEOUT brings it forward to TIMEOUT minus the slot
    // count, and to the opening of the slot when TIMEOUT is at most the slot
    // count.
    function longint unsigned release_age();
      if (timeout() <= slots) return 0;
      if (timeout() < 4 * slots) return timeout() - slots;
      return timeout() * 3 / 4;
    endfunction

    // Held fragments released at three quarters of the slot's timeout or on
    // their hold time-out, and slots closed on their timeout
    function void tick(longint unsigned now);
      int unsigned lapsed[$];
      follow_link_en(now);
      if (in_reset || flush_pending) return;
      if (now % 1024 == 0) overdue_tick(now);
      if (now % 256 == 0) begin
        blocked_hist.push_back(stream_blocked);
        if (blocked_hist.size() > 512) void'(blocked_hist.pop_front());
      end
      view_commit(now, 1'b0);
      choice_commit(now, 1'b0);
      for (int k = 0; k < links; k++) begin
        if (hold_kind[k] == HOLD_AHEAD) begin
          logic [L1ID_W-1:0] x;
          x = held[k].l1id;
          if (events.exists(
                  x
              ) && !events[x].closed &&
                  now >= events[x].t_open + release_age() + RELEASE_MARGIN) begin
            tb_frag h;
            h = held[k];
            hold_kind[k] = HOLD_NONE;
            held[k] = null;
            set_last(k, x, 1'b0);
            note($sformatf("link %0d hold of 0x%08h released at %0d", k, x, now));
            place(h, x, 1'b0, now, 1'b1);
          end else if (hold_may_lapse[k] && hold_moves[k] == ref_moves) begin
            if (now >= cand_since[k] + timeout()) hold_timeout(k, 1'b0, now);
          end else if (hold_half[k] == 0) begin
            // The second TIMEOUT counts from the end of the first, which a
            // write of TIMEOUT below the hold's age ends at once
            if (now >= cand_since[k] + timeout()) begin
              hold_half[k] = (cand_since[k] + timeout() + 8 > now) ? cand_since[k] + timeout() : now;
            end
          end else if (now >= hold_half[k] + timeout()) begin
            hold_timeout(k, 1'b1, now);
          end
        end else if (hold_kind[k] == HOLD_BACK) begin
          logic [L1ID_W-1:0] x;
          x = last_l1id[k] + 1;
          if (events.exists(
                  x
              ) && !events[x].closed &&
                  now >= events[x].t_open + release_age() + RELEASE_MARGIN) begin
            tb_frag h;
            h = held[k];
            hold_kind[k] = HOLD_NONE;
            held[k] = null;
            note($sformatf("link %0d fragment behind L released into 0x%08h at %0d", k, x, now));
            place_next(h, now, 1'b1);
          end else if (now >= cand_since[k] + timeout()) begin
            tb_frag h;
            h = held[k];
            hold_kind[k] = HOLD_NONE;
            held[k] = null;
            drop_window(h, now);
          end
        end else if (hold_kind[k] == HOLD_CANDIDATE && now >= cand_since[k] + timeout()) begin
          lapsed.push_back(k);
        end
      end

      // Candidates due at this tick lapse before any link moves on
      foreach (lapsed[i]) begin
        note($sformatf(
             "link %0d candidate 0x%08h lapses at %0d", lapsed[i], held[lapsed[i]].l1id, now));
        rejudge_candidate(lapsed[i], now);
      end
      if (lapsed.size() > 0) release_waiting(now);
      foreach (events[x]) begin
        tb_event ev;
        ev = events[x];
        if (!ev.closed && now > ev.t_open + timeout() + 2 * slots + 5 + LATE_MARGIN) begin
          ev.closed  = 1'b1;
          ev.tout    = 1'b1;
          ev.t_close = now;
          note($sformatf("0x%08h timed out at %0d", ev.l1id, now));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Records, interface.rst 6
    // ------------------------------------------------------------------------

    function void check_record(beat_q_t beats, longint unsigned now);
      rec_hdr0_t hdr;
      follow_link_en(now);
      hdr = rec_hdr0_t'(beats[0].data);
      if (hdr.kind == KIND_NOTICE) begin
        notice(beats, now);
        return;
      end
      check(hdr.kind == KIND_RECORD, $sformatf("header kind %0d, L1ID 0x%08h", hdr.kind, hdr.l1id));
      mon_record(beats, now);
      if (!events.exists(hdr.l1id)) begin
        if (loose_mode) begin
          loose_record(beats, now);
          return;
        end
        fail($sformatf(
             "record for L1ID 0x%08h that no slot holds (never opened, or left twice)", hdr.l1id));
        return;
      end
      compare_record(events[hdr.l1id], beats, now);
    endfunction

    function void loose_record(beat_q_t beats, longint unsigned now);
      rec_hdr0_t   hdr;
      rec_info_t   info;
      int unsigned length;
      hdr = rec_hdr0_t'(beats[0].data);
      length = REC_HDR_BEATS;
      for (int k = 0; k < links; k++) begin
        if (hdr.present[k] && beats.size() > 1) length += ceil4(beats[1].data[8*k+:8]);
      end
      check(hdr.beats == beats.size() && length == beats.size(), $sformatf(
            "record L1ID 0x%08h: %0d beats, length field %0d, word counts give %0d",
            hdr.l1id,
            beats.size(),
            hdr.beats,
            length
            ));
      check((hdr.present & ~loose_links) == 0, $sformatf(
            "record L1ID 0x%08h of unknown event with links 0x%04h", hdr.l1id, hdr.present));
      block_count[BC_RECORDS]++;
      if (hdr.tout) block_count[BC_TOUT_RECORDS]++;
      loose_records++;
      info.l1id    = hdr.l1id;
      info.handle  = hdr.handle;
      info.node    = beats[0].dest;
      info.gen     = hdr.gen;
      info.epoch   = hdr.epoch;
      info.tout    = hdr.tout;
      info.present = hdr.present;
      info.missing = hdr.missing;
      for (int k = 0; k < MAX_LINKS; k++)
      info.summary[k] = beats.size() > 2 ? beats[2].data[8*k+:8] : '0;
      info.cycle = now;
      records.push_back(info);
      if (record_hook != null) record_hook.loose_record(beats, now);
      note($sformatf("record L1ID 0x%08h of an event lost to a full FIFO", hdr.l1id));
    endfunction

    function bit has_loose(tb_event ev);
      for (int k = 0; k < links; k++) begin
        if ((ev.present[k] || ev.maybe[k]) && ev.frag[k] != null && ev.frag[k].loose) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void compare_record(tb_event ev, beat_q_t beats, longint unsigned now);
      rec_hdr0_t hdr;
      rec_hdr0_t want;
      logic [MAX_LINKS-1:0] present;
      logic [MAX_LINKS-1:0] missing;
      logic [BCID_W-1:0] event_bcid;
      logic [TTYPE_W-1:0] event_ttype;
      logic [7:0] summary[MAX_LINKS];
      logic [BEAT_W-1:0] counts;
      logic [BEAT_W-1:0] summaries;
      int unsigned length;
      int unsigned index;
      bit tout;
      bit found;
      string where;
      rec_info_t info;

      hdr = rec_hdr0_t'(beats[0].data);
      where = $sformatf("record L1ID 0x%08h", ev.l1id);

      // Links present, the open ones decided by the record
      present = ev.present | (hdr.present & ev.maybe);
      if (page_cut_allowed && beats.size() > 1) apply_page_cuts(ev, present, beats[1].data, where);
      check((hdr.present & ~present) == 0, $sformatf(
            "%s: links 0x%04h present that never joined (model 0x%04h, maybe 0x%04h)",
            where,
            hdr.present,
            ev.present,
            ev.maybe
            ));
      for (int k = 0; k < links; k++) begin
        if (ev.maybe[k] && !hdr.present[k]) begin
          link_count[k][LC_LATE]++;
          count_placed(ev.frag[k], -1);
          log_dropped(ev.frag[k], ERR_LATE, ev.frag[k].t_end);
        end else if (ev.maybe[k]) begin
          log_placed(ev.frag[k], ev.frag[k].t_end);
        end
      end
      tout = (present & required(ev)) != required(ev);
      if (tout && !ev.closed) begin
        check(now + EARLY_MARGIN >= ev.t_open + timeout(), $sformatf(
              "%s: closed with TOUT %0d cycles after opening, timeout %0d",
              where,
              now - ev.t_open,
              timeout()
              ));
      end
      missing = tout ? (required(ev) & ~present) : '0;

      // Event BCID by majority, ties to the lowest link
      found = 1'b0;
      event_bcid = '0;
      event_ttype = '0;
      begin
        int unsigned best;
        best = 0;
        for (int k = 0; k < links; k++) begin
          int unsigned votes;
          if (!present[k]) continue;
          votes = 0;
          for (int j = 0; j < links; j++) begin
            if (present[j] && ev.frag[j].bcid == ev.frag[k].bcid) votes++;
          end
          if (votes > best) begin
            best = votes;
            event_bcid = ev.frag[k].bcid;
            event_ttype = ev.frag[k].ttype;
          end
        end
      end

      // Link fields
      counts = '0;
      summaries = '0;
      length = REC_HDR_BEATS;
      for (int k = 0; k < MAX_LINKS; k++) begin
        summary[k] = '0;
        if (k >= links || !present[k]) continue;
        begin
          tb_frag f;
          f = ev.frag[k];
          summary[k][ES_BCMM] = (f.bcid != event_bcid) || f.status0[0];
          summary[k][ES_EVMM] = f.evmm || f.status0[1];
          summary[k][ES_TOUT] = f.status0[2];
          summary[k][ES_IDTE] = f.idte() || f.status0[3];
          summary[k][ES_DOFL] = f.dofl() || f.status0[4];
          summary[k][ES_LRS] = f.status1[STATUS1_LRS_BIT];
          counts[8*k+:8] = 8'(f.words.size());
          summaries[8*k+:8] = summary[k];
          length += ceil4(f.words.size());
        end
      end

      // Loose links take their word counts from the record
      for (int k = 0; k < links; k++) begin
        if (present[k] && ev.frag[k].loose) begin
          length -= ceil4(ev.frag[k].words.size());
          length += ceil4(beats.size() > 1 ? beats[1].data[8*k+:8] : 0);
          counts[8*k+:8] = beats[1].data[8*k+:8];
          summaries[8*k+:8] = beats[2].data[8*k+:8];
        end
      end

      want         = '0;
      want.l1id    = ev.l1id;
      want.bcid    = event_bcid;
      want.ttype   = event_ttype;
      want.handle  = hdr.handle;
      want.gen     = '0;
      want.epoch   = EPOCH_W'(regs[REG_EPOCH]);
      want.tout    = tout;
      want.node    = beats[0].dest;
      want.present = present;
      want.missing = missing;
      want.kind    = KIND_RECORD;
      want.beats   = REC_BEATS_W'(length);
      if (has_loose(ev)) begin
        want.bcid    = hdr.bcid;
        want.ttype   = hdr.ttype;
        want.tout    = hdr.tout;
        want.missing = hdr.missing;
        tout         = hdr.tout;
      end
      check(hdr === want, $sformatf(
            "%s: header beat 0\n  seen %s\n  want %s", where, hdr0_text(hdr), hdr0_text(want)));
      check(beats.size() == length, $sformatf(
            "%s: %0d beats, expected %0d", where, beats.size(), length));
      if (beats.size() < REC_HDR_BEATS) return;
      check(
          beats[1].data === counts, $sformatf(
          "%s: header beat 1 (word counts) 0x%032h, expected 0x%032h", where, beats[1].data, counts
          ));
      check(beats[2].data === summaries, $sformatf(
            "%s: header beat 2 (error summaries) 0x%032h, expected 0x%032h",
            where,
            beats[2].data,
            summaries
            ));
      foreach (beats[b]) begin
        if (beats[b].dest != beats[0].dest) begin
          fail($sformatf(
               "%s: TDEST %0d on beat %0d, %0d on beat 0", where, beats[b].dest, b, beats[0].dest));
          break;
        end
      end
      for (int b = 0; b < REC_HDR_BEATS; b++) begin
        check(beats[b].keep == '1, $sformatf(
              "%s: TKEEP 0x%04h on header beat %0d", where, beats[b].keep, b));
      end

      // Fragments in link order
      index = REC_HDR_BEATS;
      for (int k = 0; k < links; k++) begin
        tb_frag f;
        if (!present[k]) continue;
        f = ev.frag[k];
        if (f.loose) begin
          index = compare_loose(f, beats, index, where);
        end else begin
          index = compare_fragment(f, beats, index, where);
        end
      end

      // Counters
      block_count[BC_RECORDS]++;
      if (tout) block_count[BC_TOUT_RECORDS]++;
      begin
        logic [MAX_LINKS-1:0] bcmm;
        bcmm = '0;
        for (int k = 0; k < links; k++) begin
          if (present[k] && ev.frag[k].bcid != event_bcid) link_count[k][LC_BCMM]++;
          if (missing[k]) link_count[k][LC_MISSING]++;
          bcmm[k] = present[k] && ev.frag[k].bcid != event_bcid;
        end
        log.record_out(ev.l1id, beats[0].dest, tout, missing, bcmm, now);
      end

      // Order of records whose events completed well apart
      if (ev.closed && !ev.tout && !tout) begin
        foreach (events[x]) begin
          tb_event other;
          other = events[x];
          if (other != ev && other.closed && !other.tout && !other.held_join && !ev.held_join &&
              !has_loose(
                  other
              ) && !has_loose(
                  ev
              ) && other.t_close + ORDER_MARGIN < ev.t_close &&
                  (!xoff_seen || last_xoff + 1024 < other.t_close)) begin
            fail($sformatf(
                 "%s (complete at %0d) left before 0x%08h (complete at %0d)",
                 where,
                 ev.t_close,
                 other.l1id,
                 other.t_close
                 ));
          end
        end
      end

      info.l1id    = ev.l1id;
      info.handle  = hdr.handle;
      info.node    = beats[0].dest;
      info.gen     = hdr.gen;
      info.epoch   = hdr.epoch;
      info.tout    = hdr.tout;
      info.present = hdr.present;
      info.missing = hdr.missing;
      foreach (summary[k]) info.summary[k] = beats[2].data[8*k+:8];
      info.cycle = now;
      info.completed = (ev.closed && !ev.tout) ? ev.t_close : 0;
      records.push_back(info);
      if (record_hook != null) record_hook.record_out(ev, present, beats, now);
      if (tout_order) tout_record(ev, tout, beats, now);
      events.delete(ev.l1id);
      emitted++;
      note($sformatf(
           "%s checked, %0d beats, node %0d, handle %0d",
           where,
           beats.size(),
           beats[0].dest,
           hdr.handle
           ));
    endfunction

    // A fragment refused a page keeps the whole pages it had, interface.rst
    // 10.3. A shorter word count that is not a whole number of pages is left
    // to the word comparison, which then fails.
    function void apply_page_cuts(tb_event ev, logic [MAX_LINKS-1:0] present,
                                  logic [BEAT_W-1:0] counts, string where);
      for (int k = 0; k < links; k++) begin
        tb_frag f;
        int unsigned kept;
        if (!present[k] || ev.frag[k] == null || ev.frag[k].loose) continue;
        f = ev.frag[k];
        kept = counts[8*k+:8];
        if (kept >= f.words.size() || kept % PAGE_WORDS != 0) continue;
        count_placed(f, -1);
        if (ev.present[k] && !f.oversize) log.page_cut(k, f.l1id, f.t_end);
        while (f.words.size() > kept) void'(f.words.pop_back());
        f.page_cut     = 1'b1;
        f.status0      = '0;
        f.status1      = '0;
        f.status_count = 0;
        f.data_first   = 1'b0;
        count_placed(f, 1);
        page_cuts++;
        note($sformatf("%s: link %0d cut to %0d words by the page store", where, k, kept));
      end
    endfunction

    function int unsigned compare_fragment(tb_frag f, beat_q_t beats, int unsigned index,
                                           string where);
      int unsigned n;
      n = f.words.size();
      for (int b = 0; b < ceil4(n); b++) begin
        logic [BEAT_W-1:0] data;
        logic [KEEP_W-1:0] keep;
        data = '0;
        keep = '0;
        for (int w = 0; w < WORDS_PER_BEAT; w++) begin
          if (4 * b + w < n) begin
            data[32*w+:32] = f.words[4*b+w];
            keep[4*w+:4]   = 4'hF;
          end
        end
        if (index >= beats.size()) return index;
        check(beats[index].data === data && beats[index].keep === keep, $sformatf(
              "%s: link %0d beat %0d of its fragment\n  seen 0x%032h keep 0x%04h\n  want 0x%032h keep 0x%04h",
              where,
              f.link,
              b,
              beats[index].data,
              beats[index].keep,
              data,
              keep
              ));
        index++;
      end
      return index;
    endfunction

    // Fragment that a full FIFO may have cut: its words must be a subsequence
    // of those sent, and a shortened one must carry DOFL.
    function int unsigned compare_loose(tb_frag f, beat_q_t beats, int unsigned index,
                                        string where);
      int unsigned n;
      int unsigned pos;
      logic [WORD_W-1:0] seen[$];
      n = beats[1].data[8*f.link+:8];
      for (int b = 0; b < ceil4(n) && index < beats.size(); b++) begin
        for (int w = 0; w < WORDS_PER_BEAT; w++) begin
          if (4 * b + w < n) seen.push_back(beats[index].data[32*w+:32]);
        end
        index++;
      end
      pos = 0;
      foreach (seen[i]) begin
        while (pos < f.words.size() && f.words[pos] != seen[i]) pos++;
        if (pos >= f.words.size()) break;
        pos++;
      end
      check(pos <= f.words.size() && (seen.size() == 0 || pos > 0), $sformatf(
            "%s: link %0d words are not a subsequence of those sent", where, f.link));
      if (n < f.words.size()) begin
        check(beats[2].data[8*f.link+ES_DOFL], $sformatf(
              "%s: link %0d lost %0d words without DOFL", where, f.link, f.words.size() - n));
      end
      return index;
    endfunction

    function string hdr0_text(rec_hdr0_t h);
      return $sformatf(
          "l1id %08h bcid %03h ttype %02h handle %0d gen %0d epoch %0d tout %0b node %0d present %04h missing %04h kind %0d beats %0d rsvd %0d",
          h.l1id,
          h.bcid,
          h.ttype,
          h.handle,
          h.gen,
          h.epoch,
          h.tout,
          h.node,
          h.present,
          h.missing,
          h.kind,
          h.beats,
          h.rsvd
      );
    endfunction

    // ------------------------------------------------------------------------
    // Dispatch and decisions, interface.rst 7 and 8
    // ------------------------------------------------------------------------

    // First beat of a record, taken as its dispatch: a node can answer
    // before the record's last beat.
    function void record_header(beat_t beat, longint unsigned now);
      rec_hdr0_t hdr;
      hdr = rec_hdr0_t'(beat.data);
      if (hdr.kind != KIND_RECORD) return;
      mon_received_at_header = mon_received_beats;
      mon_header_stalled = mon_ready_pct == 0 && now > mon_stall_start + 64;
      dispatched(hdr.l1id, hdr, beat.dest, now);
    endfunction

    function void dispatched(logic [L1ID_W-1:0] l1id, rec_hdr0_t hdr, logic [NODE_W-1:0] node,
                             longint unsigned now);
      int unsigned h;
      longint unsigned pick_floor;
      h = hdr.handle;
      pick_floor = (first_beats.size() >= 3) ? first_beats[first_beats.size()-3] : 0;
      first_beats.push_back(now);
      if (first_beats.size() > 3) void'(first_beats.pop_front());
      view_activity(now);
      check(node < cfg.nodes, $sformatf("record 0x%08h to node %0d", l1id, node));

      // The model declares a death no earlier than the block does
      if (!node_alive[node] && dead_at[node] >= pick_floor) begin
        late_dead_records++;
        note($sformatf(
             "record 0x%08h to node %0d, dead since %0d and picked after %0d",
             l1id,
             node,
             dead_at[node],
             pick_floor
             ));
      end else begin
        check(node_alive[node], $sformatf(
              "record 0x%08h to node %0d, dead since %0d, picked after %0d",
              l1id,
              node,
              dead_at[node],
              pick_floor
              ));
      end
      check_target(node, $sformatf("record 0x%08h", l1id), pick_floor);
      judge_choice(node, pick_floor, l1id, now);
      check(h < cfg.handles, $sformatf("record 0x%08h handle %0d beyond the table", l1id, h));
      if (entries.exists(h) && entries[h].valid) begin
        fail($sformatf(
             "record 0x%08h takes handle %0d, still held by 0x%08h", l1id, h, entries[h].l1id));
      end
      if (h >= issued) begin
        check(h == issued, $sformatf(
              "record 0x%08h takes fresh handle %0d, expected %0d", l1id, h, issued));
        issued = h + 1;
      end
      entries[h] = '{
          valid: 1'b1,
          l1id: l1id,
          node: node,
          gen: '0,
          epoch: EPOCH_W'(regs[REG_EPOCH]),
          t_assign: now,
          reassigns: 0,
          late_reported: 1'b0
      };
      if (entries.size() >= cfg.handles) begin
        table_was_full = 1'b1;
        table_full_at  = now;
      end
      allocation_race(h, pick_floor, now);
      blocked_at[h]  = stream_blocked;
      stamp_slack[h] = blocked_within(overdue_min_age(), now) + 1024;
      if (now - pick_floor < stamp_slack[h]) stamp_slack[h] = now - pick_floor;
      node_charge(node);
      last_dec_activity = now;
      log.dispatched(node);
    endfunction

    // Checked and counted in the cycle it is accepted on the port. A decision
    // that a flush finds in the input stage is still checked, counted and
    // logged, so the flush needs no case of its own here.
    function void decision_in(logic [DEC_DATA_W-1:0] raw, longint unsigned now);
      dec_word_t   word;
      dec_word_t   out;
      dec_seen_t   seen;
      int unsigned h;
      word = dec_word_t'(raw);
      h = word.handle;
      block_count[BC_DEC_IN]++;
      last_dec_activity = now;
      seen.cycle        = now;
      seen.word         = word;
      seen.choice       = 0;
      seen.held_at      = dec_held;
      seen.blocked_at   = stream_blocked;
      if (entries.exists(h)) seen.entry = entries[h];
      seen.misses = 0;
      seen.marked = left_mark.exists(h);
      seen.mark = seen.marked ? left_mark[h] : 0;
      seen.beat = '0;
      seen.outcome =
          judge_decision(word, h < issued, entries.exists(h) && entries[h].valid, seen.entry);
      if (seen.outcome != DEC_FORWARD) begin
        count_discard(err_code_e'(seen.outcome), word, now);
      end else begin
        seen.misses = node_misses[entries[h].node];
        log.decision_forwarded(entries[h].node);
        out        = word;
        out.forced = 1'b0;
        out.l1id   = entries[h].l1id;
        out.node   = entries[h].node;
        out.gen    = entries[h].gen;
        out.epoch  = entries[h].epoch;
        seen.beat  = out;
        dec_expect.push_back(out);
        dec_changes.push_back('{node: entries[h].node,
                              id: node_change(entries[h].node, now, CHOICE_NEVER)});
        if (outstanding[entries[h].node] > 0) outstanding[entries[h].node]--;
        node_misses[entries[h].node] = 0;
        if (left_mark.exists(h)) begin
          left_queue++;
          left_mark.delete(h);
        end
        entries.delete(h);
        block_count[BC_DEC_FORWARDED]++;
        note($sformatf("decision handle %0d forwarded", h));
      end

      // Kept for the races with a retry or an allocation of the entry
      if (h < cfg.handles) begin
        if (dec_seen.exists(h)) begin
          while (dec_seen[h].size() > 0 && dec_seen[h][0].cycle + SEEN_SPAN < now) begin
            void'(dec_seen[h].pop_front());
          end
        end
        dec_seen[h].push_back(seen);
      end
    endfunction

    // Checks of interface.rst 8.2 against one state of the entry
    function int judge_decision(dec_word_t word, bit known, bit valid, dec_entry_t entry);
      if (!known) return ERR_DEC_UNKNOWN;
      if (!valid) return ERR_DEC_DUPLICATE;
      if (word.l1id != entry.l1id || word.gen != entry.gen || word.epoch != entry.epoch) begin
        return ERR_DEC_STALE;
      end
      if (word.node != entry.node) return ERR_DEC_WRONG_NODE;
      return DEC_FORWARD;
    endfunction

    function int unsigned discard_index(err_code_e code);
      case (code)
        ERR_DEC_UNKNOWN:   return BC_DEC_UNKNOWN;
        ERR_DEC_STALE:     return BC_DEC_STALE;
        ERR_DEC_DUPLICATE: return BC_DEC_DUPLICATE;
        default:           return BC_DEC_WRONG_NODE;
      endcase
    endfunction

    function void count_discard(err_code_e code, dec_word_t word, longint unsigned now);
      block_count[discard_index(code)]++;
      log.decision_discarded(code, word.node, word.l1id, now);
      note($sformatf("decision handle %0d: %s", word.handle, code.name()));
    endfunction

    // ------------------------------------------------------------------------
    // Decisions against retries and allocations, interface.rst 12
    // ------------------------------------------------------------------------

    // Cycles between record picks, and so between allocations while the
    // table has a free entry: G + R + 1
    function longint unsigned pick_spacing();
      return longint'(scan_groups() + scan_delay() + 1);
    endfunction

    // Cycles from a decision's acceptance to its check. Allocations take
    // cycles from the stage too, at most one per pick spacing.
    function longint unsigned stage_window(dec_seen_t seen);
      longint unsigned cycles;
      longint unsigned spacing;
      cycles  = RACE_STAGE + (dec_held - seen.held_at);
      spacing = pick_spacing();
      cycles  = (cycles * spacing + spacing - 2) / (spacing - 1);

      // With the table full, the records picked ahead are allocated as
      // entries free, so their allocations can come back to back
      if (table_was_full && seen.cycle <= table_full_at + cycles) cycles += RACE_RECORDS;
      return cycles;
    endfunction

    // Longest time from a decision's acceptance to the forced accept or
    // notice of a retry that the table took ahead of it
    function longint unsigned retry_window(dec_seen_t seen, bit forced);
      longint unsigned stage;
      longint unsigned records;
      stage = stage_window(seen);
      if (forced) return stage + RACE_PIPE + RACE_FIFO + (dec_held - seen.held_at);
      records = RACE_RECORDS * (3 + 16 * links);
      return stage + RACE_PIPE + 2 + records + (stream_blocked - seen.blocked_at);
    endfunction

    // Takes a discard out of the counts until its code is settled
    function void open_choice(int unsigned h, int index, err_code_e other);
      dec_seen_t   seen;
      err_code_e   first;
      int unsigned id;
      seen = dec_seen[h][index];
      first = err_code_e'(seen.outcome);
      id = next_choice++;
      choices[id] = '{
          first: first,
          second: other,
          node: seen.word.node,
          l1id: seen.word.l1id,
          cycle: seen.cycle
      };
      dec_seen[h][index].choice = id;
      if (block_count[discard_index(first)] > 0) block_count[discard_index(first)]--;
      log.node_event_undo(seen.word.node, log.discard_counter(first));
      log.open_choice(first, seen.word.node, seen.word.l1id, seen.cycle, other, id);
      choices_made++;
      note($sformatf(
           "decision handle %0d at %0d: %s or %s", h, seen.cycle, first.name(), other.name()));
    endfunction

    function void settle_choice(int unsigned id, err_code_e code, string by);
      dec_choice_t choice;
      if (!choices.exists(id)) return;
      choice = choices[id];
      check(code == choice.first || code == choice.second, $sformatf(
            "decision for L1ID 0x%08h from node %0d accepted at %0d: %s by %s, %s or %s expected",
            choice.l1id,
            choice.node,
            choice.cycle,
            code.name(),
            by,
            choice.first.name(),
            choice.second.name()
            ));
      block_count[discard_index(code)]++;
      log.node_event(choice.node, log.discard_counter(code));
      log.close_choice(id, code);
      choices.delete(id);
      if (by == "the log") choices_by_log++;
      else choices_by_counters++;
    endfunction

    // A decision forwarded at its acceptance that a forced accept or notice
    // of its entry shows to have come after the retry
    function void undo_forward(int unsigned h, int index, err_code_e code);
      dec_seen_t   seen;
      int unsigned node;
      int          found;
      seen  = dec_seen[h][index];
      node  = seen.entry.node;
      found = -1;
      foreach (dec_expect[i]) begin
        if (dec_expect[i] === seen.beat) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "decision for handle %0d forwarded at %0d has left, and a retry of its entry follows",
             h,
             seen.cycle
             ));
        return;
      end
      dec_expect.delete(found);
      entries[h] = seen.entry;
      outstanding[node]++;
      node_misses[node] = (seen.misses + node_misses[node] > 255) ? 255 :
          seen.misses + node_misses[node];
      if (seen.marked) begin
        left_mark[h] = seen.mark;
        if (left_queue > 0) left_queue--;
      end
      if (block_count[BC_DEC_FORWARDED] > 0) block_count[BC_DEC_FORWARDED]--;
      log.node_event_undo(node, NC_FORWARDED);
      count_discard(code, seen.word, seen.cycle);
      dec_seen[h][index].outcome = code;
      forwards_undone++;
    endfunction

    // A forced accept or notice for handle h has left. Decisions accepted
    // within the window before it may have been checked after the retry.
    function void retry_race(int unsigned h, bit forced, int unsigned new_node,
                             longint unsigned now);
      int first;
      int forwarded;
      dec_entry_t after;
      if (!dec_seen.exists(h)) return;
      first = -1;
      forwarded = -1;
      foreach (dec_seen[h][i]) begin
        if (dec_seen[h][i].cycle >= now || dec_seen[h][i].cycle + retry_window(
                dec_seen[h][i], forced
            ) < now) begin
          continue;
        end
        if (first < 0) first = i;
        if (dec_seen[h][i].outcome == DEC_FORWARD) forwarded = i;
      end
      if (first < 0) return;

      // A decision forwarded in the window came after the retry, and so did
      // every decision behind it
      if (forwarded >= 0 && !(entries.exists(h) && entries[h].valid)) begin
        undo_forward(h, forwarded, forced ? ERR_DEC_DUPLICATE : ERR_DEC_STALE);
      end else begin
        forwarded = dec_seen[h].size();
      end
      if (!entries.exists(h) || !entries[h].valid) return;
      after      = entries[h];
      after.gen  = after.gen + 1'b1;
      after.node = NODE_W'(new_node);
      for (int i = forwarded + 1; i < dec_seen[h].size(); i++) begin
        int later;
        if (forced || dec_seen[h][i].cycle >= now || dec_seen[h][i].choice != 0) continue;
        later = judge_decision(dec_seen[h][i].word, 1'b1, 1'b1, after);
        if (later == DEC_FORWARD || later == dec_seen[h][i].outcome) continue;
        block_count[discard_index(err_code_e'(dec_seen[h][i].outcome))]--;
        block_count[discard_index(err_code_e'(later))]++;
        log.recode(err_code_e'(dec_seen[h][i].outcome), dec_seen[h][i].word.node,
                   dec_seen[h][i].word.l1id, dec_seen[h][i].cycle, err_code_e'(later));
        dec_seen[h][i].outcome = later;
      end

      // Either order for the decisions ahead of it
      for (int i = first; i < forwarded && i < dec_seen[h].size(); i++) begin
        int other;
        if (dec_seen[h][i].cycle + retry_window(dec_seen[h][i], forced) < now) continue;
        if (dec_seen[h][i].choice != 0 || dec_seen[h][i].outcome == DEC_FORWARD ||
            dec_seen[h][i].outcome == ERR_DEC_UNKNOWN) begin
          continue;
        end
        other = forced ? int'(ERR_DEC_DUPLICATE) :
            judge_decision(dec_seen[h][i].word, 1'b1, 1'b1, after);
        if (other == DEC_FORWARD) begin
          note($sformatf(
               "decision handle %0d at %0d would be forwarded after the retry",
               h,
               dec_seen[h][i].cycle
               ));
          continue;
        end
        if (other != dec_seen[h][i].outcome) begin
          open_choice(h, i, err_code_e'(other));
          choices_retry++;
        end
      end
    endfunction

    // The record of handle h has left. Its entry was allocated after the pick,
    // so decisions accepted since then may have met the new entry.
    function void allocation_race(int unsigned h, longint unsigned pick_floor,
                                  longint unsigned now);
      if (!dec_seen.exists(h)) return;
      foreach (dec_seen[h][i]) begin
        int other;
        if (dec_seen[h][i].cycle < pick_floor || dec_seen[h][i].cycle >= now) continue;
        if (dec_seen[h][i].choice != 0 || !(dec_seen[h][i].outcome inside {ERR_DEC_UNKNOWN,
                                                                            ERR_DEC_DUPLICATE})) begin
          continue;
        end
        other = judge_decision(dec_seen[h][i].word, 1'b1, 1'b1, entries[h]);
        if (other == DEC_FORWARD) begin
          note($sformatf(
               "decision handle %0d at %0d would be forwarded after the allocation",
               h,
               dec_seen[h][i].cycle
               ));
          continue;
        end
        if (other != dec_seen[h][i].outcome) open_choice(h, i, err_code_e'(other));
      end
    endfunction

    // Open discards against the counters DEC_UNKNOWN, DEC_STALE,
    // DEC_DUPLICATE and DEC_WRONG_NODE read from the block. Each open
    // discard takes one of its two codes, and the counts must come out.
    function void settle_by_counters(logic [31:0] read[4]);
      err_code_e   codes     [4];
      longint      extra     [4];
      int unsigned pair_count[4] [4];
      int unsigned to_first  [4] [4];
      int unsigned ids       [$];
      bit          solved;
      codes = '{ERR_DEC_UNKNOWN, ERR_DEC_STALE, ERR_DEC_DUPLICATE, ERR_DEC_WRONG_NODE};
      foreach (codes[c]) begin
        extra[c] = longint'(read[c]) - longint'(32'(block_count[discard_index(codes[c])]));
      end
      foreach (pair_count[a, b]) begin
        pair_count[a][b] = 0;
        to_first[a][b]   = 0;
      end
      foreach (choices[id]) begin
        pair_count[code_slot(choices[id].first)][code_slot(choices[id].second)]++;
        ids.push_back(id);
      end
      solved = split_pairs(0, pair_count, extra, to_first);
      if (!solved) begin
        fail($sformatf(
             "discard counters %0d unknown, %0d stale, %0d duplicate, %0d wrong node (%0d, %0d, %0d, %0d above the model) fit no order of the %0d open decisions",
             read[0],
             read[1],
             read[2],
             read[3],
             extra[0],
             extra[1],
             extra[2],
             extra[3],
             ids.size()
             ));
        foreach (ids[i]) begin
          $display("model:   open decision for L1ID 0x%08h from node %0d at %0d: %s or %s",
                   choices[ids[i]].l1id, choices[ids[i]].node, choices[ids[i]].cycle,
                   choices[ids[i]].first.name(), choices[ids[i]].second.name());
        end
      end
      foreach (ids[i]) begin
        dec_choice_t choice;
        int a;
        int b;
        choice = choices[ids[i]];
        a = code_slot(choice.first);
        b = code_slot(choice.second);
        if (!solved || to_first[a][b] > 0) begin
          if (solved) to_first[a][b]--;
          settle_choice(ids[i], choice.first, "the counters");
        end else begin
          settle_choice(ids[i], choice.second, "the counters");
        end
      end
    endfunction

    function int code_slot(err_code_e code);
      case (code)
        ERR_DEC_UNKNOWN:   return 0;
        ERR_DEC_STALE:     return 1;
        ERR_DEC_DUPLICATE: return 2;
        default:           return 3;
      endcase
    endfunction

    // Splits the open discards of each pair of codes, in pair order
    function bit split_pairs(int pair, int unsigned pair_count[4][4], longint extra[4],
                             ref int unsigned to_first[4][4]);
      int a;
      int b;
      if (pair == 16) return extra[0] == 0 && extra[1] == 0 && extra[2] == 0 && extra[3] == 0;
      a = pair / 4;
      b = pair % 4;
      if (pair_count[a][b] == 0) return split_pairs(pair + 1, pair_count, extra, to_first);
      for (int n = 0; n <= int'(pair_count[a][b]); n++) begin
        longint rest[4];
        rest = extra;
        rest[a] -= n;
        rest[b] -= int'(pair_count[a][b]) - n;
        if (rest[a] < 0 || rest[b] < 0) continue;
        to_first[a][b] = n;
        if (split_pairs(pair + 1, pair_count, rest, to_first)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void decision_out(logic [DEC_DATA_W-1:0] raw, longint unsigned now);
      dec_word_t word;
      word = dec_word_t'(raw);
      if (word.forced) begin
        forced_accept(word, now);
        return;
      end
      if (dec_expect.size() == 0) begin
        fail($sformatf("decision 0x%016h forwarded, none expected", raw));
        return;
      end
      check(raw === dec_expect[0], $sformatf(
            "decision out 0x%016h, expected 0x%016h", raw, dec_expect[0]));
      void'(dec_expect.pop_front());
      if (dec_changes.size() > 0) begin
        change_seen(dec_changes[0], now);
        void'(dec_changes.pop_front());
      end
    endfunction

    function int unsigned entries_in_use();
      int unsigned used;
      used = 0;
      foreach (entries[h]) if (entries[h].valid) used++;
      return used;
    endfunction

    // ------------------------------------------------------------------------
    // Overdue events, interface.rst 8.3
    // ------------------------------------------------------------------------

    function bit force_mode();
      return regs[REG_CTRL][CTRL_MODE];
    endfunction

    function longint unsigned overdue_units();
      return longint'(regs[REG_DEC_CTRL][11:0]);
    endfunction

    function int unsigned max_reassign();
      return (regs[REG_DEC_CTRL][15:12] > 7) ? 7 : regs[REG_DEC_CTRL][15:12];
    endfunction

    function int unsigned dead_misses();
      return regs[REG_DEC_CTRL][23:16];
    endfunction

    // Earliest age at which an entry can be taken as overdue, with a few
    // cycles for the coarse clock and the pipeline
    function longint unsigned overdue_min_age();
      return (overdue_units() > 0) ? (overdue_units() - 1) * DEC_UNIT : 0;
    endfunction

    // Latest age by which the sweep must have acted on an overdue entry:
    // the bound of interface.rst 8.4, with A counted from one unit before
    // the entry could be overdue and 1,024 cycles for the tick of this
    // check. A test that floods the decision input may add flood_slack.
    function longint unsigned overdue_max_age(int unsigned h);
      longint unsigned ahead;
      longint unsigned from_write;
      ahead = left_mark.exists(h) ? left_queue - left_mark[h] : 0;
      from_write = (overdue_from > entries[h].t_assign) ? overdue_from - entries[h].t_assign : 0;
      if (from_write < overdue_units() * DEC_UNIT) from_write = overdue_units() * DEC_UNIT;
      return from_write + 1024 + (1 + ahead / 32) * 16320 + 512 + flood_slack;
    endfunction

    function void overdue_written(longint unsigned now);
      overdue_from = now;
      foreach (entries[h]) begin
        if (entries[h].valid && !left_mark.exists(
                h
            ) && now - entries[h].t_assign >= overdue_min_age()) begin
          left_mark[h] = left_queue;
        end
      end
    endfunction

    // Enable and credit of the node a record or notice went to. With
    // target_settle set, a node whose NODE_CFG was written in the last
    // target_settle cycles is not judged, as its pick may predate the write.
    function void check_target(int unsigned n, string what, longint unsigned now);
      logic [31:0] node_cfg;
      if (n >= cfg.nodes) return;
      if (target_settle > 0 && now < node_cfg_written[n] + target_settle) begin
        targets_unchecked++;
        return;
      end
      node_cfg = reg_value(REG_NODE_CFG + 16'(4 * n));
      targets_checked++;
      check(node_cfg[16], $sformatf("%s to disabled node %0d", what, n));
      check(outstanding[n] < node_cfg[7:0], $sformatf(
            "%s to node %0d with %0d outstanding, credit limit %0d",
            what,
            n,
            outstanding[n],
            node_cfg[7:0]
            ));
    endfunction

    function bit node_eligible(int unsigned n);
      logic [31:0] node_cfg;
      node_cfg = reg_value(REG_NODE_CFG + 16'(4 * n));
      return node_cfg[16] && node_alive[n] && outstanding[n] < node_cfg[7:0];
    endfunction

    function longint unsigned node_load(int unsigned n);
      logic [31:0] node_cfg;
      int unsigned weight;
      node_cfg = reg_value(REG_NODE_CFG + 16'(4 * n));
      weight   = node_cfg[11:8] == 0 ? 1 : node_cfg[11:8];
      return longint'(outstanding[n]) * longint'(4096 / weight);
    endfunction

    // Eligible node of lowest load other than `exclude`, or -1
    function int best_other_node(int unsigned exclude);
      int best;
      best = -1;
      for (int n = 0; n < cfg.nodes; n++) begin
        if (n == exclude || !node_eligible(n)) continue;
        if (best < 0 || node_load(n) < node_load(best)) best = n;
      end
      return best;
    endfunction

    // ------------------------------------------------------------------------
    // Node choice of a record, interface.rst 7
    // ------------------------------------------------------------------------

    // Keeps the node's state from before a change made between early and late
    function longint unsigned node_change(int unsigned n, longint unsigned early,
                                          longint unsigned late);
      node_change_t change;
      if (n >= cfg.nodes) return 0;
      change_ids++;
      change.early    = early;
      change.late     = late;
      change.out      = outstanding[n];
      change.node_cfg = reg_value(REG_NODE_CFG + 16'(4 * n));
      change.alive    = node_alive[n];
      change.id       = change_ids;
      node_hist[n].push_back(change);
      return change.id;
    endfunction

    // A record pick restarts the scan, so every later pick sees it
    function void node_charge(int unsigned n);
      foreach (node_hist[n][i]) node_hist[n][i].out++;
      outstanding[n]++;
    endfunction

    // A move restarts nothing, so a choice read before its charge can still
    // be offered after it
    function void node_move_charge(int unsigned n, longint unsigned early, longint unsigned late);
      void'(node_change(n, early, late));
      outstanding[n]++;
    endfunction

    function void change_seen(change_ref_t change, longint unsigned now);
      foreach (node_hist[change.node][i]) begin
        if (node_hist[change.node][i].id == change.id) node_hist[change.node][i].late = now;
      end
    endfunction

    // A later view starts no earlier than this one, which a held stream can
    // put far back
    function void prune_changes(int unsigned n, longint unsigned lo);
      while (node_hist[n].size() > 0 && node_hist[n][0].late != CHOICE_NEVER &&
             node_hist[n][0].late < lo) begin
        void'(node_hist[n].pop_front());
      end
    endfunction

    function bit state_eligible(int unsigned out, logic [31:0] node_cfg, bit alive);
      return node_cfg[16] && alive && out < node_cfg[7:0];
    endfunction

    function longint unsigned state_load(int unsigned out, logic [31:0] node_cfg);
      int unsigned weight;
      weight = (node_cfg[11:8] == 0) ? 1 : node_cfg[11:8];
      return longint'(out) * longint'(4096 / weight);
    endfunction

    // States of the node that a view taken in [lo, hi] may hold: the lowest
    // load of an eligible one (eligible clear if none) and the highest
    // load, CHOICE_NEVER if one of them is not eligible
    function void view_range(int unsigned n, longint unsigned lo, longint unsigned hi,
                             output bit eligible, output longint unsigned low,
                             output longint unsigned high);
      int unsigned count;
      eligible = 1'b0;
      low = CHOICE_NEVER;
      high = 0;
      count = node_hist[n].size();
      for (int k = 0; k <= count; k++) begin
        longint unsigned from;
        longint unsigned upto;
        int unsigned out;
        logic [31:0] node_cfg;
        bit alive;
        longint unsigned load;
        from = (k == 0) ? 0 : node_hist[n][k-1].early;
        upto = (k == count) ? CHOICE_NEVER : node_hist[n][k].late;
        if (from > hi || upto < lo) continue;
        if (k == count) begin
          out = outstanding[n];
          node_cfg = reg_value(REG_NODE_CFG + 16'(4 * n));
          alive = node_alive[n];
        end else begin
          out = node_hist[n][k].out;
          node_cfg = node_hist[n][k].node_cfg;
          alive = node_hist[n][k].alive;
        end
        load = state_load(out, node_cfg);
        if (!state_eligible(out, node_cfg, alive)) begin
          high = CHOICE_NEVER;
          continue;
        end
        eligible = 1'b1;
        if (load < low) low = load;
        if (load > high) high = load;
      end
    endfunction

    // Node scan: nodes per group, groups per pass and cycles from the last
    // group of a pass to its choice
    function int unsigned scan_width();
      int unsigned width;
      width = 1;
      while (width < cfg.nodes && width < 16) width *= 2;
      return width;
    endfunction

    function int unsigned scan_groups();
      return (cfg.nodes + scan_width() - 1) / scan_width();
    endfunction

    function int unsigned scan_delay();
      return ($clog2(scan_width()) + 1) / 2 + 3;
    endfunction

    // A record's node must be eligible and of lowest load, ties to the lower
    // number, among the nodes as the scan read them, or second to one node
    // that may have lost its eligibility by the grant. The grant lies
    // between the first beat of the third record before and the record's
    // own first beat, and the choice it takes was read from R to R + 2G - 2
    // cycles before the grant. Each node is read in its own cycle of that
    // window, so a node is passed over only if it was never better.
    function void judge_choice(int unsigned node, longint unsigned pick_floor,
                               logic [L1ID_W-1:0] l1id, longint unsigned now);
      bit eligible;
      longint unsigned low;
      longint unsigned high;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned oldest;
      int better;
      bit ok;
      string text;
      if (choice_off || node >= cfg.nodes) return;
      oldest = scan_delay() + 2 * scan_groups() - 2;
      lo = (pick_floor > oldest) ? pick_floor - oldest : 0;
      hi = (now > scan_delay()) ? now - scan_delay() : 0;
      for (int n = 0; n < cfg.nodes; n++) prune_changes(n, lo);
      view_range(node, lo, hi, eligible, low, high);
      ok = eligible;
      text = $sformatf("record 0x%08h to node %0d, never read eligible from %0d to %0d", l1id, node,
                       lo, hi);
      better = -1;
      for (int m = 0; m < cfg.nodes && ok; m++) begin
        bit other_eligible;
        longint unsigned other_low;
        longint unsigned other_high;
        bit grant_eligible;
        longint unsigned grant_low;
        longint unsigned grant_high;
        if (m == node) continue;
        view_range(m, lo, hi, other_eligible, other_low, other_high);
        if (!(other_high < low || (other_high == low && m < node))) continue;

        // Passed over as the lowest node only if ineligible at some cycle
        // the grant may have fallen in
        view_range(m, pick_floor, now, grant_eligible, grant_low, grant_high);
        if (better < 0 && grant_high == CHOICE_NEVER) begin
          better = m;
          continue;
        end
        ok = 1'b0;
        if (better >= 0) begin
          text = $sformatf(
              "record 0x%08h to node %0d (load %0d at best), nodes %0d and %0d eligible at lower loads from %0d to %0d",
              l1id,
              node,
              low,
              better,
              m,
              lo,
              hi
          );
        end else begin
          text = $sformatf(
              "record 0x%08h to node %0d (load %0d at best), node %0d eligible at load %0d at most from %0d to %0d and at the grant",
              l1id,
              node,
              low,
              m,
              other_high,
              lo,
              hi
          );
        end
      end
      choice_pending.push_back('{cycle: now, ok: ok, second: ok && better >= 0, text: text});
    endfunction

    // A notice or forced accept may carry a charge or a return from before
    // the picks still waiting, so those are not judged
    function void choice_drop();
      choices_dropped += choice_pending.size();
      choice_pending.delete();
    endfunction

    function void choice_commit(longint unsigned now, bit final_pass);
      while (choice_pending.size() > 0 &&
             (final_pass || now > choice_pending[0].cycle + VIEW_SETTLE)) begin
        choices_judged++;
        if (choice_pending[0].second) choices_second++;
        check(choice_pending[0].ok, choice_pending[0].text);
        void'(choice_pending.pop_front());
      end
    endfunction

    function void stream_stalled(longint unsigned now);
      stream_blocked++;
      view_activity(now);
    endfunction

    // Stalled cycles in the last span cycles, sampled every 256 cycles
    function longint unsigned blocked_within(longint unsigned span, longint unsigned now);
      int unsigned back;
      back = int'(span / 256) + 1;
      if (back >= blocked_hist.size()) return stream_blocked;
      return stream_blocked - blocked_hist[blocked_hist.size()-back];
    endfunction

    // Any move of the streams or decisions that can hide a pick or charge
    function void view_activity(longint unsigned now);
      view_moved = now;
      view_drop(1'b0, now);
      view_drop(1'b1, now);
    endfunction

    function void view_drop(bit forced, longint unsigned now);
      view_check_t kept[$];
      foreach (view_pending[i]) begin
        if (view_pending[i].forced == forced && view_pending[i].cycle <= now) views_dropped++;
        else kept.push_back(view_pending[i]);
      end
      view_pending = kept;
    endfunction

    // A retry outcome stands if the view was still on both sides of it.
    // Notices and forced accepts are each in order among themselves, but
    // not against each other.
    function void view_judge(bit forced, bit ok, string text, longint unsigned now);
      longint unsigned moved;
      moved = (view_moved > last_dec_activity) ? view_moved : last_dec_activity;
      if (forced && last_notice > moved) moved = last_notice;
      if (!forced && last_forced > moved) moved = last_forced;
      if (now <= moved + VIEW_SETTLE) begin
        views_dropped++;
        return;
      end
      view_pending.push_back('{cycle: now, forced: forced, ok: ok, text: text});
    endfunction

    // With final_pass set nothing is left in flight, so every outcome
    // still waiting is judged
    function void view_commit(longint unsigned now, bit final_pass);
      while (view_pending.size() > 0 &&
             (final_pass || now > view_pending[0].cycle + VIEW_SETTLE)) begin
        views_judged++;
        check(view_pending[0].ok, view_pending[0].text);
        void'(view_pending.pop_front());
      end
    endfunction

    function void node_missed(int unsigned n, longint unsigned now);
      if (node_misses[n] < 255) node_misses[n]++;
      log.missed(n);
      if (node_misses[n] >= dead_misses() && node_alive[n]) begin
        node_alive[n] = 1'b0;
        dead_at[n] = now;
        log.node_dead(n, now);
        note($sformatf("node %0d dead after %0d misses at %0d", n, node_misses[n], now));
      end
    endfunction

    function bit overdue_entry(int unsigned h, string what, longint unsigned now);
      if (!entries.exists(h) || !entries[h].valid) begin
        fail($sformatf("%s for handle %0d, which holds no event", what, h));
        return 1'b0;
      end
      check(now - entries[h].t_assign + 64 + stamp_slack[h] >= overdue_min_age(), $sformatf(
            "%s for handle %0d (L1ID 0x%08h) %0d cycles after its dispatch, overdue from %0d",
            what,
            h,
            entries[h].l1id,
            now - entries[h].t_assign,
            overdue_min_age()
            ));
      return 1'b1;
    endfunction

    // One-beat reassignment notice, interface.rst 6.4
    function void notice(beat_q_t beats, longint unsigned now);
      rec_hdr0_t hdr;
      rec_hdr0_t want;
      int unsigned h;
      int unsigned old_node;
      int unsigned new_node;
      int best;
      overdue_info_t info;
      hdr = rec_hdr0_t'(beats[0].data);
      h = hdr.handle;
      new_node = beats[0].dest;
      block_count[BC_NOTICES]++;
      block_count[BC_DEC_REASSIGNED]++;
      retry_race(h, 1'b0, new_node, now);
      check(beats.size() == 1 && beats[0].last && beats[0].keep == '1, $sformatf(
            "notice for L1ID 0x%08h: %0d beats, TKEEP 0x%04h", hdr.l1id, beats.size(), beats[0].keep
            ));
      if (!overdue_entry(h, "reassignment notice", now)) return;
      old_node = entries[h].node;
      want = '0;
      want.l1id = entries[h].l1id;
      want.handle = HANDLE_W'(h);
      want.gen = entries[h].gen + 1'b1;
      want.epoch = entries[h].epoch;
      want.node = NODE_W'(new_node);
      want.kind = KIND_NOTICE;
      want.beats = 1;
      check(hdr === want, $sformatf(
            "notice for handle %0d\n  seen %s\n  want %s", h, hdr0_text(hdr), hdr0_text(want)));
      check(!force_mode(), $sformatf("notice for handle %0d in force-accept mode", h));
      check(entries[h].reassigns < max_reassign(), $sformatf(
            "notice for handle %0d after %0d reassignments, limit %0d",
            h,
            entries[h].reassigns,
            max_reassign()
            ));
      check(new_node != old_node, $sformatf(
            "notice for handle %0d reassigns it to its own node %0d", h, old_node));
      check(new_node < cfg.nodes, $sformatf("notice for handle %0d to node %0d", h, new_node));
      check_target(new_node, $sformatf("notice for handle %0d", h), now);

      // Forced accepts are not ordered against the notices, so a death they
      // took part in is judged like the choice itself
      if (!node_alive[new_node] && !forced_miss[new_node]) begin
        fail($sformatf("notice for handle %0d to node %0d, which is dead", h, new_node));
      end
      best = best_other_node(old_node);
      view_judge(1'b0, node_alive[new_node] && best >= 0 && node_load(new_node) == node_load(best),
                 $sformatf(
                 "notice for handle %0d to node %0d (load %0d, alive %0d), lowest other node %0d (load %0d)",
                 h,
                 new_node,
                 node_load(
                     new_node
                 ),
                 node_alive[new_node],
                 best,
                 (best >= 0) ? node_load(
                     best
                 ) : 0
                 ), now);
      last_notice = now;
      view_drop(1'b1, now);
      choice_drop();
      void'(node_change(old_node, (now > VIEW_SETTLE) ? now - VIEW_SETTLE : 0, now));
      if (outstanding[old_node] > 0) outstanding[old_node]--;
      node_move_charge(new_node, (now > VIEW_SETTLE) ? now - VIEW_SETTLE : 0, now);
      log.reassigned(old_node, new_node, entries[h].l1id, now);
      node_missed(old_node, now);
      entries[h].node = NODE_W'(new_node);
      entries[h].gen  = entries[h].gen + 1'b1;
      entries[h].reassigns++;
      entries[h].t_assign = now;
      blocked_at[h] = stream_blocked;
      stamp_slack[h] = blocked_within(overdue_min_age(), now) + 1024;
      entries[h].late_reported = 1'b0;
      left_queue++;
      left_mark.delete(h);
      info.l1id = entries[h].l1id;
      info.handle = h;
      info.old_node = old_node;
      info.node = new_node;
      info.gen = entries[h].gen;
      info.forced = 1'b0;
      info.cycle = now;
      overdue_log.push_back(info);
      note(
          $sformatf(
          "handle %0d L1ID 0x%08h reassigned from node %0d to %0d", h, info.l1id, old_node, new_node
          ));
    endfunction

    // Forced accept on the decision output
    function void forced_accept(dec_word_t word, longint unsigned now);
      int unsigned h;
      int unsigned node;
      dec_word_t want;
      overdue_info_t info;
      h = word.handle;
      block_count[BC_DEC_FORCED]++;
      retry_race(h, 1'b1, 0, now);
      if (!overdue_entry(h, "forced accept", now)) return;
      node = entries[h].node;
      want = '0;
      want.forced = 1'b1;
      want.epoch = entries[h].epoch;
      want.decision = 4'b0001;
      want.gen = entries[h].gen;
      want.node = NODE_W'(node);
      want.handle = HANDLE_W'(h);
      want.l1id = entries[h].l1id;
      check(word === want, $sformatf(
            "forced accept 0x%016h for handle %0d, expected 0x%016h", word, h, want));
      if (!force_mode() && entries[h].reassigns < max_reassign()) begin
        view_judge(1'b1, best_other_node(node) < 0, $sformatf(
                   "forced accept for handle %0d in reassign mode after %0d of %0d reassignments with node %0d eligible",
                   h,
                   entries[h].reassigns,
                   max_reassign(),
                   best_other_node(
                       node
                   )
                   ), now);
      end
      last_forced = now;
      view_drop(1'b0, now);
      choice_drop();
      void'(node_change(node, (now > VIEW_SETTLE) ? now - VIEW_SETTLE : 0, now));
      if (outstanding[node] > 0) outstanding[node]--;
      log.forced(node, entries[h].l1id, now);
      node_missed(node, now);
      forced_miss[node] = 1'b1;
      info.l1id = entries[h].l1id;
      info.handle = h;
      info.old_node = node;
      info.node = node;
      info.gen = entries[h].gen;
      info.forced = 1'b1;
      info.cycle = now;
      overdue_log.push_back(info);
      left_queue++;
      left_mark.delete(h);
      entries.delete(h);
      note($sformatf("handle %0d L1ID 0x%08h force-accepted from node %0d", h, info.l1id, node));
    endfunction

    // Entries that the sweep should have handled by now
    function void overdue_tick(longint unsigned now);
      foreach (entries[h]) begin
        if (!entries[h].valid || entries[h].late_reported) continue;
        if (!left_mark.exists(h) && now - entries[h].t_assign >= overdue_min_age())
          left_mark[h] = left_queue;
        if (now - entries[h].t_assign > overdue_max_age(h) + (stream_blocked - blocked_at[h])) begin
          entries[h].late_reported = 1'b1;
          fail($sformatf(
               "handle %0d (L1ID 0x%08h, node %0d) still outstanding %0d cycles after its dispatch, overdue at %0d",
               h,
               entries[h].l1id,
               entries[h].node,
               now - entries[h].t_assign,
               overdue_units() * DEC_UNIT
               ));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Monitor selector
    // ------------------------------------------------------------------------

    function bit mon_matches(rec_hdr0_t hdr, logic [BEAT_W-1:0] summaries);
      logic [31:0] sel;
      logic [ 7:0] mask;
      sel  = regs[REG_MON_SEL];
      mask = sel[7:0];
      if (!sel[MON_ENABLE]) return 1'b0;
      if ((hdr.ttype & mask) == (sel[15:8] & mask)) return 1'b1;
      return sel[MON_ERRORS] && (hdr.tout || summaries != '0);
    endfunction

    // Record that left on the record stream: match, prescale and room
    function void mon_record(beat_q_t beats, longint unsigned now);
      rec_hdr0_t hdr;
      mon_cand cand;
      int unsigned prescale;
      int unsigned position;
      longint fill_hi;
      longint fill_lo;
      longint length;
      hdr = rec_hdr0_t'(beats[0].data);
      if (!mon_matches(hdr, beats.size() > 2 ? beats[2].data : '0)) return;
      prescale  = regs[REG_MON_PRESCALE][15:0];
      position  = mon_count;
      mon_count = (prescale <= 1) ? 0 : (mon_count + 1) % prescale;
      if (prescale > 1 && position != 0) return;
      cand = new();
      cand.beats = beats;
      cand.l1id = hdr.l1id;
      length = beats.size();

      // Up to 32 beats may have drained between the decision and the first
      // record beat, and up to 3 may sit past the FIFO. With the monitor
      // stalled throughout, the fill is exact, and one beat may sit in an
      // output register.
      if (mon_header_stalled) begin
        fill_hi = longint'(mon_written_hi) - longint'(mon_received_at_header);
        fill_lo = longint'(mon_written_lo) - longint'(mon_received_beats) - 1;
      end else begin
        fill_hi = longint'(mon_written_hi) - longint'(mon_received_at_header) + 32;
        fill_lo = longint'(mon_written_lo) - longint'(mon_received_beats) - 3;
      end
      if (fill_hi + length <= MON_FIFO_BEATS) cand.copy = COPY_MUST;
      else if (fill_lo + length > MON_FIFO_BEATS) cand.copy = COPY_NEVER;
      else cand.copy = COPY_MAY;
      if (cand.copy != COPY_NEVER) mon_written_hi += length;
      if (cand.copy == COPY_MUST) mon_written_lo += length;
      mon_selected++;
      mon_cands.push_back(cand);
      note($sformatf("record 0x%08h selected for the monitor, copy %s", hdr.l1id, cand.copy.name()
           ));
      mon_resolve(1'b0);
    endfunction

    function void mon_ready(int unsigned pct, longint unsigned now);
      if (pct == 0 && mon_ready_pct != 0) mon_stall_start = now;
      mon_ready_pct = pct;
    endfunction

    function void mon_copy(beat_q_t beats, longint unsigned now);
      mon_cand seen;
      seen = new();
      seen.beats = beats;
      seen.l1id = beats[0].data[31:0];
      mon_seen.push_back(seen);
      mon_resolve(1'b0);
    endfunction

    function bit same_beats(beat_q_t a, beat_q_t b);
      if (a.size() != b.size()) return 1'b0;
      foreach (a[i]) begin
        if (a[i].data !== b[i].data || a[i].keep !== b[i].keep || a[i].last !== b[i].last) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function void mon_skipped(mon_cand cand);
      mon_skips++;
      block_count[BC_MON_SKIPS]++;
      if (cand.copy == COPY_MAY) mon_written_hi -= cand.beats.size();
    endfunction

    // Copies against the selected records, in order. A final pass takes
    // every unmatched selection as skipped.
    function void mon_resolve(bit final_pass);
      while (mon_cands.size() > 0 && (mon_seen.size() > 0 || final_pass)) begin
        mon_cand cand;
        cand = mon_cands[0];
        if (mon_seen.size() == 0) begin
          check(cand.copy != COPY_MUST, $sformatf(
                "record 0x%08h selected for the monitor with room in its FIFO was never copied",
                cand.l1id
                ));
          mon_skipped(cand);
          void'(mon_cands.pop_front());
          continue;
        end
        if (same_beats(
                cand.beats, mon_seen[0].beats
            ) || cand.beats[0].data === mon_seen[0].beats[0].data) begin
          checks++;
          if (!same_beats(cand.beats, mon_seen[0].beats)) begin
            fail($sformatf(
                 "monitor copy of record 0x%08h differs from the record (%0d beats, record %0d)",
                 cand.l1id,
                 mon_seen[0].beats.size(),
                 cand.beats.size()
                 ));
            foreach (cand.beats[b]) begin
              if (b < mon_seen[0].beats.size() && (cand.beats[b].data !== mon_seen[0].beats[b].data
                  || cand.beats[b].keep !== mon_seen[0].beats[b].keep || cand.beats[b].last !==
                  mon_seen[0].beats[b].last)) begin
                $display("model:   first difference at beat %0d: copy 0x%032h, record 0x%032h", b,
                         mon_seen[0].beats[b].data, cand.beats[b].data);
                break;
              end
            end
          end
          check(cand.copy != COPY_NEVER, $sformatf(
                "record 0x%08h copied although the monitor FIFO could not hold it", cand.l1id));
          if (cand.copy == COPY_MAY) mon_written_lo += cand.beats.size();
          mon_copies++;
          block_count[BC_MON_COPIES]++;
          void'(mon_cands.pop_front());
          void'(mon_seen.pop_front());
          continue;
        end
        check(cand.copy != COPY_MUST, $sformatf(
              "record 0x%08h selected for the monitor with room in its FIFO was not copied (next copy is of 0x%08h)",
              cand.l1id,
              mon_seen[0].l1id
              ));
        mon_skipped(cand);
        void'(mon_cands.pop_front());
      end
      if (final_pass) begin
        foreach (mon_seen[i]) begin
          fail($sformatf(
               "monitor copy of L1ID 0x%08h (%0d beats) matches no selected record",
               mon_seen[i].l1id,
               mon_seen[i].beats.size()
               ));
        end
        mon_seen.delete();
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of test
    // ------------------------------------------------------------------------

    // ------------------------------------------------------------------------
    // Timed-out records, interface specification section 5.4
    // ------------------------------------------------------------------------

    // A write of TIMEOUT applies from the next round, so a slot open across
    // it falls due no earlier than the write
    function longint unsigned due_earliest(tb_event ev);
      longint unsigned due;
      due = ev.t_open + timeout();
      if (timeout_written > ev.t_open && due <= timeout_written) due = timeout_written + 1;
      return due;
    endfunction

    function longint unsigned due_latest(tb_event ev);
      longint unsigned due;
      due = ev.t_open + TOUT_SLACK + timeout();
      if (timeout_written > ev.t_open && due <= timeout_written) due = timeout_written + 1;
      return due;
    endfunction

    // Latest closure. The stated bound holds for a slot whose TIMEOUT was not
    // written since it opened. For one open across a write the same terms
    // are taken from the write, which the next round applies.
    function longint unsigned close_bound(tb_event ev);
      longint unsigned start;
      start = ev.t_open + TOUT_SLACK + timeout();
      if (timeout_written > ev.t_open && start < timeout_written) start = timeout_written;
      return start + 2 * slots + 5;
    endfunction

    // A round closes, in L1ID order, every slot overdue at its reference
    // time, which is no earlier than the closed slot fell due. An older
    // event still waiting for its record when it was overdue by then has
    // been passed.
    function void tout_record(tb_event ev, bit tout, beat_q_t beats, longint unsigned now);
      longint unsigned allowed;
      if (tout) begin
        tb_event passed;
        int unsigned count;
        passed = null;
        count  = 0;
        foreach (events[y]) begin
          tb_event other;
          other = events[y];
          if (other == ev || !serial_newer(ev.l1id, other.l1id)) continue;
          if (other.closed && !other.tout) continue;
          if (due_latest(other) > due_earliest(ev)) continue;
          count++;
          if (passed == null || serial_newer(passed.l1id, other.l1id)) passed = other;
        end
        check(passed == null, $sformatf(
              "TOUT record 0x%08h left at %0d before %0d older events overdue by then, the oldest 0x%08h",
              ev.l1id,
              beats[0].cycle,
              count,
              (passed == null) ? '0 : passed.l1id
              ));
        allowed = close_bound(ev);
        if (last_record_end + 1 > allowed) allowed = last_record_end + 1;
        allowed += TOUT_SLACK;
        check(beats[0].cycle <= allowed, $sformatf(
              "TOUT record 0x%08h started at %0d, opened at %0d, closure bound %0d, latest start %0d",
              ev.l1id,
              beats[0].cycle,
              ev.t_open,
              close_bound(
                  ev
              ),
              allowed
              ));
        tout_judged++;
      end
      last_record_end = now;
    endfunction

    function bit idle();
      foreach (events[x]) if (!(loose_mode && has_loose(events[x]))) return 1'b0;
      return 1'b1;
    endfunction

    function bit holds_any();
      for (int k = 0; k < links; k++) begin
        if (hold_kind[k] != HOLD_NONE || waiting[k].size() > 0) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Datapath registers once the block is quiet
    function bit predict_quiet(logic [15:0] addr, output logic [31:0] value);
      if (addr == REG_SLOTS_USED) begin
        value = 0;
        return 1'b1;
      end
      if (addr == REG_FREE_PAGES) begin
        value = cfg.pages;
        return 1'b1;
      end
      if (addr == REG_DEC_USED) begin
        value = entries_in_use();
        return 1'b1;
      end
      if (is_node_reg(addr, REG_NODE_STAT)) begin
        int unsigned n;
        n = (addr - REG_NODE_STAT) / 4;
        value = (32'(node_alive[n]) << 16) | (32'(node_misses[n] & 8'hFF) << 8) | outstanding[n];
        return 1'b1;
      end
      if (addr >= REG_LINK_CNT && addr < REG_LINK_CNT + 16'(64 * links)) begin
        value = 32'(link_count[(addr-REG_LINK_CNT)/64][((addr-REG_LINK_CNT)%64)/4]);
        return 1'b1;
      end
      if (addr >= REG_BLOCK_CNT && addr < REG_BLOCK_CNT + 16'(4 * BLOCK_COUNTERS)) begin
        value = 32'(block_count[(addr-REG_BLOCK_CNT)/4]);
        return 1'b1;
      end
      value = '0;
      return 1'b0;
    endfunction

    function void final_checks();
      foreach (events[x]) begin
        if (loose_mode && has_loose(events[x])) continue;
        fail($sformatf(
             "L1ID 0x%08h opened a slot (present 0x%04h) and never left", x, events[x].present));
      end
      check(!holds_any(), "fragments still held at the end");
      view_commit(0, 1'b1);
      choice_commit(0, 1'b1);
      mon_resolve(1'b1);
      if (!allow_loss) begin
        check(dec_expect.size() == 0, $sformatf(
              "%0d forwarded decisions never left", dec_expect.size()));
      end
      for (int k = 0; k < links; k++) begin
        check(!in_frag[k], $sformatf("link %0d ends inside a fragment", k));
      end
    endfunction

  endclass

endpackage

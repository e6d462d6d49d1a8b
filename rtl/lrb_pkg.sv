// ============================================================================
// lrb_pkg.sv
// Configuration, field widths and unit-to-unit structs
// ============================================================================

// Constants are shared by every unit and testbench, and no single build uses
// all of them.
/* verilator lint_off UNUSEDPARAM */
package lrb_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned links;
    int unsigned slots;
    int unsigned pages;
    int unsigned fifo_words;
    int unsigned nodes;
    int unsigned handles;
    int unsigned roi_map_entries;
    int unsigned rob_space;
    bit          robreq;
  } cfg_t;

  localparam cfg_t CFG_FULL_D = '{
      links: 16,
      slots: 256,
      pages: 8192,
      fifo_words: 512,
      nodes: 256,
      handles: 16384,
      roi_map_entries: 4096,
      rob_space: 2048,
      robreq: 1'b0
  };

  localparam cfg_t CFG_FULL_R = '{
      links: 16,
      slots: 256,
      pages: 8192,
      fifo_words: 512,
      nodes: 256,
      handles: 16384,
      roi_map_entries: 4096,
      rob_space: 2048,
      robreq: 1'b1
  };

  localparam cfg_t CFG_FULL = CFG_FULL_D;

  localparam cfg_t CFG_REDUCED = '{
      links: 4,
      slots: 64,
      pages: 1024,
      fifo_words: 512,
      nodes: 16,
      handles: 1024,
      roi_map_entries: 4096,
      rob_space: 2048,
      robreq: 1'b0
  };

  localparam cfg_t CFG_REDUCED_R = '{
      links: 4,
      slots: 64,
      pages: 1024,
      fifo_words: 512,
      nodes: 16,
      handles: 1024,
      roi_map_entries: 4096,
      rob_space: 2048,
      robreq: 1'b1
  };

  localparam cfg_t CFG_FORMAL = '{
      links: 2,
      slots: 4,
      pages: 8,
      fifo_words: 16,
      nodes: 2,
      handles: 4,
      roi_map_entries: 0,
      rob_space: 0,
      robreq: 1'b0
  };

  // Build selected by the file list
`ifdef LRB_CFG_FORMAL
  localparam cfg_t CFG_BUILD = CFG_FORMAL;
`elsif LRB_CFG_REDUCED
`ifdef LRB_ROIB_R
  localparam cfg_t CFG_BUILD = CFG_REDUCED_R;
`else
  localparam cfg_t CFG_BUILD = CFG_REDUCED;
`endif
`elsif LRB_ROIB_R
  localparam cfg_t CFG_BUILD = CFG_FULL_R;
`else
  localparam cfg_t CFG_BUILD = CFG_FULL_D;
`endif

  // ==========================================================================
  // Field widths
  // ==========================================================================

  // Widths of fields that cross unit boundaries are sized for the full
  // configuration. Smaller configurations leave the upper bits at zero.
  localparam int unsigned MAX_LINKS = 16;
  localparam int unsigned MAX_SLOTS = 256;
  localparam int unsigned MAX_PAGES = 8192;
  localparam int unsigned MAX_NODES = 256;
  localparam int unsigned MAX_HANDLES = 16384;

  localparam int unsigned LINK_W = 4;
  localparam int unsigned SLOT_W = 8;
  localparam int unsigned PAGE_W = 13;
  localparam int unsigned NODE_W = 8;
  localparam int unsigned HANDLE_W = 14;
  localparam int unsigned SERVER_W = 8;

  localparam int unsigned WORD_W = 32;
  localparam int unsigned BEAT_W = 128;
  localparam int unsigned KEEP_W = BEAT_W / 8;
  localparam int unsigned WORDS_PER_BEAT = BEAT_W / WORD_W;
  localparam int unsigned BEATS_PER_PAGE = 4;
  localparam int unsigned DEC_DATA_W = 64;
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  localparam int unsigned L1ID_W = 32;
  localparam int unsigned BCID_W = 12;
  localparam int unsigned TTYPE_W = 8;
  localparam int unsigned GEN_W = 3;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned DECISION_W = 4;
  localparam int unsigned CREDIT_W = 8;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned STAMP_W = 17;
  localparam int unsigned REC_BEATS_W = 9;

  // Fragment sizes, in 32-bit words
  localparam int unsigned FRAG_MAX_WORDS = 63;
  localparam int unsigned FRAG_MAX_STORED = 61;
  localparam int unsigned FRAG_MIN_STORED = 5;
  localparam int unsigned FRAG_HDR_WORDS = 8;
  localparam int unsigned FRAG_TRL_WORDS = 3;
  localparam int unsigned WCNT_W = 6;
  localparam int unsigned FRAG_BEATS_W = 5;
  localparam int unsigned FRAG_PAGES_W = 3;

  // Stored word positions in the fragment header
  localparam int unsigned HDR_POS_MARKER = 0;
  localparam int unsigned HDR_POS_SIZE = 1;
  localparam int unsigned HDR_POS_VERSION = 2;
  localparam int unsigned HDR_POS_SRC_ID = 3;
  localparam int unsigned HDR_POS_L1ID = 4;
  localparam int unsigned HDR_POS_BCID = 5;
  localparam int unsigned HDR_POS_TTYPE = 6;
  localparam int unsigned HDR_POS_EVTYPE = 7;

  // ==========================================================================
  // Register reset values
  // ==========================================================================

  localparam logic [WORD_W-1:0] RST_START_WORD = 32'hB0F0_0000;
  localparam logic [WORD_W-1:0] RST_END_WORD = 32'hE0F0_0000;
  localparam logic [WORD_W-1:0] RST_HDR_MARKER = 32'hEE12_34EE;
  localparam logic [WORD_W-1:0] RST_HDR_SIZE = 32'h0000_0020;
  localparam logic [WORD_W-1:0] RST_FMT_VERSION = 32'h0000_0001;
  localparam logic [9:0] RST_SKID_MARGIN = 10'd64;
  localparam logic [STAMP_W-1:0] RST_TIMEOUT = 17'd72000;
  localparam logic [STAMP_W-1:0] MAX_TIMEOUT = 17'd130048;
  localparam logic [CREDIT_W-1:0] RST_CREDIT = 8'd3;
  localparam logic [WEIGHT_W-1:0] RST_WEIGHT = 4'd1;

  // Block identifier and release in ID
  localparam int unsigned ID_BLOCK_W = 24;
  localparam int unsigned ID_REV_W = 4;
  localparam logic [ID_BLOCK_W-1:0] LRB_ID_BLOCK = 24'h4C_5242;
  localparam logic [ID_REV_W-1:0] LRB_REV_MAJOR = 4'd1;
  localparam logic [ID_REV_W-1:0] LRB_REV_MINOR = 4'd0;

  // ==========================================================================
  // Several chips
  // ==========================================================================

  // Chip count N (1 to 16) and chip index k (0 to N-1). An event belongs to
  // the chip of its L1ID modulo N, and takes the slot of its quotient modulo
  // the slot count.
  localparam int unsigned MAX_CHIPS = 16;
  localparam int unsigned CHIP_COUNT_W = 5;
  localparam int unsigned CHIP_INDEX_W = 4;

  typedef struct packed {
    logic [CHIP_COUNT_W-1:0] count;
    logic [CHIP_INDEX_W-1:0] index;
  } chip_t;

  localparam chip_t CHIP_SINGLE = '{count: CHIP_COUNT_W'(1), index: '0};

  // Ownership of one L1ID: owner bit, remainder and quotient modulo the slot
  // count
  typedef struct packed {
    logic                    owner;
    logic [CHIP_INDEX_W-1:0] rem;
    logic [SLOT_W-1:0]       slot;
  } own_t;

  // ==========================================================================
  // Error bits
  // ==========================================================================

  // Common error bits of the first status word (bits 4:0) and LRS, the
  // common bit 1 of the second status word, packed as one summary.
  typedef struct packed {
    logic lrs;
    logic dofl;
    logic idte;
    logic tout;
    logic evmm;
    logic bcmm;
  } err_sum_t;

  localparam int unsigned ERR_SUM_W = $bits(err_sum_t);
  localparam int unsigned STATUS0_ERR_W = 5;
  localparam int unsigned STATUS1_LRS_BIT = 1;

  // Checks made by the link receiver
  typedef struct packed {
    logic fifo_ovf;
    logic oversize;
    logic garbage;
    logic truncated;
    logic count_err;
    logic src_id_err;
    logic version_err;
    logic size_err;
    logic marker_err;
  } rx_check_t;

  // ==========================================================================
  // Link receiver to page writer
  // ==========================================================================

  typedef struct packed {
    logic [WORD_W-1:0]  status1;
    logic [WORD_W-1:0]  status0;
    logic [TTYPE_W-1:0] ttype;
    logic [WCNT_W-1:0]  status_count;
    logic [WCNT_W-1:0]  data_count;
    logic               data_first;
    logic [WCNT_W-1:0]  words;
    rx_check_t          check;
  } rx_tail_t;

  typedef struct packed {
    logic              tail;
    logic              first;
    logic [2:0]        nwords;
    logic [L1ID_W-1:0] l1id;
    logic [BCID_W-1:0] bcid;
    own_t              own;
    logic [BEAT_W-1:0] payload;
  } rx_entry_t;

  typedef struct packed {
    logic garbage;
    logic short_drop;
    logic fifo_ovf;
  } rx_evt_t;

  typedef struct packed {
    logic [WORD_W-1:0] start_word;
    logic [WORD_W-1:0] end_word;
    logic [WORD_W-1:0] hdr_marker;
    logic [WORD_W-1:0] hdr_size;
    logic [WORD_W-1:0] fmt_version;
    logic [9:0]        skid_margin;
  } rx_cfg_t;

  // ==========================================================================
  // Page store
  // ==========================================================================

  typedef struct packed {
    logic [PAGE_W-1:0]       head;
    logic [FRAG_PAGES_W-1:0] pages;
  } chain_t;

  typedef struct packed {
    logic [PAGE_W-1:0]       head;
    logic [FRAG_BEATS_W-1:0] beats;
  } rd_cmd_t;

  typedef struct packed {
    logic [BEAT_W-1:0] data;
    logic              last;
  } rd_beat_t;

  // ==========================================================================
  // Fragment commit and slot descriptors
  // ==========================================================================

  typedef struct packed {
    logic [LINK_W-1:0]       link;
    logic [L1ID_W-1:0]       l1id;
    logic [BCID_W-1:0]       bcid;
    logic [TTYPE_W-1:0]      ttype;
    logic [PAGE_W-1:0]       head;
    logic [FRAG_PAGES_W-1:0] pages;
    logic [WCNT_W-1:0]       words;
    logic [WCNT_W-1:0]       status_count;
    logic                    data_first;
    err_sum_t                err;
    rx_check_t               check;
    own_t                    own;
  } frag_commit_t;

  typedef struct packed {
    logic [PAGE_W-1:0]       head;
    logic [FRAG_PAGES_W-1:0] pages;
    logic [WCNT_W-1:0]       words;
    logic [WCNT_W-1:0]       status_count;
    logic                    data_first;
    logic [BCID_W-1:0]       bcid;
    logic [TTYPE_W-1:0]      ttype;
    err_sum_t                err;
  } desc_t;

  typedef enum logic [1:0] {
    CLOSE_TIMEOUT  = 2'd0,
    CLOSE_COMPLETE = 2'd1
  } close_kind_e;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    close_kind_e       kind;
  } tclose_t;

  typedef struct packed {
    logic [SLOT_W-1:0]    slot;
    logic [L1ID_W-1:0]    l1id;
    logic [MAX_LINKS-1:0] present;
    logic [MAX_LINKS-1:0] missing;
    logic                 tout;
  } close_t;

  typedef struct packed {
    logic frag;
    logic idte;
    logic dofl;
    logic dup;
    logic late;
    logic evmm;
    logic window_drop;
    logic foreign;
  } asm_evt_t;

  // ==========================================================================
  // Record, dispatch and decision exchange
  // ==========================================================================

  typedef struct packed {
    logic [L1ID_W-1:0] l1id;
    logic [NODE_W-1:0] node;
  } alloc_req_t;

  typedef struct packed {
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0]    gen;
  } alloc_rsp_t;

  typedef struct packed {
    logic [L1ID_W-1:0]   l1id;
    logic [HANDLE_W-1:0] handle;
    logic [GEN_W-1:0]    gen;
    logic [EPOCH_W-1:0]  epoch;
    logic [NODE_W-1:0]   node;
  } notice_t;

  // Decision word, input and output
  typedef struct packed {
    logic                  forced;
    logic [EPOCH_W-1:0]    epoch;
    logic [DECISION_W-1:0] decision;
    logic [GEN_W-1:0]      gen;
    logic [NODE_W-1:0]     node;
    logic [HANDLE_W-1:0]   handle;
    logic [L1ID_W-1:0]     l1id;
  } dec_word_t;

  typedef enum logic [3:0] {
    KIND_RECORD = 4'h1,
    KIND_NOTICE = 4'h2
  } beat_kind_e;

  // First header beat of a record, also the whole reassignment notice
  typedef struct packed {
    logic [2:0]             rsvd;
    logic [REC_BEATS_W-1:0] beats;
    beat_kind_e             kind;
    logic [MAX_LINKS-1:0]   missing;
    logic [MAX_LINKS-1:0]   present;
    logic [NODE_W-1:0]      node;
    logic                   tout;
    logic [EPOCH_W-1:0]     epoch;
    logic [GEN_W-1:0]       gen;
    logic [HANDLE_W-1:0]    handle;
    logic [TTYPE_W-1:0]     ttype;
    logic [BCID_W-1:0]      bcid;
    logic [L1ID_W-1:0]      l1id;
  } rec_hdr0_t;

  localparam int unsigned REC_HDR_BEATS = 3;
  localparam int unsigned HDR_LINK_FIELD_W = 8;

  // RoI sideband, one per record beat
  typedef struct packed {
    logic [WORDS_PER_BEAT-1:0] roi;
    logic [LINK_W-1:0]         link;
    logic                      first;
    logic                      last;
  } roi_side_t;

  typedef struct packed {
    logic record;
    logic tout;
    logic notice;
    logic mon_copy;
    logic mon_skip;
  } rec_evt_t;

  typedef struct packed {
    logic bcmm;
    logic missing;
  } rec_link_evt_t;

  typedef struct packed {
    logic dec_in;
    logic forwarded;
    logic forced;
    logic reassigned;
    logic unknown;
    logic stale;
    logic duplicate;
    logic wrong_node;
  } dec_evt_t;

  // ==========================================================================
  // Node configuration and state
  // ==========================================================================

  typedef struct packed {
    logic                enable;
    logic [WEIGHT_W-1:0] weight;
    logic [CREDIT_W-1:0] credit;
  } node_cfg_t;

  typedef struct packed {
    logic                alive;
    logic [7:0]          misses;
    logic [CREDIT_W-1:0] outstanding;
  } node_stat_t;

  typedef enum logic {
    MODE_REASSIGN = 1'b0,
    MODE_FORCE    = 1'b1
  } dec_mode_e;

  typedef struct packed {
    dec_mode_e          mode;
    logic [11:0]        overdue;
    logic [3:0]         max_reassign;
    logic [7:0]         dead_misses;
    logic [EPOCH_W-1:0] epoch;
  } dec_cfg_t;

  // Coarse decision time unit, in cycles
  localparam int unsigned DEC_TIME_SHIFT = 14;
  localparam int unsigned DEC_TIME_W = 12;
  localparam logic [11:0] RST_OVERDUE = 12'd1464;
  localparam logic [3:0] RST_MAX_REASSIGN = 4'd2;
  localparam logic [7:0] RST_DEAD_MISSES = 8'd4;

  // ==========================================================================
  // Throttle water marks
  // ==========================================================================

  typedef struct packed {
    logic [SLOT_W:0]   slot_hi;
    logic [SLOT_W:0]   slot_lo;
    logic [PAGE_W:0]   page_on;
    logic [PAGE_W:0]   page_off;
    logic [HANDLE_W:0] dec_hi;
    logic [HANDLE_W:0] dec_lo;
  } marks_t;

  typedef struct packed {
    logic [PAGE_W:0] pages;
    logic [SLOT_W:0] events;
  } reserve_t;

  // ==========================================================================
  // Monitor selector
  // ==========================================================================

  // Restart is a one-cycle pulse on every prescale write
  typedef struct packed {
    logic               enable;
    logic               errors;
    logic [TTYPE_W-1:0] ttype_value;
    logic [TTYPE_W-1:0] ttype_mask;
    logic [15:0]        prescale;
    logic               restart;
  } mon_sel_t;

  // ==========================================================================
  // Request builder
  // ==========================================================================

  localparam int unsigned MAP_IDX_W = 12;
  localparam int unsigned ROB_W = 11;
  localparam int unsigned ROB_COUNT_W = 7;
  localparam int unsigned ROB_SPACE_W = 12;
  localparam int unsigned ROI_LIMIT_W = 11;
  localparam int unsigned PIECE_ROBS = 64;
  localparam int unsigned SEL_MAX_W = 12;

  localparam logic [ROB_SPACE_W-1:0] RST_ROB_SPACE = 12'd2048;
  localparam logic [ROI_LIMIT_W-1:0] RST_ROI_LIMIT = 11'd2047;
  localparam logic [WORD_W-1:0] RST_LINK_SEL = 32'h0399_0000;

  // RoI map entry, also its TABLE_DATA layout without the gap at 15:11
  typedef struct packed {
    logic [ROB_COUNT_W-1:0] count;
    logic [ROB_W-1:0]       first;
  } map_entry_t;

  // Field selector of one link, in its register layout
  typedef struct packed {
    logic [1:0]           rsvd;
    logic [3:0]           type_w;
    logic [4:0]           type_lsb;
    logic [3:0]           pos_w;
    logic [4:0]           pos_lsb;
    logic [MAP_IDX_W-1:0] base;
  } link_sel_t;

  // Record beat kept by the request builder
  typedef struct packed {
    logic [BEAT_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] roi;
    logic [LINK_W-1:0]         link;
    logic                      first;
    logic                      last;
  } roi_beat_t;

  // Record fields that every request of the event carries
  typedef struct packed {
    logic [L1ID_W-1:0]   l1id;
    logic [NODE_W-1:0]   node;
    logic [HANDLE_W-1:0] handle;
    logic                lrs;
  } req_event_t;

  // Request beat
  typedef struct packed {
    logic [PIECE_ROBS-1:0] robs;
    logic                  zero;
    logic                  lrs;
    logic [HANDLE_W-1:0]   handle;
    logic [SERVER_W-1:0]   server;
    logic [NODE_W-1:0]     node;
    logic [L1ID_W-1:0]     l1id;
  } req_beat_t;

  // Registers of the request builder used by the datapath
  typedef struct packed {
    logic                   enable;
    logic [ROB_SPACE_W-1:0] rob_space;
    logic [ROI_LIMIT_W-1:0] roi_limit;
  } robreq_cfg_t;

  // ==========================================================================
  // Reports to the error log and the per-node counters
  // ==========================================================================

  // Link receiver, per link: events with the L1ID of the link's last header
  typedef struct packed {
    logic [L1ID_W-1:0] l1id;
    rx_evt_t           evt;
  } rx_rpt_t;

  // Assembler: outcome of the commit leaving the slot pipeline
  typedef struct packed {
    logic              valid;
    logic [LINK_W-1:0] link;
    logic [L1ID_W-1:0] l1id;
    rx_check_t         check;
    asm_evt_t          evt;
    logic              page_refused;
  } asm_rpt_t;

  // Record builder: one per record started on the record stream
  typedef struct packed {
    logic                 valid;
    logic [L1ID_W-1:0]    l1id;
    logic [NODE_W-1:0]    node;
    logic                 tout;
    logic [MAX_LINKS-1:0] missing;
    logic [MAX_LINKS-1:0] bcmm;
  } rec_rpt_t;

  // Decision table: result of the operation in the write stage. Node is the
  // node named by the decision word, or the entry's node for a sweep result.
  typedef struct packed {
    dec_evt_t          evt;
    logic [L1ID_W-1:0] l1id;
    logic [NODE_W-1:0] node;
    logic [NODE_W-1:0] new_node;
  } dec_rpt_t;

  // Dispatcher: a node declared dead
  typedef struct packed {
    logic              valid;
    logic [NODE_W-1:0] node;
  } node_dead_t;

  // ==========================================================================
  // Register window handed to a unit
  // ==========================================================================

  // One request per access, answered by one response in a later cycle
  typedef struct packed {
    logic                  write;
    logic [11:0]           addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } win_req_t;

  typedef struct packed {
    logic [APB_DATA_W-1:0] rdata;
    logic                  err;
  } win_rsp_t;

endpackage
/* verilator lint_on UNUSEDPARAM */

// ============================================================================
// lrb_csr.sv
// APB4 register file, counters and flush control
// ============================================================================

module lrb_csr
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
) (
    input logic clk_i,
    input logic rst_ni,

    // Chip straps, and the datapath reset that loads the value in effect
    input logic  dp_rst_ni,
    input chip_t chip_strap_i,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Configuration
    output rx_cfg_t                               rx_cfg_o,
    output logic      [CFG.links-1:0][WORD_W-1:0] src_id_o,
    output logic      [CFG.links-1:0]             link_en_o,
    output logic      [  STAMP_W-1:0]             timeout_o,
    output marks_t                                marks_o,
    output reserve_t                              reserve_o,
    output dec_cfg_t                              dec_cfg_o,
    output node_cfg_t [CFG.nodes-1:0]             node_cfg_o,
    output logic                                  revive_valid_o,
    output logic      [   NODE_W-1:0]             revive_node_o,
    output mon_sel_t                              mon_sel_o,
    output chip_t                                 chip_eff_o,
    output logic                                  held_o,

    // Register window of the request builder
    output logic     robreq_win_valid_o,
    output win_req_t robreq_win_o,
    input  logic     robreq_win_rsp_valid_i,
    input  win_rsp_t robreq_win_rsp_i,

    // Flush
    output logic quiesce_o,
    input  logic rec_quiet_i,
    input  logic dec_quiet_i,
    output logic dp_rst_req_o,
    input  logic dp_active_i,

    // Datapath status
    input logic       [     PAGE_W:0] free_pages_i,
    input logic       [     SLOT_W:0] slots_used_i,
    input logic       [   HANDLE_W:0] dec_used_i,
    input logic                       busy_i,
    input node_stat_t [CFG.nodes-1:0] node_stat_i,

    // Events
    input rx_evt_t       [CFG.links-1:0] rx_evt_i,
    input asm_evt_t      [CFG.links-1:0] asm_evt_i,
    input rec_evt_t                      rec_evt_i,
    input rec_link_evt_t [CFG.links-1:0] rec_link_evt_i,
    input dec_evt_t                      dec_evt_i,

    // Reports to the error log and the per-node counters
    input rx_rpt_t    [CFG.links-1:0] rx_rpt_i,
    input asm_rpt_t                   asm_rpt_i,
    input rec_rpt_t                   rec_rpt_i,
    input dec_rpt_t                   dec_rpt_i,
    input node_dead_t                 node_dead_i,
    input logic                       credit_ret_valid_i,
    input logic       [   NODE_W-1:0] credit_ret_node_i,
    input logic                       credit_ret_miss_i
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned NODES = CFG.nodes;
  localparam int unsigned SLOTS = CFG.slots;
  localparam int unsigned PAGES = CFG.pages;
  localparam int unsigned HANDLES = CFG.handles;

  // ==========================================================================
  // Register map
  // ==========================================================================

  // Word index of the control registers below 0x100
  localparam int unsigned R_ID = 0;
  localparam int unsigned R_BUILD = 1;
  localparam int unsigned R_CTRL = 2;
  localparam int unsigned R_STATUS = 3;
  localparam int unsigned R_LINK_EN = 4;
  localparam int unsigned R_EPOCH = 5;
  localparam int unsigned R_START_WORD = 6;
  localparam int unsigned R_END_WORD = 7;
  localparam int unsigned R_HDR_MARKER = 8;
  localparam int unsigned R_HDR_SIZE = 9;
  localparam int unsigned R_FMT_VERSION = 10;
  localparam int unsigned R_SKID_MARGIN = 11;
  localparam int unsigned R_TIMEOUT = 12;
  localparam int unsigned R_SLOT_MARKS = 13;
  localparam int unsigned R_PAGE_MARKS = 14;
  localparam int unsigned R_DEC_MARKS = 15;
  localparam int unsigned R_RESERVE = 16;
  localparam int unsigned R_DEC_CTRL = 17;
  localparam int unsigned R_NODE_REVIVE = 18;
  localparam int unsigned R_CHIP = 19;
  localparam int unsigned R_SLOTS_USED = 20;
  localparam int unsigned R_FREE_PAGES = 21;
  localparam int unsigned R_DEC_USED = 22;
  localparam int unsigned R_MON_SEL = 24;
  localparam int unsigned R_MON_PRESCALE = 25;
  localparam int unsigned CtrlWords = 26;

  // Upper address bits of each window
  localparam logic [7:0] WIN_CONTROL = 8'h00;
  localparam logic [7:0] WIN_SRC_ID = 8'h01;
  localparam logic [5:0] WIN_NODE_CFG = 6'h01;
  localparam logic [5:0] WIN_NODE_STAT = 6'h02;
  localparam logic [5:0] WIN_LINK_COUNT = 6'h04;
  localparam logic [7:0] WIN_BLOCK_COUNT = 8'h20;
  localparam logic [7:0] WIN_LOG = 8'h28;
  localparam logic [1:0] WIN_NODE_COUNT = 2'b01;
  localparam int unsigned NodeCounters = 9;
  localparam int unsigned LogDepth = 256;

  // The error log window has no word at index 3
  localparam logic [2:0] LOG_HOLE = 3'd3;
  localparam int unsigned LinkCounters = 13;
  localparam int unsigned BlockCounters = 13;

  // ==========================================================================
  // Reset values
  // ==========================================================================

  localparam logic [31:0] ID_VALUE = {LRB_ID_BLOCK, LRB_REV_MAJOR, LRB_REV_MINOR};
  localparam logic [31:0] BUILD_VALUE = (32'(CFG.robreq) << 24) | ($clog2(
      PAGES
  ) << 16) | ($clog2(
      SLOTS
  ) << 8) | LINKS;

  localparam int unsigned DecHiReset = (HANDLES > 64) ? HANDLES - 64 : HANDLES - 1;
  localparam int unsigned DecLoReset = (HANDLES > 256) ? HANDLES - 256 : DecHiReset - 1;

  localparam logic [SLOT_W:0] RST_SLOT_HI = (SLOT_W + 1)'(SLOTS * 7 / 8);
  localparam logic [SLOT_W:0] RST_SLOT_LO = (SLOT_W + 1)'(SLOTS * 3 / 4);
  localparam logic [PAGE_W:0] RST_PAGE_ON = (PAGE_W + 1)'(PAGES / 8);
  localparam logic [PAGE_W:0] RST_PAGE_OFF = (PAGE_W + 1)'(PAGES / 4);
  localparam logic [HANDLE_W:0] RST_DEC_HI = (HANDLE_W + 1)'(DecHiReset);
  localparam logic [HANDLE_W:0] RST_DEC_LO = (HANDLE_W + 1)'(DecLoReset);
  localparam logic [PAGE_W:0] RST_RESERVE_PAGES = (PAGE_W + 1)'(4 * LINKS);
  localparam logic [SLOT_W:0] RST_RESERVE_EVENTS = (SLOT_W + 1)'(8);

  // ==========================================================================
  // APB access
  // ==========================================================================

  logic [APB_ADDR_W-1:0] addr_q;
  logic                  write_q;
  logic [APB_DATA_W-1:0] wdata_q;
  logic [           3:0] strb_q;
  logic                  ready_q;
  logic                  taken_q;
  logic                  node_count_read;
  logic                  node_rd_done;
  logic                  in_window;
  logic [APB_DATA_W-1:0] win_rdata;
  logic                  win_err;

  // Per-node counter reads wait for the counter RAM
  lrb_csr_apb #(
      .win_req_t      (win_req_t),
      .win_rsp_t      (win_rsp_t),
      .WINDOW_WAIT_MAX(CFG.roi_map_entries + 8)
  ) u_apb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pready_o       (ready_q),
      .taken_o        (taken_q),
      .addr_o         (addr_q),
      .write_o        (write_q),
      .wdata_o        (wdata_q),
      .strb_o         (strb_q),
      .slow_read_i    (node_count_read),
      .slow_done_i    (node_rd_done),
      .win_access_o   (in_window),
      .win_rdata_o    (win_rdata),
      .win_err_o      (win_err),
      .win_valid_o    (robreq_win_valid_o),
      .win_o          (robreq_win_o),
      .win_rsp_valid_i(robreq_win_rsp_valid_i),
      .win_rsp_i      (robreq_win_rsp_i)
  );

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  logic       aligned;
  logic [4:0] ctrl_idx;
  logic       in_control;
  logic       in_src_id;
  logic       in_node_cfg;
  logic       in_node_stat;
  logic       in_link_count;
  logic       in_block_count;
  logic       in_log;
  logic       in_node_count;
  logic [2:0] log_idx;
  logic [3:0] node_counter;
  logic       ctrl_mapped;
  logic       ctrl_datapath;
  logic       mapped;
  logic       datapath_reg;
  logic       chip_write_err;
  logic       chip_field_err;
  logic       access_err;
  logic [7:0] word_idx;
  logic [3:0] count_idx;
  logic [3:0] count_link;

  assign aligned = (addr_q[1:0] == 2'b00);
  assign ctrl_idx = addr_q[6:2];
  assign word_idx = addr_q[9:2];
  assign count_idx = addr_q[5:2];
  assign count_link = addr_q[9:6];
  assign log_idx = addr_q[4:2];
  assign node_counter = addr_q[5:2];

  assign ctrl_mapped = (addr_q[7] == 1'b0) &&
      ((32'(ctrl_idx) <= R_CHIP) || (32'(ctrl_idx) == R_SLOTS_USED) ||
       (32'(ctrl_idx) == R_FREE_PAGES) || (32'(ctrl_idx) == R_DEC_USED) ||
       (32'(ctrl_idx) == R_MON_SEL) || (32'(ctrl_idx) == R_MON_PRESCALE));
  assign ctrl_datapath = (32'(ctrl_idx) == R_SLOTS_USED) ||
      (32'(ctrl_idx) == R_FREE_PAGES) || (32'(ctrl_idx) == R_DEC_USED);

  assign in_control = aligned && (addr_q[15:8] == WIN_CONTROL) && ctrl_mapped;
  assign in_src_id = aligned && (addr_q[15:8] == WIN_SRC_ID) && (32'(addr_q[7:2]) < LINKS);
  assign in_node_cfg = aligned && (addr_q[15:10] == WIN_NODE_CFG) && (32'(word_idx) < NODES);
  assign in_node_stat = aligned && (addr_q[15:10] == WIN_NODE_STAT) && (32'(word_idx) < NODES);
  assign in_link_count = aligned && (addr_q[15:10] == WIN_LINK_COUNT) &&
      (32'(count_link) < LINKS) && (32'(count_idx) < LinkCounters);
  assign in_block_count = aligned && (addr_q[15:8] == WIN_BLOCK_COUNT) &&
      (32'(addr_q[7:2]) < BlockCounters);

  assign in_log = aligned && (addr_q[15:8] == WIN_LOG) && (addr_q[7:5] == '0) &&
      (log_idx != LOG_HOLE);
  assign in_node_count = aligned && (addr_q[15:14] == WIN_NODE_COUNT) &&
      (32'(addr_q[13:6]) < NODES) && (32'(node_counter) < NodeCounters);
  assign node_count_read = taken_q && in_node_count && !write_q;

  assign mapped = in_control || in_src_id || in_node_cfg || in_node_stat ||
      in_link_count || in_block_count || in_log || in_node_count;
  assign datapath_reg = in_node_stat || (in_control && ctrl_datapath);
  assign chip_write_err = write_q && in_control && (32'(ctrl_idx) == R_CHIP) && chip_field_err;
  assign access_err = !mapped || (datapath_reg && !dp_active_i) || chip_write_err;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                                ctrl_mode_q;
  logic                                flush_done_q;
  logic      [  LINKS-1:0]             link_en_q;
  logic      [EPOCH_W-1:0]             epoch_q;
  rx_cfg_t                             rx_cfg_q;
  logic      [STAMP_W-1:0]             timeout_q;
  marks_t                              marks_q;
  reserve_t                            reserve_q;
  logic      [       11:0]             overdue_q;
  logic      [        3:0]             max_reassign_q;
  logic      [        7:0]             dead_misses_q;
  logic      [  LINKS-1:0][WORD_W-1:0] src_id_q;
  node_cfg_t [  NODES-1:0]             node_cfg_q;
  logic                                revive_valid_q;
  logic      [ NODE_W-1:0]             revive_node_q;
  mon_sel_t                            mon_sel_q;

  logic                                flush_busy;
  logic                                flush_done;
  logic                                flush_start;
  logic                                run_request;
  logic                                wr_fire;
  chip_t                               chip_written;
  chip_t                               chip_eff;
  logic                                held;

  assign wr_fire = psel_i && penable_i && ready_q && write_q && !access_err;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strobe);
    for (int b = 0; b < 4; b++) begin
      merge[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Control register words
  // --------------------------------------------------------------------------

  logic [31:0] ctrl_word[CtrlWords];

  always_comb begin
    for (int i = 0; i < int'(CtrlWords); i++) begin
      ctrl_word[i] = '0;
    end
    ctrl_word[R_ID]                   = ID_VALUE;
    ctrl_word[R_BUILD]                = BUILD_VALUE;
    ctrl_word[R_CTRL][0]              = flush_busy;
    ctrl_word[R_CTRL][1]              = ctrl_mode_q;
    ctrl_word[R_STATUS][0]            = flush_done_q;
    ctrl_word[R_STATUS][1]            = !dp_active_i;
    ctrl_word[R_STATUS][2]            = busy_i || !dp_active_i || held;
    ctrl_word[R_STATUS][3]            = held;
    ctrl_word[R_LINK_EN][LINKS-1:0]   = link_en_q;
    ctrl_word[R_EPOCH][EPOCH_W-1:0]   = epoch_q;
    ctrl_word[R_START_WORD]           = rx_cfg_q.start_word;
    ctrl_word[R_END_WORD]             = rx_cfg_q.end_word;
    ctrl_word[R_HDR_MARKER]           = rx_cfg_q.hdr_marker;
    ctrl_word[R_HDR_SIZE]             = rx_cfg_q.hdr_size;
    ctrl_word[R_FMT_VERSION]          = rx_cfg_q.fmt_version;
    ctrl_word[R_SKID_MARGIN][9:0]     = rx_cfg_q.skid_margin;
    ctrl_word[R_TIMEOUT][STAMP_W-1:0] = timeout_q;
    ctrl_word[R_SLOT_MARKS][8:0]      = marks_q.slot_hi;
    ctrl_word[R_SLOT_MARKS][24:16]    = marks_q.slot_lo;
    ctrl_word[R_PAGE_MARKS][13:0]     = marks_q.page_on;
    ctrl_word[R_PAGE_MARKS][29:16]    = marks_q.page_off;
    ctrl_word[R_DEC_MARKS][14:0]      = marks_q.dec_hi;
    ctrl_word[R_DEC_MARKS][30:16]     = marks_q.dec_lo;
    ctrl_word[R_RESERVE][13:0]        = reserve_q.pages;
    ctrl_word[R_RESERVE][24:16]       = reserve_q.events;
    ctrl_word[R_DEC_CTRL][11:0]       = overdue_q;
    ctrl_word[R_DEC_CTRL][15:12]      = max_reassign_q;
    ctrl_word[R_DEC_CTRL][23:16]      = dead_misses_q;
    ctrl_word[R_CHIP][4:0]            = chip_written.count;
    ctrl_word[R_CHIP][11:8]           = chip_written.index;
    ctrl_word[R_CHIP][20:16]          = chip_eff.count;
    ctrl_word[R_CHIP][27:24]          = chip_eff.index;
    ctrl_word[R_SLOTS_USED][8:0]      = slots_used_i;
    ctrl_word[R_FREE_PAGES][13:0]     = free_pages_i;
    ctrl_word[R_DEC_USED][14:0]       = dec_used_i;
    ctrl_word[R_MON_SEL][7:0]         = mon_sel_q.ttype_mask;
    ctrl_word[R_MON_SEL][15:8]        = mon_sel_q.ttype_value;
    ctrl_word[R_MON_SEL][16]          = mon_sel_q.errors;
    ctrl_word[R_MON_SEL][17]          = mon_sel_q.enable;
    ctrl_word[R_MON_PRESCALE][15:0]   = mon_sel_q.prescale;
  end

  // --------------------------------------------------------------------------
  // Control register writes
  // --------------------------------------------------------------------------

  logic               ctrl_wr     [CtrlWords];
  logic [       31:0] ctrl_new    [CtrlWords];
  logic [STAMP_W-1:0] timeout_new;

  always_comb begin
    for (int i = 0; i < int'(CtrlWords); i++) begin
      ctrl_wr[i]  = wr_fire && in_control && (32'(ctrl_idx) == i);
      ctrl_new[i] = merge(ctrl_word[i], wdata_q, strb_q);
    end
  end

  // A timeout past the specification's maximum is stored as that maximum.
  // Reserved bits take no part in the comparison.
  assign timeout_new = (ctrl_new[R_TIMEOUT][STAMP_W-1:0] <= MAX_TIMEOUT) ?
      ctrl_new[R_TIMEOUT][STAMP_W-1:0] : MAX_TIMEOUT;

  assign flush_start = ctrl_wr[R_CTRL] && strb_q[0] && wdata_q[0];
  assign run_request = ctrl_wr[R_CTRL] && strb_q[0] && wdata_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_mode_q          <= 1'b0;
      flush_done_q         <= 1'b0;
      link_en_q            <= '1;
      epoch_q              <= '0;
      rx_cfg_q.start_word  <= RST_START_WORD;
      rx_cfg_q.end_word    <= RST_END_WORD;
      rx_cfg_q.hdr_marker  <= RST_HDR_MARKER;
      rx_cfg_q.hdr_size    <= RST_HDR_SIZE;
      rx_cfg_q.fmt_version <= RST_FMT_VERSION;
      rx_cfg_q.skid_margin <= RST_SKID_MARGIN;
      timeout_q            <= RST_TIMEOUT;
      marks_q.slot_hi      <= RST_SLOT_HI;
      marks_q.slot_lo      <= RST_SLOT_LO;
      marks_q.page_on      <= RST_PAGE_ON;
      marks_q.page_off     <= RST_PAGE_OFF;
      marks_q.dec_hi       <= RST_DEC_HI;
      marks_q.dec_lo       <= RST_DEC_LO;
      reserve_q.pages      <= RST_RESERVE_PAGES;
      reserve_q.events     <= RST_RESERVE_EVENTS;
      overdue_q            <= RST_OVERDUE;
      max_reassign_q       <= RST_MAX_REASSIGN;
      dead_misses_q        <= RST_DEAD_MISSES;
      mon_sel_q            <= '0;
    end else begin
      if (ctrl_wr[R_CTRL]) begin
        ctrl_mode_q <= ctrl_new[R_CTRL][1];
      end

      // A new flush clears the old done flag, and completion wins over a
      // write-one-to-clear in the same cycle.
      if (flush_done) begin
        flush_done_q <= 1'b1;
      end else if (flush_start && !flush_busy) begin
        flush_done_q <= 1'b0;
      end else if (ctrl_wr[R_STATUS] && strb_q[0] && wdata_q[0]) begin
        flush_done_q <= 1'b0;
      end

      if (ctrl_wr[R_LINK_EN]) begin
        link_en_q <= ctrl_new[R_LINK_EN][LINKS-1:0];
      end

      // A write in the cycle the flush ends wins over the increment.
      if (ctrl_wr[R_EPOCH]) begin
        epoch_q <= ctrl_new[R_EPOCH][EPOCH_W-1:0];
      end else if (flush_done) begin
        epoch_q <= epoch_q + 1'b1;
      end

      if (ctrl_wr[R_START_WORD]) begin
        rx_cfg_q.start_word <= ctrl_new[R_START_WORD];
      end
      if (ctrl_wr[R_END_WORD]) begin
        rx_cfg_q.end_word <= ctrl_new[R_END_WORD];
      end
      if (ctrl_wr[R_HDR_MARKER]) begin
        rx_cfg_q.hdr_marker <= ctrl_new[R_HDR_MARKER];
      end
      if (ctrl_wr[R_HDR_SIZE]) begin
        rx_cfg_q.hdr_size <= ctrl_new[R_HDR_SIZE];
      end
      if (ctrl_wr[R_FMT_VERSION]) begin
        rx_cfg_q.fmt_version <= ctrl_new[R_FMT_VERSION];
      end
      if (ctrl_wr[R_SKID_MARGIN]) begin
        rx_cfg_q.skid_margin <= ctrl_new[R_SKID_MARGIN][9:0];
      end
      if (ctrl_wr[R_TIMEOUT]) begin
        timeout_q <= timeout_new;
      end
      if (ctrl_wr[R_SLOT_MARKS]) begin
        marks_q.slot_hi <= ctrl_new[R_SLOT_MARKS][8:0];
        marks_q.slot_lo <= ctrl_new[R_SLOT_MARKS][24:16];
      end
      if (ctrl_wr[R_PAGE_MARKS]) begin
        marks_q.page_on  <= ctrl_new[R_PAGE_MARKS][13:0];
        marks_q.page_off <= ctrl_new[R_PAGE_MARKS][29:16];
      end
      if (ctrl_wr[R_DEC_MARKS]) begin
        marks_q.dec_hi <= ctrl_new[R_DEC_MARKS][14:0];
        marks_q.dec_lo <= ctrl_new[R_DEC_MARKS][30:16];
      end
      if (ctrl_wr[R_RESERVE]) begin
        reserve_q.pages  <= ctrl_new[R_RESERVE][13:0];
        reserve_q.events <= ctrl_new[R_RESERVE][24:16];
      end
      if (ctrl_wr[R_DEC_CTRL]) begin
        overdue_q      <= ctrl_new[R_DEC_CTRL][11:0];
        max_reassign_q <= ctrl_new[R_DEC_CTRL][15:12];
        dead_misses_q  <= ctrl_new[R_DEC_CTRL][23:16];
      end

      // Monitor selector, with a prescale restart on every write
      if (ctrl_wr[R_MON_SEL]) begin
        mon_sel_q.ttype_mask  <= ctrl_new[R_MON_SEL][7:0];
        mon_sel_q.ttype_value <= ctrl_new[R_MON_SEL][15:8];
        mon_sel_q.errors      <= ctrl_new[R_MON_SEL][16];
        mon_sel_q.enable      <= ctrl_new[R_MON_SEL][17];
      end
      if (ctrl_wr[R_MON_PRESCALE]) begin
        mon_sel_q.prescale <= ctrl_new[R_MON_PRESCALE][15:0];
      end
      mon_sel_q.restart <= ctrl_wr[R_MON_PRESCALE];
    end
  end

  // --------------------------------------------------------------------------
  // Source identifiers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(LINKS); k++) begin
        src_id_q[k] <= k;
      end
    end else begin
      for (int k = 0; k < int'(LINKS); k++) begin
        if (wr_fire && in_src_id && (32'(addr_q[7:2]) == k)) begin
          src_id_q[k] <= merge(src_id_q[k], wdata_q, strb_q);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Node configuration and revive
  // --------------------------------------------------------------------------

  logic        node_cfg_wr;
  logic [31:0] node_cfg_old;
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the merged word are dropped
  logic [31:0] node_cfg_new;
  /* verilator lint_on UNUSEDSIGNAL */

  assign node_cfg_wr = wr_fire && in_node_cfg;

  always_comb begin
    node_cfg_old = '0;
    for (int n = 0; n < int'(NODES); n++) begin
      node_cfg_old |= {15'b0, node_cfg_q[n].enable, 4'b0, node_cfg_q[n].weight,
                       node_cfg_q[n].credit} & {32{32'(word_idx) == n}};
    end
  end

  assign node_cfg_new = merge(node_cfg_old, wdata_q, strb_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < int'(NODES); n++) begin
        node_cfg_q[n].credit <= RST_CREDIT;
        node_cfg_q[n].weight <= RST_WEIGHT;
        node_cfg_q[n].enable <= 1'b0;
      end
      revive_valid_q <= 1'b0;
      revive_node_q  <= '0;
    end else begin
      for (int n = 0; n < int'(NODES); n++) begin
        if (node_cfg_wr && (32'(word_idx) == n)) begin
          node_cfg_q[n].credit <= node_cfg_new[7:0];
          node_cfg_q[n].weight <= node_cfg_new[11:8];
          node_cfg_q[n].enable <= node_cfg_new[16];
        end
      end
      revive_valid_q <= ctrl_wr[R_NODE_REVIVE] && strb_q[0] && (32'(wdata_q[7:0]) < NODES);
      if (ctrl_wr[R_NODE_REVIVE]) begin
        revive_node_q <= wdata_q[7:0];
      end
    end
  end

  // ==========================================================================
  // Chip register, HELD and RUN
  // ==========================================================================

  chip_t chip_value;

  assign chip_value.count = wdata_q[4:0];
  assign chip_value.index = wdata_q[11:8];

  lrb_csr_chip u_chip (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chip_strap_i  (chip_strap_i),
      .dp_rst_ni     (dp_rst_ni),
      .dp_active_i   (dp_active_i),
      .write_i       (ctrl_wr[R_CHIP]),
      .value_i       (chip_value),
      .strb_i        (strb_q[1:0]),
      .write_err_o   (chip_field_err),
      .run_i         (run_request),
      .flush_start_i (flush_start),
      .flush_busy_i  (flush_busy),
      .chip_written_o(chip_written),
      .chip_eff_o    (chip_eff),
      .held_o        (held)
  );

  // ==========================================================================
  // Flush
  // ==========================================================================

  lrb_flush u_flush (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (flush_start),
      .busy_o      (flush_busy),
      .done_o      (flush_done),
      .quiesce_o   (quiesce_o),
      .rec_quiet_i (rec_quiet_i),
      .dec_quiet_i (dec_quiet_i),
      .dp_rst_req_o(dp_rst_req_o),
      .dp_active_i (dp_active_i)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [APB_DATA_W-1:0] link_count_rdata;
  logic [APB_DATA_W-1:0] block_count_rdata;

  lrb_csr_counters #(
      .CFG(CFG)
  ) u_counters (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rx_evt_i      (rx_evt_i),
      .asm_evt_i     (asm_evt_i),
      .rec_evt_i     (rec_evt_i),
      .rec_link_evt_i(rec_link_evt_i),
      .dec_evt_i     (dec_evt_i),
      .link_sel_i    (count_link),
      .count_sel_i   (count_idx),
      .link_rdata_o  (link_count_rdata),
      .block_rdata_o (block_count_rdata)
  );

  // ==========================================================================
  // Error log
  // ==========================================================================

  logic [APB_DATA_W-1:0] log_rdata_d;

  lrb_errlog #(
      .CFG        (CFG),
      .DEPTH      (LogDepth),
      .rx_rpt_t   (rx_rpt_t),
      .asm_rpt_t  (asm_rpt_t),
      .rec_rpt_t  (rec_rpt_t),
      .dec_rpt_t  (dec_rpt_t),
      .node_dead_t(node_dead_t)
  ) u_errlog (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rx_rpt_i (rx_rpt_i),
      .asm_rpt_i(asm_rpt_i),
      .rec_rpt_i(rec_rpt_i),
      .dec_rpt_i(dec_rpt_i),
      .dead_i   (node_dead_i),
      .sel_i    (log_idx),
      .write_i  (wr_fire && in_log),
      .rdata_o  (log_rdata_d)
  );

  // ==========================================================================
  // Per-node counters
  // ==========================================================================

  logic                  node_pass_done;
  logic [APB_DATA_W-1:0] node_rd_data;

  lrb_node_counters #(
      .CFG      (CFG),
      .rec_rpt_t(rec_rpt_t),
      .dec_rpt_t(dec_rpt_t)
  ) u_node_counters (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dp_active_i       (dp_active_i),
      .pass_done_o       (node_pass_done),
      .rec_rpt_i         (rec_rpt_i),
      .dec_rpt_i         (dec_rpt_i),
      .credit_ret_valid_i(credit_ret_valid_i),
      .credit_ret_node_i (credit_ret_node_i),
      .credit_ret_miss_i (credit_ret_miss_i),
      .rd_valid_i        (node_count_read && !ready_q && node_pass_done),
      .rd_node_i         (addr_q[13:6]),
      .rd_counter_i      (node_counter),
      .rd_done_o         (node_rd_done),
      .rd_data_o         (node_rd_data)
  );

  // ==========================================================================
  // Read path
  // ==========================================================================

  logic [APB_DATA_W-1:0] ctrl_rdata_d;
  logic [APB_DATA_W-1:0] src_rdata_d;
  logic [APB_DATA_W-1:0] node_cfg_rdata_d;
  logic [APB_DATA_W-1:0] node_stat_rdata_d;
  logic [APB_DATA_W-1:0] ctrl_rdata_q;
  logic [APB_DATA_W-1:0] src_rdata_q;
  logic [APB_DATA_W-1:0] node_cfg_rdata_q;
  logic [APB_DATA_W-1:0] node_stat_rdata_q;
  logic [APB_DATA_W-1:0] log_rdata_q;
  logic [APB_DATA_W-1:0] node_count_rdata_q;
  logic [APB_DATA_W-1:0] rdata;

  // First read stage, one mux per window
  always_comb begin
    ctrl_rdata_d      = '0;
    src_rdata_d       = '0;
    node_stat_rdata_d = '0;
    for (int i = 0; i < int'(CtrlWords); i++) begin
      ctrl_rdata_d |= ctrl_word[i] & {APB_DATA_W{32'(ctrl_idx) == i}};
    end
    for (int k = 0; k < int'(LINKS); k++) begin
      src_rdata_d |= src_id_q[k] & {APB_DATA_W{32'(addr_q[7:2]) == k}};
    end
    for (int n = 0; n < int'(NODES); n++) begin
      node_stat_rdata_d |= {15'b0, node_stat_i[n].alive, node_stat_i[n].misses,
                            node_stat_i[n].outstanding} & {32{32'(word_idx) == n}};
    end
    // NODE_REVIVE is write-only
    if (32'(ctrl_idx) == R_NODE_REVIVE) begin
      ctrl_rdata_d = '0;
    end
  end

  assign node_cfg_rdata_d = node_cfg_old;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_rdata_q       <= '0;
      src_rdata_q        <= '0;
      node_cfg_rdata_q   <= '0;
      node_stat_rdata_q  <= '0;
      log_rdata_q        <= '0;
      node_count_rdata_q <= '0;
    end else begin
      ctrl_rdata_q      <= ctrl_rdata_d;
      src_rdata_q       <= src_rdata_d;
      node_cfg_rdata_q  <= node_cfg_rdata_d;
      node_stat_rdata_q <= node_stat_rdata_d;
      log_rdata_q       <= log_rdata_d;
      if (node_rd_done) begin
        node_count_rdata_q <= node_rd_data;
      end
    end
  end

  // Second read stage, window select
  always_comb begin
    rdata = '0;
    if (in_control) begin
      rdata = ctrl_rdata_q;
    end
    if (in_src_id) begin
      rdata = src_rdata_q;
    end
    if (in_node_cfg) begin
      rdata = node_cfg_rdata_q;
    end
    if (in_node_stat) begin
      rdata = node_stat_rdata_q;
    end
    if (in_link_count) begin
      rdata = link_count_rdata;
    end
    if (in_block_count) begin
      rdata = block_count_rdata;
    end
    if (in_log) begin
      rdata = log_rdata_q;
    end
    if (in_node_count) begin
      rdata = node_count_rdata_q;
    end
  end

  // Window accesses complete with the request builder's answer
  logic read_ok;

  assign read_ok                = ready_q && !write_q && (in_window || !access_err);
  assign pready_o               = ready_q;
  assign pslverr_o              = ready_q && (in_window ? win_err : access_err);
  assign prdata_o               = read_ok ? (in_window ? win_rdata : rdata) : '0;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign rx_cfg_o               = rx_cfg_q;
  assign src_id_o               = src_id_q;
  assign link_en_o              = link_en_q;
  assign timeout_o              = timeout_q;
  assign marks_o                = marks_q;
  assign reserve_o              = reserve_q;
  assign node_cfg_o             = node_cfg_q;
  assign revive_valid_o         = revive_valid_q;
  assign revive_node_o          = revive_node_q;
  assign mon_sel_o              = mon_sel_q;
  assign chip_eff_o             = chip_eff;
  assign held_o                 = held;

  assign dec_cfg_o.mode         = dec_mode_e'(ctrl_mode_q);
  assign dec_cfg_o.overdue      = overdue_q;
  // The generation has eight values, so more than seven reassignments could
  // bring back an old generation on the same node.
  assign dec_cfg_o.max_reassign = (max_reassign_q > 4'd7) ? 4'd7 : max_reassign_q;
  assign dec_cfg_o.dead_misses  = dead_misses_q;
  assign dec_cfg_o.epoch        = epoch_q;

  /* verilator lint_off UNUSED */
  // Protection attributes carry no meaning in this register map
  logic unused_prot;
  assign unused_prot = ^pprot_i;
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_node_count_after_pass :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (pready_o && node_count_read) |-> node_pass_done)
  else $error("lrb_csr: per-node counter read completed during the clearing pass");

  a_timeout_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_q <= MAX_TIMEOUT)
  else $error("lrb_csr: timeout above its maximum");

  a_flush_done_epoch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (flush_done && !ctrl_wr[R_EPOCH]) |=> (epoch_q == $past(
      epoch_q
  ) + 1'b1))
  else $error("lrb_csr: flush ended without an epoch step");
`endif

endmodule

// ============================================================================
// lrb_robreq_regs.sv
// Request builder registers, tables and span starts
// ============================================================================

module lrb_robreq_regs
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_BUILD,
    parameter type win_req_t = lrb_pkg::win_req_t,
    parameter type win_rsp_t = lrb_pkg::win_rsp_t,
    parameter type map_entry_t = lrb_pkg::map_entry_t,
    parameter type link_sel_t = lrb_pkg::link_sel_t,
    localparam int unsigned Robs = CFG.rob_space,
    localparam int unsigned RobWords = Robs / PIECE_ROBS
) (
    input logic clk_i,
    input logic rst_ni,

    // Register window
    input  logic     win_valid_i,
    input  win_req_t win_i,
    output logic     win_rsp_valid_o,
    output win_rsp_t win_rsp_o,

    // Registers
    output robreq_cfg_t                 cfg_o,
    output link_sel_t   [CFG.links-1:0] link_sel_o,
    input  logic                        span_err_i,

    // RoI map lookups, one per copy
    input  logic                            map_rd_i,
    input  logic       [1:0][MAP_IDX_W-1:0] map_idx_i,
    output map_entry_t [1:0]                map_entry_o,
    output logic                            map_busy_o,

    // Server lookups
    input  logic                srv_rd_i,
    input  logic [   ROB_W-1:0] srv_rob_i,
    output logic [SERVER_W-1:0] srv_server_o,
    output logic                srv_busy_o,

    // Span starts for the walk
    output logic [    Robs-1:0]      span_start_o,
    output logic [RobWords-1:0][5:0] prev_start_o,
    output logic                     walk_hold_o,
    input  logic                     walk_idle_i
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned MapEntries = CFG.roi_map_entries;
  localparam int unsigned MapW = $bits(map_entry_t);
  localparam int unsigned LinkIdxW = (LINKS > 1) ? $clog2(LINKS) : 1;

  localparam logic [11:0] ADDR_CTRL = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_ROB_SPACE = 12'h008;
  localparam logic [11:0] ADDR_ROI_LIMIT = 12'h00C;
  localparam logic [11:0] ADDR_TABLE_ADDR = 12'h010;
  localparam logic [11:0] ADDR_TABLE_DATA = 12'h014;
  localparam logic [11:0] ADDR_LINK_SEL = 12'h100;

  localparam int unsigned TABLE_BIT = 16;
  localparam int unsigned MAP_COUNT_LSB = 16;

  typedef enum logic [2:0] {
    T_IDLE,
    T_START,
    T_MAP_DATA,
    T_SRV_DATA,
    T_SRV_MID,
    T_SRV_RIGHT,
    T_SRV_WRITE
  } table_state_e;

  // A server entry keeps the value of the version in use beside the newest
  typedef struct packed {
    logic [SERVER_W-1:0] held;
    logic [SERVER_W-1:0] newest;
  } srv_entry_t;

  localparam int unsigned SrvW = $bits(srv_entry_t);
  localparam int unsigned SettleCycles = 2;

  function automatic logic [WORD_W-1:0] apply_strb(input logic [WORD_W-1:0] old_value,
                                                   input logic [WORD_W-1:0] new_value,
                                                   input logic [3:0] strb);
    logic [WORD_W-1:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic                           enable_q;
  logic                           span_err_q;
  logic         [ROB_SPACE_W-1:0] rob_space_q;
  logic         [ROI_LIMIT_W-1:0] roi_limit_q;
  logic         [  MAP_IDX_W-1:0] table_index_q;
  logic                           table_server_q;
  logic         [     WORD_W-1:0] table_data_q;
  link_sel_t    [      LINKS-1:0] link_sel_q;
  logic                           clear_q;
  logic         [  MAP_IDX_W-1:0] clear_idx_q;
  table_state_e                   state_q;
  logic                           op_write_q;
  logic                           op_server_q;
  logic         [  MAP_IDX_W-1:0] op_index_q;
  logic                           rsp_valid_q;
  win_rsp_t                       rsp_q;
  logic         [   SERVER_W-1:0] left_q;

  logic                           reg_hit;
  logic                           sel_hit;
  logic         [            9:0] sel_offset;
  logic         [   LinkIdxW-1:0] sel_index;
  logic         [     WORD_W-1:0] reg_rdata;
  logic                           table_access;
  logic         [     WORD_W-1:0] table_wdata;
  logic                           table_done;
  logic         [     WORD_W-1:0] table_rdata;
  logic         [ROB_SPACE_W-1:0] rob_space;

  assign sel_offset = 10'(win_i.addr[11:2] - ADDR_LINK_SEL[11:2]);
  assign sel_index = LinkIdxW'(sel_offset);
  assign sel_hit = (win_i.addr[11:8] == ADDR_LINK_SEL[11:8]) && (win_i.addr[1:0] == 2'b00) &&
      (32'(sel_offset) < LINKS);
  assign table_access = win_valid_i && (win_i.addr == ADDR_TABLE_DATA);
  assign table_wdata = apply_strb(table_data_q, win_i.wdata, win_i.strb);

  always_comb begin
    reg_hit   = 1'b1;
    reg_rdata = '0;
    case (win_i.addr)
      ADDR_CTRL:      reg_rdata[0] = enable_q;
      ADDR_STATUS:    reg_rdata[1:0] = {clear_q, span_err_q};
      ADDR_ROB_SPACE: reg_rdata[ROB_SPACE_W-1:0] = rob_space_q;
      ADDR_ROI_LIMIT: reg_rdata[ROI_LIMIT_W-1:0] = roi_limit_q;
      ADDR_TABLE_ADDR: begin
        reg_rdata[MAP_IDX_W-1:0] = table_index_q;
        reg_rdata[TABLE_BIT]     = table_server_q;
      end
      default: begin
        reg_hit = sel_hit;
        if (sel_hit) begin
          reg_rdata = WORD_W'(link_sel_q[sel_index]);
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      span_err_q     <= 1'b0;
      rob_space_q    <= RST_ROB_SPACE;
      roi_limit_q    <= RST_ROI_LIMIT;
      table_index_q  <= '0;
      table_server_q <= 1'b0;
      table_data_q   <= '0;
      for (int k = 0; k < int'(LINKS); k++) begin
        link_sel_q[k] <= link_sel_t'(RST_LINK_SEL);
      end
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= 1'b0;

      // Register accesses answer in the next cycle
      if (win_valid_i && !table_access) begin
        rsp_valid_q <= 1'b1;
        rsp_q.err   <= !reg_hit;
        rsp_q.rdata <= (win_i.write || !reg_hit) ? '0 : reg_rdata;
        if (win_i.write && reg_hit) begin
          case (win_i.addr)
            ADDR_CTRL: begin
              if (win_i.strb[0]) enable_q <= win_i.wdata[0];
            end
            ADDR_STATUS: begin
              if (win_i.strb[0] && win_i.wdata[0]) span_err_q <= 1'b0;
            end
            ADDR_ROB_SPACE: begin
              rob_space_q <=
                  ROB_SPACE_W'(apply_strb(WORD_W'(rob_space_q), win_i.wdata, win_i.strb));
            end
            ADDR_ROI_LIMIT: begin
              roi_limit_q <=
                  ROI_LIMIT_W'(apply_strb(WORD_W'(roi_limit_q), win_i.wdata, win_i.strb));
            end
            ADDR_TABLE_ADDR: begin
              table_index_q <= MAP_IDX_W'(apply_strb(
                  WORD_W'(table_index_q), win_i.wdata, win_i.strb
              ));
              if (win_i.strb[TABLE_BIT/8]) table_server_q <= win_i.wdata[TABLE_BIT];
            end
            default: begin
              link_sel_q[sel_index] <=
                  link_sel_t'(apply_strb(WORD_W'(link_sel_q[sel_index]), win_i.wdata, win_i.strb) &
                              {2'b00, {(WORD_W - 2) {1'b1}}});
            end
          endcase
        end
      end

      // Table accesses take their index and answer when done
      if (table_access) begin
        table_index_q <= table_index_q + 1'b1;
        if (win_i.write) begin
          table_data_q <= table_wdata;
        end
      end
      if (table_done) begin
        rsp_valid_q <= 1'b1;
        rsp_q.err   <= 1'b0;
        rsp_q.rdata <= op_write_q ? '0 : table_rdata;
        if (!op_write_q) begin
          table_data_q <= table_rdata;
        end
      end

      // A span error in the same cycle as its clear wins
      if (span_err_i) begin
        span_err_q <= 1'b1;
      end
    end
  end

  assign win_rsp_valid_o = rsp_valid_q;
  assign win_rsp_o = rsp_q;

  assign rob_space = ((rob_space_q == '0) || (32'(rob_space_q) > Robs)) ? ROB_SPACE_W'(Robs) :
      rob_space_q;

  always_comb begin
    cfg_o           = '0;
    cfg_o.enable    = enable_q;
    cfg_o.rob_space = rob_space;
    cfg_o.roi_limit = roi_limit_q;
  end

  assign link_sel_o = link_sel_q;

  // ==========================================================================
  // Table accesses
  // ==========================================================================

  logic                      map_op;
  logic                      srv_op;
  logic                      srv_op_write;
  logic       [    MapW-1:0] map_rdata     [2];
  srv_entry_t                srv_rdata;
  logic       [   ROB_W-1:0] op_rob;
  logic       [   ROB_W-1:0] srv_op_rob;
  logic       [SERVER_W-1:0] new_server;
  srv_entry_t                new_srv_entry;
  srv_entry_t                mid_q;
  logic                      mid_pending_q;
  map_entry_t                new_entry;
  logic       [    Robs-1:0] pending_q;

  assign op_rob = ROB_W'(op_index_q);
  assign new_server = table_data_q[SERVER_W-1:0];
  assign new_entry.first = table_data_q[ROB_W-1:0];
  assign new_entry.count = table_data_q[MAP_COUNT_LSB+:ROB_COUNT_W];

  // The first cycle of a map access takes the port. A server access takes
  // it in every cycle up to its write, so the walk never reads an entry
  // between the read and the write of a table access.
  assign map_op = (state_q == T_START) && !clear_q && !op_server_q;
  assign srv_op = ((state_q == T_START) && !clear_q && op_server_q) ||
      (state_q == T_SRV_MID) || (state_q == T_SRV_RIGHT) || (state_q == T_SRV_WRITE);
  assign srv_op_write = (state_q == T_SRV_WRITE);

  // Write order: ROB r-1 at the start, r, r+1, then the write of r
  always_comb begin
    srv_op_rob = op_rob;
    if ((state_q == T_START) && op_write_q) begin
      srv_op_rob = op_rob - 1'b1;
    end else if (state_q == T_SRV_RIGHT) begin
      srv_op_rob = op_rob + 1'b1;
    end
  end

  // The first write of an entry since the last switch keeps the value in
  // use, a later one only replaces the newest
  always_comb begin
    new_srv_entry.newest = new_server;
    new_srv_entry.held   = mid_pending_q ? mid_q.held : mid_q.newest;
  end

  assign table_done = (state_q == T_MAP_DATA) || (state_q == T_SRV_DATA) ||
      (state_q == T_SRV_WRITE) || (map_op && op_write_q);

  map_entry_t read_entry;

  assign read_entry = map_entry_t'(map_rdata[0]);

  always_comb begin
    table_rdata = '0;
    if (state_q == T_MAP_DATA) begin
      table_rdata[ROB_W-1:0] = read_entry.first;
      table_rdata[MAP_COUNT_LSB+:ROB_COUNT_W] = read_entry.count;
    end else if (state_q == T_SRV_DATA) begin
      table_rdata[SERVER_W-1:0] = srv_rdata.newest;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= T_IDLE;
      op_write_q    <= 1'b0;
      op_server_q   <= 1'b0;
      op_index_q    <= '0;
      left_q        <= '0;
      mid_q         <= '0;
      mid_pending_q <= 1'b0;
    end else begin
      case (state_q)
        T_IDLE: begin
          if (table_access) begin
            state_q     <= T_START;
            op_write_q  <= win_i.write;
            op_server_q <= table_server_q;
            op_index_q  <= table_index_q;
          end
        end
        T_START: begin
          if (!clear_q) begin
            if (!op_server_q) begin
              state_q <= op_write_q ? T_IDLE : T_MAP_DATA;
            end else begin
              state_q <= op_write_q ? T_SRV_MID : T_SRV_DATA;
            end
          end
        end
        T_SRV_MID: begin
          state_q <= T_SRV_RIGHT;
          left_q  <= srv_rdata.newest;
        end
        T_SRV_RIGHT: begin
          state_q       <= T_SRV_WRITE;
          mid_q         <= srv_rdata;
          mid_pending_q <= pending_q[op_rob];
        end
        default: state_q <= T_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Server table versions
  // ==========================================================================

  // Writes go to the newest value of each entry and mark it pending, while
  // the walk keeps reading the held value. The pending writes become the
  // version in use together, once the walk is idle, and new events wait for
  // that switch. The walk is held two more cycles while the span prefix
  // settles.
  logic                              pending_any_q;
  logic                              switch_now;
  logic [$clog2(SettleCycles+1)-1:0] settle_q;

  assign switch_now = pending_any_q && walk_idle_i && (state_q == T_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      pending_any_q <= 1'b0;
      settle_q      <= '0;
    end else begin
      if (switch_now) begin
        pending_q     <= '0;
        pending_any_q <= 1'b0;
        settle_q      <= ($clog2(SettleCycles + 1))'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (srv_op_write) begin
        pending_q[op_rob] <= 1'b1;
        pending_any_q     <= 1'b1;
      end
    end
  end

  assign walk_hold_o = pending_any_q || (settle_q != '0);

  // ==========================================================================
  // Clear pass after the reset pin
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q     <= 1'b1;
      clear_idx_q <= '0;
    end else if (clear_q) begin
      clear_idx_q <= clear_idx_q + 1'b1;
      if (32'(clear_idx_q) == MapEntries - 1) begin
        clear_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // RoI map, two copies written together
  // ==========================================================================

  logic map_lookup;

  assign map_busy_o = clear_q || map_op;
  assign map_lookup = map_rd_i && !map_busy_o;

  for (genvar c = 0; c < 2; c++) begin : g_map
    logic                 ram_en;
    logic                 ram_we;
    logic [MAP_IDX_W-1:0] ram_addr;
    logic [     MapW-1:0] ram_wdata;

    always_comb begin
      ram_en    = map_lookup;
      ram_we    = 1'b0;
      ram_addr  = map_idx_i[c];
      ram_wdata = '0;
      if (clear_q) begin
        ram_en   = 1'b1;
        ram_we   = 1'b1;
        ram_addr = clear_idx_q;
      end else if (map_op) begin
        ram_en    = op_write_q || (c == 0);
        ram_we    = op_write_q;
        ram_addr  = op_index_q;
        ram_wdata = MapW'(new_entry);
      end
    end

    lrb_ram_1p #(
        .DEPTH(MapEntries),
        .WIDTH(MapW)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (ram_en),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(map_rdata[c])
    );

    assign map_entry_o[c] = map_entry_t'(map_rdata[c]);
  end

  // ==========================================================================
  // Server table
  // ==========================================================================

  logic                   srv_en;
  logic                   srv_we;
  logic       [ROB_W-1:0] srv_addr;
  srv_entry_t             srv_wdata;
  logic                   walk_read;
  logic                   walk_held_q;

  assign srv_busy_o = clear_q || srv_op;
  assign walk_read  = srv_rd_i && !srv_busy_o;

  always_comb begin
    srv_en    = walk_read;
    srv_we    = 1'b0;
    srv_addr  = srv_rob_i;
    srv_wdata = '0;
    if (clear_q) begin
      srv_en   = (32'(clear_idx_q) < Robs);
      srv_we   = 1'b1;
      srv_addr = ROB_W'(clear_idx_q);
    end else if (srv_op) begin
      srv_en    = 1'b1;
      srv_we    = srv_op_write;
      srv_addr  = srv_op_rob;
      srv_wdata = new_srv_entry;
    end
  end

  lrb_ram_1p #(
      .DEPTH(Robs),
      .WIDTH(SrvW)
  ) u_server_ram (
      .clk_i  (clk_i),
      .en_i   (srv_en),
      .we_i   (srv_we),
      .addr_i (srv_addr),
      .wdata_i(srv_wdata),
      .rdata_o(srv_rdata)
  );

  // The walk takes the held value of an entry written since the last switch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_held_q <= 1'b0;
    end else if (walk_read) begin
      walk_held_q <= pending_q[srv_rob_i];
    end
  end

  assign srv_server_o = walk_held_q ? srv_rdata.held : srv_rdata.newest;

  // ==========================================================================
  // Span starts
  // ==========================================================================

  // A ROB starts a span when its server differs from the one below it. The
  // write of ROB r compares its new server with the newest values of r-1 and
  // r+1 read just before, so the newest starts always match the table. The
  // walk sees the starts of the version in use, copied at each switch.
  logic [Robs-1:0] span_newest_q;
  logic [Robs-1:0] span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_newest_q <= Robs'(1);
      span_q        <= Robs'(1);
    end else begin
      if (srv_op_write) begin
        if (op_rob != '0) begin
          span_newest_q[op_rob] <= (left_q != new_server);
        end
        if (32'(op_rob) < Robs - 1) begin
          span_newest_q[op_rob+1'b1] <= (srv_rdata.newest != new_server);
        end
      end
      if (switch_now) begin
        span_q <= span_newest_q;
      end
    end
  end

  assign span_start_o = span_q;

  // Offset of the last span start below each 64-ROB word, by a prefix over
  // the words. It takes two register stages and settles two cycles after a
  // switch, while the walk is still held.
  logic [RobWords-1:0]      word_has;
  logic [RobWords-1:0][5:0] word_last;
  logic [RobWords-1:0][5:0] prev_start_q;

  // Highest set bit by halving, six levels deep
  function automatic logic [5:0] highest_bit(input logic [PIECE_ROBS-1:0] bits);
    logic [PIECE_ROBS-1:0] window;
    logic [5:0] index;
    window = bits;
    for (int level = 5; level >= 0; level--) begin
      index[level] = |(window >> (1 << level));
      if (index[level]) begin
        window = window >> (1 << level);
      end
    end
    return index;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_has  <= 1;
      word_last <= '0;
    end else begin
      for (int u = 0; u < int'(RobWords); u++) begin
        word_has[u]  <= |span_q[PIECE_ROBS*u+:PIECE_ROBS];
        word_last[u] <= highest_bit(span_q[PIECE_ROBS*u+:PIECE_ROBS]);
      end
    end
  end

  localparam int unsigned Levels = (RobWords > 1) ? $clog2(RobWords) : 1;

  logic [RobWords-1:0][5:0] scan_last;

  always_comb begin
    logic [RobWords-1:0]      has;
    logic [RobWords-1:0][5:0] last;
    logic [RobWords-1:0]      has_next;
    logic [RobWords-1:0][5:0] last_next;
    has  = word_has;
    last = word_last;
    for (int level = 0; level < int'(Levels); level++) begin
      for (int u = 0; u < int'(RobWords); u++) begin
        has_next[u]  = has[u];
        last_next[u] = last[u];
        if ((u >= (1 << level)) && !has[u]) begin
          has_next[u]  = has[u-(1<<level)];
          last_next[u] = last[u-(1<<level)];
        end
      end
      has  = has_next;
      last = last_next;
    end
    scan_last = last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_start_q <= '0;
    end else begin
      prev_start_q[0] <= '0;
      for (int u = 1; u < int'(RobWords); u++) begin
        prev_start_q[u] <= scan_last[u-1];
      end
    end
  end

  assign prev_start_o = prev_start_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      win_valid_i |-> ((state_q == T_IDLE) && !rsp_valid_q))
  else $error("lrb_robreq_regs: window access while another is open");

  a_span_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) span_q[0])
  else $error("lrb_robreq_regs: ROB 0 does not start a span");

  a_switch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      switch_now |-> (walk_idle_i && (state_q == T_IDLE)))
  else $error("lrb_robreq_regs: server table version switched during a walk");

  a_pending_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_any_q |-> walk_hold_o)
  else $error("lrb_robreq_regs: walk free to start with server writes pending");

  // Every window access is answered within five cycles once the clear pass
  // is over, whatever the walk does
  a_answer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (win_valid_i && !clear_q) |-> ##[1:5] rsp_valid_q)
  else $error("lrb_robreq_regs: window access not answered within five cycles");

  a_answer_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (win_valid_i && clear_q) |-> ##[1:MapEntries+6] rsp_valid_q)
  else $error("lrb_robreq_regs: window access not answered after the clear pass");

  a_lookup_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) map_rd_i |-> !map_busy_o)
  else $error("lrb_robreq_regs: map lookup while the port is taken");

  a_server_not_dropped :
  assert property (@(posedge clk_i) disable iff (!rst_ni) srv_rd_i |-> !srv_busy_o)
  else $error("lrb_robreq_regs: server lookup while the port is taken");
`endif

endmodule

// ============================================================================
// lrb_csr_tb.sv
// Register map, counters and flush testbench
// ============================================================================

module lrb_csr_tb
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
);

  localparam int LINKS = CFG.links;
  localparam int NODES = CFG.nodes;
  localparam int SLOTS = CFG.slots;
  localparam int PAGES = CFG.pages;
  localparam int HANDLES = CFG.handles;
  localparam int Watchdog = 400_000;
  localparam int LinkCounters = 13;

  // ID of release 1.0
  localparam logic [31:0] IdRelease = 32'h4C52_4210;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "lrb_csr_tb: watchdog expired at cycle %0d", cycle);
    end
  end

  logic                                       psel_i = 1'b0;
  logic                                       penable_i = 1'b0;
  logic                                       pwrite_i = 1'b0;
  logic          [APB_ADDR_W-1:0]             paddr_i = '0;
  logic          [APB_DATA_W-1:0]             pwdata_i = '0;
  logic          [           3:0]             pstrb_i = '0;
  logic          [           2:0]             pprot_i = '0;
  logic          [APB_DATA_W-1:0]             prdata_o;
  logic                                       pready_o;
  logic                                       pslverr_o;
  rx_cfg_t                                    rx_cfg_o;
  logic          [     LINKS-1:0][WORD_W-1:0] src_id_o;
  logic          [     LINKS-1:0]             link_en_o;
  logic          [   STAMP_W-1:0]             timeout_o;
  marks_t                                     marks_o;
  reserve_t                                   reserve_o;
  dec_cfg_t                                   dec_cfg_o;
  node_cfg_t     [     NODES-1:0]             node_cfg_o;
  logic                                       revive_valid_o;
  logic          [    NODE_W-1:0]             revive_node_o;
  mon_sel_t                                   mon_sel_o;
  logic                                       robreq_win_valid_o;
  win_req_t                                   robreq_win_o;
  logic                                       robreq_win_rsp_valid_i = 1'b0;
  win_rsp_t                                   robreq_win_rsp_i = '0;
  logic                                       quiesce_o;
  logic                                       rec_quiet_i;
  logic                                       dec_quiet_i;
  logic                                       dp_rst_req_o;
  logic                                       dp_active;
  logic                                       dp_rst_n;
  chip_t                                      chip_strap = CHIP_SINGLE;
  chip_t                                      chip_eff_o;
  logic                                       held_o;
  logic          [      PAGE_W:0]             free_pages_i;
  logic          [      SLOT_W:0]             slots_used_i;
  logic          [    HANDLE_W:0]             dec_used_i;
  logic                                       busy_i;
  node_stat_t    [     NODES-1:0]             node_stat_i;
  rx_evt_t       [     LINKS-1:0]             rx_evt_i;
  asm_evt_t      [     LINKS-1:0]             asm_evt_i;
  rec_evt_t                                   rec_evt_i;
  rec_link_evt_t [     LINKS-1:0]             rec_link_evt_i;
  dec_evt_t                                   dec_evt_i;
  rx_rpt_t       [     LINKS-1:0]             rx_rpt_i = '0;
  asm_rpt_t                                   asm_rpt_i = '0;
  rec_rpt_t                                   rec_rpt_i = '0;
  dec_rpt_t                                   dec_rpt_i = '0;
  node_dead_t                                 node_dead_i = '0;
  logic                                       credit_ret_valid_i = 1'b0;
  logic          [    NODE_W-1:0]             credit_ret_node_i = '0;
  logic                                       credit_ret_miss_i = 1'b0;

  lrb_csr #(
      .CFG(CFG)
  ) u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .dp_rst_ni             (dp_rst_n),
      .chip_strap_i          (chip_strap),
      .psel_i                (psel_i),
      .penable_i             (penable_i),
      .pwrite_i              (pwrite_i),
      .paddr_i               (paddr_i),
      .pwdata_i              (pwdata_i),
      .pstrb_i               (pstrb_i),
      .pprot_i               (pprot_i),
      .prdata_o              (prdata_o),
      .pready_o              (pready_o),
      .pslverr_o             (pslverr_o),
      .rx_cfg_o              (rx_cfg_o),
      .src_id_o              (src_id_o),
      .link_en_o             (link_en_o),
      .timeout_o             (timeout_o),
      .marks_o               (marks_o),
      .reserve_o             (reserve_o),
      .dec_cfg_o             (dec_cfg_o),
      .node_cfg_o            (node_cfg_o),
      .revive_valid_o        (revive_valid_o),
      .revive_node_o         (revive_node_o),
      .mon_sel_o             (mon_sel_o),
      .chip_eff_o            (chip_eff_o),
      .held_o                (held_o),
      .robreq_win_valid_o    (robreq_win_valid_o),
      .robreq_win_o          (robreq_win_o),
      .robreq_win_rsp_valid_i(robreq_win_rsp_valid_i),
      .robreq_win_rsp_i      (robreq_win_rsp_i),
      .quiesce_o             (quiesce_o),
      .rec_quiet_i           (rec_quiet_i),
      .dec_quiet_i           (dec_quiet_i),
      .dp_rst_req_o          (dp_rst_req_o),
      .dp_active_i           (dp_active),
      .free_pages_i          (free_pages_i),
      .slots_used_i          (slots_used_i),
      .dec_used_i            (dec_used_i),
      .busy_i                (busy_i),
      .node_stat_i           (node_stat_i),
      .rx_evt_i              (rx_evt_i),
      .asm_evt_i             (asm_evt_i),
      .rec_evt_i             (rec_evt_i),
      .rec_link_evt_i        (rec_link_evt_i),
      .dec_evt_i             (dec_evt_i),
      .rx_rpt_i              (rx_rpt_i),
      .asm_rpt_i             (asm_rpt_i),
      .rec_rpt_i             (rec_rpt_i),
      .dec_rpt_i             (dec_rpt_i),
      .node_dead_i           (node_dead_i),
      .credit_ret_valid_i    (credit_ret_valid_i),
      .credit_ret_node_i     (credit_ret_node_i),
      .credit_ret_miss_i     (credit_ret_miss_i)
  );

  // ==========================================================================
  // Stub datapath
  // ==========================================================================

  // The datapath reset is built as at the top: a synchronizer driven by the
  // flush request and an active flag one cycle behind it.
  logic dp_hold = 1'b0;

  lrb_rst_sync u_dp_rst (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .soft_rst_i(dp_rst_req_o || dp_hold),
      .rst_no    (dp_rst_n)
  );

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      dp_active <= 1'b0;
    end else begin
      dp_active <= 1'b1;
    end
  end

  // ==========================================================================
  // Request builder window stub
  // ==========================================================================

  // Each request is answered once after a random delay. The answer is drawn
  // here and kept, so the APB side can be checked against it.
  win_req_t win_seen          [$];
  win_rsp_t win_answers       [$];
  int       win_delay_max = 6;
  int       win_pending = 0;

  initial begin
    forever begin
      win_req_t request;
      win_rsp_t answer;
      @(posedge clk);
      if (rst_n && robreq_win_valid_o) begin
        request = robreq_win_o;
        win_seen.push_back(request);
        answer.rdata = rnd();
        answer.err   = chance(25);
        win_answers.push_back(answer);
        win_pending++;
        repeat (pick(0, win_delay_max)) @(posedge clk);
        #1;
        robreq_win_rsp_valid_i = 1'b1;
        robreq_win_rsp_i       = answer;
        @(posedge clk);
        #1;
        robreq_win_rsp_valid_i = 1'b0;
        robreq_win_rsp_i       = win_rsp_t'(rnd());
        win_pending--;
      end
    end
  end

  // ==========================================================================
  // Random numbers and checks
  // ==========================================================================

  int unsigned rng_state = 32'h2545_F491;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'(rnd() % (high - low + 1));
  endfunction

  int checks = 0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("lrb_csr_tb: cycle %0d: %s", cycle, what);
      if (errors > 20) begin
        $fatal(1, "lrb_csr_tb: too many errors");
      end
    end
  endfunction

  // ==========================================================================
  // Register table
  // ==========================================================================

  typedef enum int {
    REG_RO,
    REG_RW,
    REG_WO,
    REG_DATAPATH,
    REG_CHIP
  } access_e;

  typedef struct {
    int              addr;
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  reg_t regs[$];

  function automatic int log2(int value);
    int result = 0;
    while ((1 << result) < value) result++;
    return result;
  endfunction

  function automatic void add(int addr, string name, access_e access, logic [31:0] reset,
                              logic [31:0] mask);
    reg_t r;
    r.addr   = addr;
    r.name   = name;
    r.access = access;
    r.reset  = reset;
    r.mask   = mask;
    regs.push_back(r);
  endfunction

  // Reset values and writable bits of the register map
  function automatic void build_table();
    int dec_hi = (HANDLES > 64) ? HANDLES - 64 : HANDLES - 1;
    int dec_lo = (HANDLES > 256) ? HANDLES - 256 : dec_hi - 1;
    regs.delete();
    add('h0000, "ID", REG_RO, IdRelease, 32'h0);
    add('h0004, "BUILD", REG_RO, (32'(CFG.robreq) << 24) | (32'(log2(PAGES)) << 16) | (32'(log2(
        SLOTS)) << 8) | 32'(LINKS), 32'h0);
    add('h0008, "CTRL", REG_RW, 32'h0, 32'h2);
    add('h000C, "STATUS", REG_RO, 32'h0, 32'h0);
    add('h0010, "LINK_EN", REG_RW, 32'((64'd1 << LINKS) - 1), 32'((64'd1 << LINKS) - 1));
    add('h0014, "EPOCH", REG_RW, 32'h0, 32'h3);
    add('h0018, "START_WORD", REG_RW, 32'hB0F0_0000, 32'hFFFF_FFFF);
    add('h001C, "END_WORD", REG_RW, 32'hE0F0_0000, 32'hFFFF_FFFF);
    add('h0020, "HDR_MARKER", REG_RW, 32'hEE12_34EE, 32'hFFFF_FFFF);
    add('h0024, "HDR_SIZE", REG_RW, 32'h0000_0020, 32'hFFFF_FFFF);
    add('h0028, "FMT_VERSION", REG_RW, 32'h0000_0001, 32'hFFFF_FFFF);
    add('h002C, "SKID_MARGIN", REG_RW, 32'd64, 32'h0000_03FF);
    add('h0030, "TIMEOUT", REG_RW, 32'd72000, 32'h0001_FFFF);
    add('h0034, "SLOT_MARKS", REG_RW, (32'(SLOTS * 3 / 4) << 16) | 32'(SLOTS * 7 / 8),
        32'h01FF_01FF);
    add('h0038, "PAGE_MARKS", REG_RW, (32'(PAGES / 4) << 16) | 32'(PAGES / 8), 32'h3FFF_3FFF);
    add('h003C, "DEC_MARKS", REG_RW, (32'(dec_lo) << 16) | 32'(dec_hi), 32'h7FFF_7FFF);
    add('h0040, "RESERVE", REG_RW, (32'd8 << 16) | 32'(4 * LINKS), 32'h01FF_3FFF);
    add('h0044, "DEC_CTRL", REG_RW, (32'd4 << 16) | (32'd2 << 12) | 32'd1464, 32'h00FF_FFFF);
    add('h0048, "NODE_REVIVE", REG_WO, 32'h0, 32'h0);
    add('h004C, "CHIP", REG_CHIP, 32'h0, 32'h0);
    add('h0050, "SLOTS_USED", REG_DATAPATH, 32'h0, 32'h0);
    add('h0054, "FREE_PAGES", REG_DATAPATH, 32'h0, 32'h0);
    add('h0058, "DEC_USED", REG_DATAPATH, 32'h0, 32'h0);
    add('h0060, "MON_SEL", REG_RW, 32'h0, 32'h0003_FFFF);
    add('h0064, "MON_PRESCALE", REG_RW, 32'h0, 32'h0000_FFFF);
    for (int k = 0; k < LINKS; k++) begin
      add('h0100 + 4 * k, $sformatf("SRC_ID[%0d]", k), REG_RW, 32'(k), 32'hFFFF_FFFF);
    end
    for (int n = 0; n < NODES; n++) begin
      add('h0400 + 4 * n, $sformatf("NODE_CFG[%0d]", n), REG_RW, 32'h0000_0103, 32'h0001_0FFF);
    end
    for (int n = 0; n < NODES; n++) begin
      add('h0800 + 4 * n, $sformatf("NODE_STAT[%0d]", n), REG_DATAPATH, 32'h0, 32'h0);
    end
    for (int k = 0; k < LINKS; k++) begin
      for (int c = 0; c < LinkCounters; c++) begin
        add('h1000 + 64 * k + 4 * c, $sformatf("LINK%0d_COUNT%0d", k, c), REG_RO, 32'h0, 32'h0);
      end
    end
    for (int c = 0; c < 13; c++) begin
      add('h2000 + 4 * c, $sformatf("BLOCK_COUNT%0d", c), REG_RO, 32'h0, 32'h0);
    end
    // Error log, empty as no unit reports here
    add('h2800, "LOG_STATUS", REG_RO, 32'h0, 32'h0);
    add('h2804, "LOG_LOST", REG_RO, 32'h0, 32'h0);
    add('h2810, "LOG_L1ID", REG_RO, 32'h0, 32'h0);
    add('h2814, "LOG_TIME", REG_RO, 32'h0, 32'h0);
    add('h2818, "LOG_INFO", REG_RO, 32'h0, 32'h0);
    add('h281C, "LOG_POP", REG_WO, 32'h0, 32'h0);
    // First and last node, no events
    for (int c = 0; c < 9; c++) begin
      add('h4000 + 4 * c, $sformatf("NODE0_COUNT%0d", c), REG_RO, 32'h0, 32'h0);
      add('h4000 + 64 * (NODES - 1) + 4 * c, $sformatf("NODE%0d_COUNT%0d", NODES - 1, c), REG_RO,
          32'h0, 32'h0);
    end
  endfunction

  // ==========================================================================
  // Register model
  // ==========================================================================

  logic [31:0] model                   [int];
  int          epoch_model;
  bit          flush_done_model = 1'b0;
  bit          flush_running = 1'b0;
  logic [31:0] link_count              [int];
  logic [31:0] block_count             [13];

  function automatic void reset_model();
    foreach (regs[i]) begin
      model[regs[i].addr] = regs[i].reset;
    end
    epoch_model = 0;
    link_count.delete();
    for (int k = 0; k < LINKS; k++) begin
      for (int c = 0; c < LinkCounters; c++) begin
        link_count[k*LinkCounters+c] = '0;
      end
    end
    chip_pin_reset();
    for (int c = 0; c < 13; c++) begin
      block_count[c] = '0;
    end
  endfunction

  // Value a read should return from the model and the stub inputs
  function automatic logic [31:0] expected(int addr);
    if (addr == 'h000C) begin
      return {28'b0, held_model, busy_i || !dp_active || held_model, !dp_active, flush_done_model};
    end
    if (addr == 'h004C) return chip_word();
    if (addr == 'h0008) begin
      return {30'b0, model['h0008][1], flush_running};
    end
    if (addr == 'h0050) return 32'(slots_used_i);
    if (addr == 'h0054) return 32'(free_pages_i);
    if (addr == 'h0058) return 32'(dec_used_i);
    if (addr >= 'h0800 && addr < 'h0800 + 4 * NODES) begin
      node_stat_t s;
      s = node_stat_i[(addr-'h0800)/4];
      return {15'b0, s.alive, s.misses, s.outstanding};
    end
    if (addr >= 'h1000 && addr < 'h2000) begin
      return link_count[((addr-'h1000)/64)*LinkCounters+((addr%64)/4)];
    end
    if (addr >= 'h2800) return '0;
    if (addr >= 'h2000) return block_count[(addr-'h2000)/4];
    if (addr == 'h0048) return '0;
    return model[addr];
  endfunction

  // ==========================================================================
  // Chip register model
  // ==========================================================================

  bit    chip_written_valid = 1'b0;
  chip_t chip_written_model = CHIP_SINGLE;
  chip_t chip_eff_model = CHIP_SINGLE;
  bit    held_model = 1'b0;

  function automatic bit chip_legal(int count, int index);
    return count >= 1 && count <= 16 && index < count;
  endfunction

  function automatic chip_t chip_written_now();
    return chip_written_valid ? chip_written_model : chip_strap;
  endfunction

  function automatic bit chip_strap_bad();
    return !chip_written_valid && !chip_legal(int'(chip_strap.count), int'(chip_strap.index));
  endfunction

  function automatic logic [31:0] chip_word();
    chip_t written = chip_written_now();
    return {
      4'b0,
      chip_eff_model.index,
      3'b0,
      chip_eff_model.count,
      4'b0,
      written.index,
      3'b0,
      written.count
    };
  endfunction

  // Value in effect and HELD as the datapath leaves a reset. A pin reset
  // forgets the split that ran before it.
  function automatic void chip_leave_reset(bit pin);
    chip_t old_eff = chip_eff_model;
    chip_t written = chip_written_now();
    chip_eff_model = chip_strap_bad() ? CHIP_SINGLE : written;
    held_model = chip_strap_bad() || written.count != 1 || chip_eff_model.count != 1 ||
        (!pin && old_eff.count != 1);
  endfunction

  function automatic void chip_pin_reset();
    chip_written_valid = 1'b0;
    chip_written_model = CHIP_SINGLE;
    chip_leave_reset(1'b1);
  endfunction

  function automatic void chip_datapath_reset();
    chip_leave_reset(1'b0);
  endfunction

  // ==========================================================================
  // APB
  // ==========================================================================

  int read_waits = -1;
  int write_waits = -1;

  task automatic apb(input bit write, input int addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    bit window = (addr >= 'h3000 && addr < 'h4000);
    bit node_count = (addr >= 'h4000 && addr < 'h8000);
    #1;
    psel_i    = 1'b1;
    penable_i = 1'b0;
    pwrite_i  = write;
    paddr_i   = APB_ADDR_W'(addr);
    pwdata_i  = wdata;
    pstrb_i   = strb;
    pprot_i   = 3'(rnd());
    @(posedge clk);
    check(!pready_o, "PREADY in the setup phase");
    #1 penable_i = 1'b1;
    @(posedge clk);
    while (!pready_o) begin
      waits++;
      check(waits <= 2 || (window && waits <= win_delay_max + 3) || (node_count && !write),
            "APB access longer than two wait states");
      @(posedge clk);
    end
    rdata = prdata_o;
    err   = pslverr_o;
    if (window || (node_count && !write)) begin
      // Wait states depend on the stub or the counter RAM
    end else if (write) begin
      check(write_waits < 0 || write_waits == waits, "write wait states vary");
      write_waits = waits;
    end else begin
      check(read_waits < 0 || read_waits == waits, "read wait states vary");
      read_waits = waits;
    end
    #1;
    psel_i    = 1'b0;
    penable_i = 1'b0;
    pwrite_i  = 1'b0;
    paddr_i   = APB_ADDR_W'(rnd());
    pwdata_i  = rnd();
    pstrb_i   = 4'(rnd());
  endtask

  task automatic apb_read(input int addr, output logic [31:0] rdata, output bit err);
    apb(1'b0, addr, rnd(), 4'(rnd()), rdata, err);
  endtask

  task automatic apb_write(input int addr, input logic [31:0] wdata, input logic [3:0] strb,
                           output bit err);
    logic [31:0] ignored;
    apb(1'b1, addr, wdata, strb, ignored, err);
  endtask

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] new_value,
                                        logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strb[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // Check one read against the model
  task automatic check_read(int addr, string name);
    logic [31:0] data;
    bit          err;
    logic [31:0] want;
    apb_read(addr, data, err);
    want = expected(addr);
    check(!err, $sformatf("%s read error", name));
    check(data == want, $sformatf("%s read %h, expected %h", name, data, want));
  endtask

  // Write through the model, honouring the strobes and the writable bits
  task automatic model_write(int addr, logic [31:0] data, logic [3:0] strb);
    bit err;
    logic [31:0] merged;
    apb_write(addr, data, strb, err);
    check(!err, $sformatf("write to %h failed", addr));
    if (addr == 'h0064) begin
      restarts_expected++;
    end
    merged = merge(model[addr], data, strb);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) begin
        merged &= regs[i].mask;
        if (addr == 'h0030) begin
          merged = (merged > 32'd130048) ? 32'd130048 : merged;
        end
        model[addr] = merged;
      end
    end
    if (addr == 'h0014) begin
      epoch_model = int'(model['h0014]);
    end
  endtask

  // ==========================================================================
  // Outputs against the model
  // ==========================================================================

  function automatic void check_outputs();
    check(rx_cfg_o.start_word == model['h0018], "start word output");
    check(rx_cfg_o.end_word == model['h001C], "end word output");
    check(rx_cfg_o.hdr_marker == model['h0020], "header marker output");
    check(rx_cfg_o.hdr_size == model['h0024], "header size output");
    check(rx_cfg_o.fmt_version == model['h0028], "format version output");
    check(32'(rx_cfg_o.skid_margin) == model['h002C], "skid margin output");
    check(32'(link_en_o) == model['h0010], "link enable output");
    check(32'(timeout_o) == model['h0030], "timeout output");
    check(32'(marks_o.slot_hi) == (model['h0034] & 32'h1FF), "slot high mark output");
    check(32'(marks_o.slot_lo) == (model['h0034] >> 16), "slot low mark output");
    check(32'(marks_o.page_on) == (model['h0038] & 32'h3FFF), "page on mark output");
    check(32'(marks_o.page_off) == (model['h0038] >> 16), "page off mark output");
    check(32'(marks_o.dec_hi) == (model['h003C] & 32'h7FFF), "decision high mark output");
    check(32'(marks_o.dec_lo) == (model['h003C] >> 16), "decision low mark output");
    check(32'(reserve_o.pages) == (model['h0040] & 32'h3FFF), "reserve pages output");
    check(32'(reserve_o.events) == (model['h0040] >> 16), "reserve events output");
    check(32'(dec_cfg_o.overdue) == (model['h0044] & 32'hFFF), "overdue output");
    check(
        32'(dec_cfg_o.max_reassign) == ((((model['h0044] >> 12) & 32'hF) > 7) ? 32'd7 :
                                          ((model['h0044] >> 12) & 32'hF)),
        "reassign output");
    check(32'(dec_cfg_o.dead_misses) == ((model['h0044] >> 16) & 32'hFF), "dead misses output");
    check(dec_cfg_o.mode == dec_mode_e'(model['h0008][1]), "mode output");
    check(32'(dec_cfg_o.epoch) == model['h0014], "epoch output");
    check(chip_eff_o == chip_eff_model, $sformatf(
          "value in effect N %0d k %0d, expected N %0d k %0d",
          chip_eff_o.count,
          chip_eff_o.index,
          chip_eff_model.count,
          chip_eff_model.index
          ));
    check(held_o == held_model, $sformatf("HELD output %0b", held_o));
    check(mon_sel_o.ttype_mask == model['h0060][7:0], "trigger type mask output");
    check(mon_sel_o.ttype_value == model['h0060][15:8], "trigger type value output");
    check(mon_sel_o.errors == model['h0060][16], "monitor errors output");
    check(mon_sel_o.enable == model['h0060][17], "monitor enable output");
    check(32'(mon_sel_o.prescale) == model['h0064], "prescale output");
    for (int k = 0; k < LINKS; k++) begin
      check(src_id_o[k] == model['h0100+4*k], $sformatf("source identifier output %0d", k));
    end
    for (int n = 0; n < NODES; n++) begin
      logic [31:0] v;
      v = model['h0400+4*n];
      check(
          node_cfg_o[n].credit == v[7:0] && node_cfg_o[n].weight == v[11:8] &&
            node_cfg_o[n].enable == v[16],
          $sformatf("node configuration output %0d", n));
    end
  endfunction

  // ==========================================================================
  // Revive and restart pulses
  // ==========================================================================

  int revives[$];
  int restarts = 0;
  int restarts_expected = 0;

  always @(posedge clk) begin
    if (rst_n && revive_valid_o) begin
      revives.push_back(int'(revive_node_o));
    end
    // One prescale restart per write, with the new value
    if (rst_n && mon_sel_o.restart) begin
      restarts++;
      check(32'(mon_sel_o.prescale) == model['h0064], "prescale with its restart pulse");
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  bit drive_events = 1'b0;
  int wrap_pulses = 0;
  int p_event = 10;

  always @(posedge clk) begin
    // Count the events presented in the cycle that ends now
    if (rst_n) begin
      for (int k = 0; k < LINKS; k++) begin
        logic [LinkCounters-1:0] e;
        e = {
          asm_evt_i[k].foreign,
          rx_evt_i[k].fifo_ovf,
          asm_evt_i[k].window_drop,
          rec_link_evt_i[k].missing,
          rec_link_evt_i[k].bcmm,
          asm_evt_i[k].evmm,
          asm_evt_i[k].late,
          asm_evt_i[k].dup,
          asm_evt_i[k].dofl,
          asm_evt_i[k].idte,
          rx_evt_i[k].short_drop,
          rx_evt_i[k].garbage,
          asm_evt_i[k].frag
        };
        for (int c = 0; c < LinkCounters; c++) begin
          if (e[c]) link_count[k*LinkCounters+c] = link_count[k*LinkCounters+c] + 1;
        end
      end
      begin
        logic [12:0] b;
        b = {
          rec_evt_i.mon_skip,
          rec_evt_i.mon_copy,
          dec_evt_i.wrong_node,
          dec_evt_i.duplicate,
          dec_evt_i.stale,
          dec_evt_i.unknown,
          dec_evt_i.reassigned,
          dec_evt_i.forced,
          dec_evt_i.forwarded,
          dec_evt_i.dec_in,
          rec_evt_i.notice,
          rec_evt_i.tout,
          rec_evt_i.record
        };
        for (int c = 0; c < 13; c++) begin
          if (b[c]) block_count[c] = block_count[c] + 1;
        end
      end
    end

    #1;
    if (drive_events) begin
      for (int k = 0; k < LINKS; k++) begin
        rx_evt_i[k]       = rx_evt_t'(chance(p_event) ? rnd() : 0);
        asm_evt_i[k]      = asm_evt_t'(chance(p_event) ? rnd() : 0);
        rec_link_evt_i[k] = rec_link_evt_t'(chance(p_event) ? rnd() : 0);
      end
      rec_evt_i = rec_evt_t'(chance(p_event) ? rnd() : 0);
      rec_evt_i.tout &= rec_evt_i.record;
      dec_evt_i = dec_evt_t'(chance(p_event) ? rnd() : 0);
    end else begin
      rx_evt_i       = '0;
      asm_evt_i      = '0;
      rec_link_evt_i = '0;
      rec_evt_i      = '0;
      dec_evt_i      = '0;
      if (wrap_pulses > 0) begin
        asm_evt_i[LINKS-1].dofl = 1'b1;
        rec_evt_i.mon_skip = 1'b1;
        wrap_pulses--;
      end
    end
  end

  // ==========================================================================
  // Flush sequence checks
  // ==========================================================================

  int   quiet_delay_rec = 5;
  int   quiet_delay_dec = 9;
  int   quiesce_cycles = 0;
  int   reset_req_cycles = 0;
  int   flushes_done = 0;
  bit   reset_seen = 1'b0;
  bit   active_seen = 1'b0;
  bit   both_quiet_seen = 1'b0;
  logic dp_rst_req_q = 1'b0;
  logic quiesce_q = 1'b0;

  // Quiet follows quiesce after a delay per unit. Outside a flush it is
  // random, as the units are then free to start work.
  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_cycles <= 0;
    end else if (quiesce_o) begin
      quiesce_cycles <= quiesce_cycles + 1;
    end else begin
      quiesce_cycles <= 0;
    end
    #1;
    rec_quiet_i = (quiesce_cycles > quiet_delay_rec) || (!quiesce_o && chance(50));
    dec_quiet_i = (quiesce_cycles > quiet_delay_dec) || (!quiesce_o && chance(50));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_req_cycles = 0;
      dp_rst_req_q <= 1'b0;
      quiesce_q    <= 1'b0;
    end else begin
      dp_rst_req_q <= dp_rst_req_o;
      quiesce_q    <= quiesce_o;
      if (dp_rst_req_o) begin
        if (!dp_rst_req_q) begin
          // Reset requested only after both units were quiet under quiesce
          check(quiesce_cycles > quiet_delay_rec && quiesce_cycles > quiet_delay_dec,
                "datapath reset before the units were quiet");
          // Quiet is not sampled in the first cycles of quiesce, so a unit
          // may register its quiet flag
          check(quiesce_cycles >= 3, $sformatf(
                "datapath reset %0d cycles after quiesce", quiesce_cycles));
          check(flush_running, "datapath reset without a flush");
        end
        reset_req_cycles++;
        check(quiesce_o, "quiesce dropped during the reset request");
      end else if (dp_rst_req_q) begin
        check(reset_req_cycles == 4, $sformatf("reset request of %0d cycles", reset_req_cycles));
        reset_req_cycles = 0;
      end
      if (quiesce_o && !quiesce_q) begin
        check(flush_running, "quiesce without a flush");
      end
      if (!quiesce_o && quiesce_q) begin
        check(dp_rst_req_q && !dp_rst_req_o, "quiesce ended before the reset request ended");
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic randomize_status();
    free_pages_i = (PAGE_W + 1)'(rnd());
    slots_used_i = (SLOT_W + 1)'(rnd());
    dec_used_i   = (HANDLE_W + 1)'(rnd());
    busy_i       = 1'b0;
    for (int n = 0; n < NODES; n++) begin
      node_stat_i[n] = node_stat_t'(rnd());
    end
  endtask

  task automatic read_all();
    foreach (regs[i]) begin
      check_read(regs[i].addr, regs[i].name);
    end
  endtask

  task automatic test_reset();
    randomize_status();
    read_all();
    check_outputs();
    busy_i = 1'b1;
    check_read('h000C, "STATUS with BUSY");
    busy_i = 1'b0;
    check(read_waits == 1, $sformatf("reads take %0d wait states", read_waits));
    check(write_waits <= 0, "writes take no wait state");
    check(!quiesce_o && !dp_rst_req_o && !revive_valid_o, "idle outputs");
  endtask

  task automatic test_rw();
    bit err;
    // Every writable bit, with all strobes, then with random strobes
    for (int pass = 0; pass < 3; pass++) begin
      foreach (regs[i]) begin
        logic [31:0] value;
        if (regs[i].access != REG_RW) continue;
        value = rnd();
        if (regs[i].addr == 'h0008) value[0] = 1'b0;
        model_write(regs[i].addr, value, (pass == 0) ? 4'hF : 4'(rnd()));
        if (pass == 0 || chance(20)) begin
          check_read(regs[i].addr, regs[i].name);
        end
      end
      check_outputs();
    end
    read_all();

    // Ones and zeros through every writable bit
    foreach (regs[i]) begin
      if (regs[i].access != REG_RW || regs[i].addr == 'h0008) continue;
      if (regs[i].addr >= 'h0400 && regs[i].addr < 'h0800 && !chance(10)) continue;
      model_write(regs[i].addr, 32'hFFFF_FFFF, 4'hF);
      check_read(regs[i].addr, regs[i].name);
      model_write(regs[i].addr, 32'h0, 4'hF);
      check_read(regs[i].addr, regs[i].name);
    end
    model_write('h0008, 32'h2, 4'hF);
    check_read('h0008, "CTRL");
    check_outputs();

    // Read-only registers ignore writes
    foreach (regs[i]) begin
      if (regs[i].access inside {REG_RW, REG_WO, REG_CHIP}) continue;
      if (regs[i].addr >= 'h0800 && regs[i].addr < 'h2000 && !chance(5)) continue;
      apb_write(regs[i].addr, rnd(), 4'hF, err);
      check(!err, $sformatf("%s write error", regs[i].name));
      check_read(regs[i].addr, regs[i].name);
    end

    // Timeout saturates
    model_write('h0030, 32'd130048, 4'hF);
    check_read('h0030, "TIMEOUT");
    model_write('h0030, 32'd130049, 4'hF);
    check_read('h0030, "TIMEOUT");
    model_write('h0030, 32'h0002_0000, 4'hF);
    check_read('h0030, "TIMEOUT");
    model_write('h0030, 32'hFFFF_FFFF, 4'hF);
    check_read('h0030, "TIMEOUT");
    model_write('h0030, 32'h0000_0005, 4'b0001);
    check_read('h0030, "TIMEOUT");
    model_write('h0030, 32'h1234_5678, 4'b0100);
    check_read('h0030, "TIMEOUT");
    model_write('h0030, 32'hFFFE_4438, 4'hF);
    check_read('h0030, "TIMEOUT with reserved bits set");
    model_write('h0030, 32'hFFFF_FC01, 4'hF);
    check_read('h0030, "TIMEOUT with reserved bits set");
    check_outputs();

    // Node writes reach the node outputs, revives pulse with their node
    revives.delete();
    for (int i = 0; i < 20; i++) begin
      int n = pick(0, NODES - 1);
      logic [3:0] strb = (i % 4 == 0) ? 4'h0 : 4'(rnd());
      model_write('h0400 + 4 * n, rnd(), strb);
      repeat (2) @(posedge clk);
      check_outputs();
    end
    for (int i = 0; i < 20; i++) begin
      int n = pick(0, 255);
      logic [3:0] strb = 4'(rnd());
      apb_write('h0048, 32'(n) | (rnd() & 32'hFFFF_FF00), strb, err);
      check(!err, "revive write error");
      repeat (2) @(posedge clk);
      if (strb[0] && n < NODES) begin
        check(revives.size() == 1 && revives[0] == n, "revive pulse");
      end else begin
        check(revives.size() == 0, "revive without its byte or past the nodes");
      end
      revives.delete();
      check_read('h0048, "NODE_REVIVE");
    end
  endtask

  task automatic test_errors();
    int bad[$];
    logic [31:0] data;
    bit err;
    bad = '{
        'h005C,
        'h0068,
        'h007C,
        'h00FC,
        'h0001,
        'h0002,
        'h0013,
        'h01FC,
        'h0200,
        'h03FC,
        'h0C00,
        'h0FFC,
        'h2000 + 4 * 13,
        'h203C,
        'h2100,
        'h280C,
        'h2820,
        'h2900,
        'h2802,
        'h4000 + 4 * 9,
        'h403C,
        'h4001,
        'h8000,
        'hFFFC,
        'h0403,
        'h0802,
        'h1001
    };
    if (LINKS < 64) bad.push_back('h0100 + 4 * LINKS);
    if (LINKS < 64) bad.push_back('h1000 + 64 * LINKS);
    if (NODES < 256) bad.push_back('h0400 + 4 * NODES);
    if (NODES < 256) bad.push_back('h0800 + 4 * NODES);
    if (NODES < 256) bad.push_back('h4000 + 64 * NODES);
    for (int c = LinkCounters; c < 16; c++) bad.push_back('h1000 + 4 * c);
    foreach (bad[i]) begin
      apb_read(bad[i], data, err);
      check(err, $sformatf("no error on read of unmapped %h", bad[i]));
      check(data == '0, $sformatf("data on read of unmapped %h", bad[i]));
      apb_write(bad[i], rnd(), 4'hF, err);
      check(err, $sformatf("no error on write of unmapped %h", bad[i]));
    end
    // A misaligned write changes nothing
    read_all();
    check_outputs();

    // Datapath registers fail while the datapath is in reset
    #1 dp_hold = 1'b1;
    repeat (4) @(posedge clk);
    check(!dp_active, "stub datapath in reset");
    foreach (regs[i]) begin
      if (regs[i].access == REG_DATAPATH && (regs[i].addr < 'h0800 || chance(10))) begin
        apb_read(regs[i].addr, data, err);
        check(err, $sformatf("%s read while the datapath is in reset", regs[i].name));
        check(data == '0, $sformatf("%s data while the datapath is in reset", regs[i].name));
        apb_write(regs[i].addr, rnd(), 4'hF, err);
        check(err, $sformatf("%s write while the datapath is in reset", regs[i].name));
      end
    end
    // Other registers still work
    check_read('h000C, "STATUS");
    model_write('h0024, rnd(), 4'hF);
    check_read('h0024, "HDR_SIZE");
    check_read('h0400 + 4 * (NODES - 1), "NODE_CFG");
    #1 dp_hold = 1'b0;
    while (!dp_active) @(posedge clk);
    chip_datapath_reset();
    // First cycle with the datapath active
    check_read('h0050, "SLOTS_USED");
    check_read('h0800 + 4 * (NODES - 1), "NODE_STAT");
    check_outputs();
  endtask

  task automatic test_counters();
    // Events presented one cycle earlier are counted one cycle later, so the
    // model is compared once the events have stopped.
    drive_events = 1'b1;
    for (int round = 0; round < 4; round++) begin
      p_event = (round == 0) ? 100 : pick(5, 60);
      repeat (pick(50, 400)) @(posedge clk);
    end
    drive_events = 1'b0;
    repeat (4) @(posedge clk);
    read_all();

    // Counters move while being read
    drive_events = 1'b1;
    p_event = 30;
    for (int i = 0; i < 40; i++) begin
      logic [31:0] data;
      bit err;
      int c = pick(0, 12);
      apb_read('h2000 + 4 * c, data, err);
      check(!err, "counter read error");
    end
    drive_events = 1'b0;
    repeat (4) @(posedge clk);
    read_all();

    // Wrap at 32 bits. The counters are set close to the top by reference,
    // from a low half that is not all ones.
    begin
      int k = LINKS - 1;
      u_dut.u_counters.link_count_q[k][4] = 32'hFFFF_FFFE;
      u_dut.u_counters.block_count_q[12] = 32'hFFFF_FFFE;
      link_count[k*LinkCounters+4] = 32'hFFFF_FFFE;
      block_count[12] = 32'hFFFF_FFFE;
      wrap_pulses = 3;
      repeat (8) @(posedge clk);
      check_read('h1000 + 64 * k + 16, "wrapped link counter");
      check_read('h2000 + 48, "wrapped block counter");
      check(link_count[k*LinkCounters+4] == 32'h1 && block_count[12] == 32'h1, "wrap model");
    end
  endtask

  // Flush with the stub datapath, then an access in the first cycle after
  // it ends
  task automatic flush_once(bit first_write, int epoch_before);
    bit err;
    logic [31:0] data;
    int waited = 0;
    // Quiet comes late enough for the reads below to see the flush running
    quiet_delay_rec = pick(16, 40);
    quiet_delay_dec = pick(16, 40);
    flush_running   = 1'b1;
    model_write('h0008, 32'h1 | (model['h0008] & 32'h2), 4'b0001);
    flush_done_model = 1'b0;
    check_read('h0008, "CTRL during flush");
    check_read('h000C, "STATUS during flush");

    // A second request during the flush is ignored
    model_write('h0008, 32'h1 | (model['h0008] & 32'h2), 4'hF);
    while (dp_active) begin
      @(posedge clk);
      waited++;
      check(waited < 200, "datapath never reset");
    end
    check(reset_req_cycles > 0, "reset request seen");
    check(epoch_model == epoch_before, "epoch changed before the flush ended");

    // Accesses while the datapath is in reset
    apb_read('h0054, data, err);
    if (!dp_active) begin
      check(err, "FREE_PAGES during the flush");
    end

    while (!dp_active) @(posedge clk);
    flush_running = 1'b0;
    flush_done_model = 1'b1;
    chip_datapath_reset();
    epoch_model   = (epoch_before + 1) % 4;
    model['h0014] = epoch_model;
    flushes_done++;
    if (first_write) begin
      model_write('h0010, rnd(), 4'hF);
      check_read('h000C, "STATUS after the flush");
    end else begin
      check_read('h0050, "SLOTS_USED in the first cycle after the flush");
    end
    check_read('h0008, "CTRL after the flush");
    check_read('h0014, "EPOCH after the flush");
    check_read('h000C, "STATUS after the flush");
    check(!quiesce_o && !dp_rst_req_o, "flush outputs idle");
  endtask

  // Both units quiet from the start: the reset follows the settle time
  task automatic flush_fast();
    bit err;
    int epoch_before = epoch_model;
    quiet_delay_rec = -1;
    quiet_delay_dec = -1;
    flush_running   = 1'b1;
    apb_write('h0008, 32'h1 | (model['h0008] & 32'h2), 4'hF, err);
    check(!err, "flush request");
    flush_done_model = 1'b0;
    while (dp_active) @(posedge clk);
    while (!dp_active) @(posedge clk);
    flush_running = 1'b0;
    flush_done_model = 1'b1;
    chip_datapath_reset();
    epoch_model   = (epoch_before + 1) % 4;
    model['h0014] = epoch_model;
    flushes_done++;
    check_read('h0008, "CTRL after a fast flush");
    check_read('h000C, "STATUS after a fast flush");
    check_read('h0014, "EPOCH after a fast flush");
  endtask

  task automatic test_flush();
    bit err;
    // Configuration written before the flushes must survive them
    for (int i = 0; i < 12; i++) begin
      int r = pick(0, regs.size() - 1);
      if (regs[r].access == REG_RW && regs[r].addr != 'h0008) begin
        model_write(regs[r].addr, rnd(), 4'hF);
      end
    end
    drive_events = 1'b1;
    p_event = 20;
    for (int i = 0; i < 6; i++) begin
      flush_once(i % 2 == 1, epoch_model);
    end
    flush_fast();
    flush_fast();
    drive_events = 1'b0;
    repeat (4) @(posedge clk);

    // FLUSH_DONE clears only by a write of one with its strobe
    apb_write('h000C, 32'h1, 4'b1110, err);
    check_read('h000C, "STATUS after a strobed-out clear");
    apb_write('h000C, 32'h0, 4'hF, err);
    check_read('h000C, "STATUS after writing zero");
    apb_write('h000C, 32'h1, 4'h1, err);
    flush_done_model = 1'b0;
    check_read('h000C, "STATUS after clearing");

    // Epoch written by software, then stepped by a flush through its wrap
    model_write('h0014, 32'h3, 4'hF);
    epoch_model = 3;
    flush_once(1'b0, 3);
    check(epoch_model == 0, "epoch wrap");
    read_all();
    check_outputs();
  endtask

  // The reset pin in the middle of a flush restores every register
  task automatic test_pin_reset();
    bit err;
    for (int i = 0; i < 20; i++) begin
      model_write('h0400 + 4 * pick(0, NODES - 1), rnd(), 4'hF);
      model_write('h0010 + 4 * pick(0, 13), rnd(), 4'hF);
    end
    model_write('h0060, rnd() | 32'h0002_0000, 4'hF);
    model_write('h0064, rnd() | 32'h0000_0100, 4'hF);
    drive_events = 1'b1;
    p_event = 30;
    quiet_delay_rec = 40;
    quiet_delay_dec = 40;
    flush_running = 1'b1;
    apb_write('h0008, 32'h1, 4'hF, err);
    repeat (pick(2, 20)) @(posedge clk);
    check(quiesce_o, "flush running before the pin reset");
    #1 rst_n = 1'b0;
    drive_events = 1'b0;
    reset_model();
    flush_running = 1'b0;
    flush_done_model = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    // First cycle after reset, before the datapath synchronizer releases
    check_read('h0000, "ID after the pin reset");
    while (!dp_active) @(posedge clk);
    read_all();
    check_outputs();
    check(!quiesce_o && !dp_rst_req_o, "flush outputs after the pin reset");
  endtask

  // Selector fields, and a restart pulse on every prescale write, strobes
  // or not, in the cycle after the write
  task automatic test_monitor();
    bit err;
    check_read('h0060, "MON_SEL");
    check_read('h0064, "MON_PRESCALE");
    check(mon_sel_o == '0, "monitor selector at reset");
    for (int i = 0; i < 40; i++) begin
      int restarts_before = restarts;
      logic [3:0] strb = (i % 5 == 0) ? 4'h0 : 4'(rnd());
      if (chance(50)) begin
        model_write('h0064, rnd(), strb);
        check(mon_sel_o.restart, "restart pulse after a prescale write");
        @(posedge clk);
        #1 check(!mon_sel_o.restart, "restart pulse of one cycle");
        check(restarts == restarts_before + 1, "one restart per prescale write");
        check_read('h0064, "MON_PRESCALE");
      end else begin
        model_write('h0060, rnd(), strb);
        repeat (2) @(posedge clk);
        check(restarts == restarts_before, "restart on a selector write");
        check_read('h0060, "MON_SEL");
      end
      check_outputs();
    end
    // Single bits
    for (int b = 0; b < 32; b++) begin
      model_write('h0060, 32'h1 << b, 4'hF);
      check_read('h0060, "MON_SEL");
      model_write('h0064, 32'h1 << b, 4'hF);
      check_read('h0064, "MON_PRESCALE");
      check_outputs();
    end
    // A failed access makes no pulse
    apb_write('h0066, rnd(), 4'hF, err);
    check(err, "misaligned prescale write");
    check_read('h0064, "MON_PRESCALE");
  endtask

  // Every access in the window is sent on once and completes with the
  // stub's answer; other addresses never reach the stub.
  task automatic test_window();
    logic [31:0] data;
    bit          err;
    for (int i = 0; i < 200; i++) begin
      bit          write = chance(50);
      int          addr = 'h3000 + int'(rnd() % 'h1000);
      logic [31:0] wdata = rnd();
      logic [ 3:0] strb = 4'(rnd());
      win_delay_max = (i < 100) ? 6 : 0;
      win_seen.delete();
      win_answers.delete();
      if (chance(20)) begin
        int r = pick(0, regs.size() - 1);
        if (regs[r].access != REG_WO && regs[r].addr != 'h000C && regs[r].addr != 'h0008) begin
          check_read(regs[r].addr, regs[r].name);
        end
        check(win_seen.size() == 0, "window request for a register outside the window");
      end
      apb(write, addr, wdata, strb, data, err);
      check(win_seen.size() == 1, $sformatf("%0d window requests for one access", win_seen.size()));
      if (win_seen.size() == 1) begin
        check(
            win_seen[0].write == write && 32'(win_seen[0].addr) == (addr & 'hFFF) &&
                  win_seen[0].wdata == wdata && win_seen[0].strb == strb,
            "window request fields");
        check(err == win_answers[0].err, "window PSLVERR");
        check(write || data == win_answers[0].rdata, "window PRDATA");
      end
      check(win_pending == 0, "window answer outstanding after completion");
    end
    read_all();
    check_outputs();
  endtask

  // ==========================================================================
  // Chip register tests
  // ==========================================================================

  // Pin reset with new straps
  task automatic chip_reset(chip_t strap);
    drive_events = 1'b0;
    #1 rst_n = 1'b0;
    chip_strap = strap;
    reset_model();
    flush_running = 1'b0;
    flush_done_model = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    randomize_status();
    while (!dp_active) @(posedge clk);
  endtask

  // One CHIP write with the PSLVERR and the written value of the model
  task automatic chip_write(int count, int index, logic [31:0] other, logic [3:0] strb);
    bit          err;
    bit          legal;
    logic [31:0] data;
    data  = (other & ~32'h0000_0F1F) | 32'(count & 'h1F) | (32'(index & 'hF) << 8);
    legal = strb[0] && strb[1] && chip_legal(count & 'h1F, index & 'hF);
    apb_write('h004C, data, strb, err);
    check(err == !legal, $sformatf("CHIP write of %h with strobes %b: PSLVERR %0b", data, strb, err
          ));
    if (legal) begin
      chip_written_valid = 1'b1;
      chip_written_model = '{count: CHIP_COUNT_W'(count), index: CHIP_INDEX_W'(index)};
    end
    check_read('h004C, "CHIP");
  endtask

  // RUN, alone or with other CTRL bits, and whether it should be taken
  task automatic chip_run(logic [3:0] strb, bit expect_taken, string what);
    bit err;
    apb_write('h0008, 32'h4 | (model['h0008] & 32'h2), strb, err);
    check(!err, "RUN write error");
    if (expect_taken) held_model = 1'b0;
    check_read('h000C, $sformatf("STATUS after RUN, %s", what));
    check_read('h0008, "CTRL after RUN");
  endtask

  // Flush with the quiet inputs late enough to work inside it. A CHIP write
  // during the quiesce takes effect, and RUN during the flush is ignored.
  task automatic chip_flush(bit run_with_flush, bit write_inside, int count, int index);
    bit err;
    int epoch_before = epoch_model;
    quiet_delay_rec = pick(40, 60);
    quiet_delay_dec = pick(40, 60);
    flush_running   = 1'b1;
    apb_write('h0008, 32'h1 | (run_with_flush ? 32'h4 : 32'h0), 4'hF, err);
    check(!err, "flush write error");
    model['h0008] = 32'h0;
    flush_done_model = 1'b0;
    check_read('h000C, "STATUS during the flush, RUN in the flush write");
    apb_write('h0008, 32'h4, 4'hF, err);
    check_read('h000C, "STATUS during the flush, RUN while it runs");
    if (write_inside) begin
      chip_write(count, index, rnd(), 4'hF);
    end
    check(dp_active, "flush reached the datapath reset before the checks inside it");
    while (dp_active) @(posedge clk);
    while (!dp_active) @(posedge clk);
    flush_running = 1'b0;
    flush_done_model = 1'b1;
    chip_datapath_reset();
    epoch_model   = (epoch_before + 1) % 4;
    model['h0014] = epoch_model;
    flushes_done++;
    check_read('h000C, "STATUS in the first cycle after the flush");
    check_read('h004C, "CHIP after the flush");
    check_outputs();
  endtask

  // Legality of every field value and strobe pattern. The value in effect
  // stays until a flush.
  task automatic test_chip_rw();
    check_read('h004C, "CHIP after reset");
    check_read('h000C, "STATUS after reset");
    check_outputs();
    for (int count = 0; count < 32; count++) begin
      for (int index = 0; index < 16; index++) begin
        chip_write(count, index, (index % 4 == 0) ? rnd() : 32'h0, 4'hF);
      end
    end
    for (int strb = 0; strb < 16; strb++) begin
      chip_write(pick(1, 16), 0, 32'h0, 4'(strb));
    end
    for (int i = 0; i < 200; i++) begin
      int count = chance(70) ? pick(1, 16) : pick(0, 31);
      int index = chance(70) ? pick(0, count > 0 ? count - 1 : 0) : pick(0, 15);
      chip_write(count, index, rnd(), chance(80) ? 4'hF : 4'(rnd()));
      if (i % 40 == 0) check_outputs();
    end
    check_outputs();

    // Datapath takes the written value at the flush, held unless N = 1
    chip_write(3, 2, 32'h0, 4'b0011);
    flush_fast();
    check_read('h004C, "CHIP after a flush");
    check_read('h000C, "STATUS held after the flush");
    check_outputs();
    chip_run(4'hF, 1'b1, "RUN after the flush");
    check_outputs();
    read_all();
  endtask

  // HELD and RUN through flushes and a pin reset with N above 1 strapped
  task automatic test_chip_held();
    chip_t strap;
    strap = '{count: CHIP_COUNT_W'(3), index: CHIP_INDEX_W'(1)};
    chip_reset(strap);
    check_read('h004C, "CHIP after reset with straps N 3 k 1");
    check_read('h000C, "STATUS held after reset");
    check_outputs();
    check(held_model, "model held after reset with N 3");

    // RUN without its byte, RUN with FLUSH, RUN during the flush
    chip_run(4'b1110, 1'b0, "RUN without PSTRB[0]");
    chip_flush(1'b1, 1'b0, 0, 0);
    check(held_o, "HELD after a flush with RUN in the flush write");
    chip_run(4'hF, 1'b1, "RUN after the flush");
    check_outputs();

    // Written value alone changes nothing until the next flush
    chip_write(1, 0, 32'h0, 4'hF);
    check_outputs();
    chip_flush(1'b0, 1'b0, 0, 0);
    check(held_o, "HELD after leaving N 3 for N 1");
    chip_run(4'hF, 1'b1, "RUN after leaving N 3");
    chip_flush(1'b0, 1'b0, 0, 0);
    check(!held_o, "held after a flush with N 1 before and after");
    chip_run(4'hF, 1'b1, "RUN with N 1, not held");

    // A write inside the flush is the one taken
    chip_flush(1'b0, 1'b1, 16, 15);
    check(chip_eff_o.count == 16 && chip_eff_o.index == 15, "write inside the flush taken");
    chip_run(4'hF, 1'b1, "RUN at N 16");

    // Written value while running, then a pin reset back to the straps
    for (int i = 0; i < 6; i++) begin
      chip_write(pick(1, 16), 0, rnd(), 4'hF);
      check_outputs();
    end
    strap = '{count: CHIP_COUNT_W'(2), index: CHIP_INDEX_W'(1)};
    chip_reset(strap);
    check_read('h004C, "CHIP after a pin reset with straps N 2 k 1");
    check_read('h000C, "STATUS held after the pin reset");
    check_outputs();

    // A legal write and RUN without a flush: HELD clears, the old split runs
    chip_write(5, 4, 32'h0, 4'hF);
    chip_run(4'hF, 1'b1, "RUN after a write without a flush");
    check_outputs();
    read_all();
  endtask

  // Illegal straps run as N 1 k 0 and hold until a legal write and RUN
  task automatic test_chip_straps();
    chip_t bad[$];
    bad = '{
        '{count: 5'd0, index: 4'd0},
        '{count: 5'd17, index: 4'd0},
        '{count: 5'd31, index: 4'd15},
        '{count: 5'd1, index: 4'd1},
        '{count: 5'd5, index: 4'd9},
        '{count: 5'd16, index: 4'd0}
    };
    foreach (bad[i]) begin
      bit illegal = !chip_legal(int'(bad[i].count), int'(bad[i].index));
      chip_reset(bad[i]);
      check_read('h004C, $sformatf("CHIP with straps %0d %0d", bad[i].count, bad[i].index));
      check_read('h000C, "STATUS with the straps");
      check_outputs();
      check(held_model == (illegal || bad[i].count != 1), "model of the straps");
      if (!illegal) continue;

      chip_run(4'hF, 1'b0, "RUN with illegal straps");
      chip_flush(1'b0, 1'b0, 0, 0);
      check(held_o, "illegal straps held after a flush");
      chip_run(4'hF, 1'b0, "RUN with illegal straps after a flush");
      chip_write(0, 0, 32'h0, 4'hF);
      chip_run(4'hF, 1'b0, "RUN after an illegal write");

      // The written value reads the straps while they change
      chip_strap = '{count: 5'(pick(17, 31)), index: 4'(rnd())};
      @(posedge clk);
      check_read('h004C, "CHIP following the straps");
      chip_strap = bad[i];

      if (i % 2 == 0) begin
        chip_write(1, 0, 32'h0, 4'hF);
        chip_run(4'hF, 1'b1, "RUN after a legal write");
      end else begin
        chip_write(4, 2, 32'h0, 4'hF);
        chip_flush(1'b0, 1'b0, 0, 0);
        chip_run(4'hF, 1'b1, "RUN after a legal write and a flush");
      end
      check_outputs();
    end
  endtask

  task automatic pin_reset();
    drive_events = 1'b0;
    #1 rst_n = 1'b0;
    reset_model();
    flush_running = 1'b0;
    flush_done_model = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    randomize_status();
    while (!dp_active) @(posedge clk);
  endtask

  function automatic void split(input string list, ref string parts[$]);
    string part = "";
    parts.delete();
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] == ",") begin
        parts.push_back(part);
        part = "";
      end else begin
        part = {part, string'(list[i])};
      end
    end
    parts.push_back(part);
  endfunction

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string name;
    string test;
    string scenarios[$];
    int unsigned seed;

    if (!$value$plusargs("LRB_TEST=%s", name)) name = "csr";
    if (!$value$plusargs("test=%s", test)) test = name;
    if ($value$plusargs("seed=%d", seed)) begin
      rng_state = seed * 32'h9E37_79B9 + 1;
    end else begin
      rng_state = $urandom() | 1;
    end

    rx_evt_i       = '0;
    asm_evt_i      = '0;
    rec_link_evt_i = '0;
    rec_evt_i      = '0;
    dec_evt_i      = '0;
    rec_quiet_i    = 1'b0;
    dec_quiet_i    = 1'b0;
    build_table();
    reset_model();
    randomize_status();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    while (!dp_active) @(posedge clk);

    // Scenarios run in the order listed, each from a pin reset
    split(test, scenarios);
    foreach (scenarios[i]) begin
      if (i > 0) begin
        pin_reset();
      end
      $display("lrb_csr_tb: scenario %s", scenarios[i]);
      case (scenarios[i])
        "csr_reset":       test_reset();
        "csr_rw":          test_rw();
        "csr_errors":      test_errors();
        "csr_counters":    test_counters();
        "csr_flush":       test_flush();
        "csr_pin_reset":   test_pin_reset();
        "csr_monitor":     test_monitor();
        "csr_window":      test_window();
        "csr_chip_rw":     test_chip_rw();
        "csr_chip_held":   test_chip_held();
        "csr_chip_straps": test_chip_straps();
        default:           $fatal(1, "lrb_csr_tb: unknown scenario %s", scenarios[i]);
      endcase
      repeat (2) @(posedge clk);
      check(restarts == restarts_expected, $sformatf(
            "%0d prescale restarts for %0d writes", restarts, restarts_expected));
    end

    if (errors == 0) begin
      $display("lrb_csr_tb: %0d flushes, reads with %0d wait states, writes with %0d",
               flushes_done, read_waits, write_waits);
      $display("LRB-TEST PASS %s checks=%0d", name, checks);
    end else begin
      $display("LRB-TEST FAIL %s checks=%0d errors=%0d", name, checks, errors);
    end
    $finish;
  end

endmodule

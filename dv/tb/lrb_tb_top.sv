// ============================================================================
// lrb_tb_top.sv
// Top-level testbench with reference model and scoreboard
// ============================================================================

module lrb_tb_top;

  import lrb_pkg::*;
  import lrb_frag_pkg::*;
  import lrb_tb_pkg::*;
`ifdef LRB_ROIB_R
  import lrb_tb_req_pkg::*;
`endif

`ifdef LRB_TB_REDUCED
`ifdef LRB_ROIB_R
  localparam cfg_t CFG = CFG_REDUCED_R;
`else
  localparam cfg_t CFG = CFG_REDUCED;
`endif
`else
  localparam cfg_t CFG = CFG_BUILD;
`endif
  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned NODES = CFG.nodes;
  localparam logic [LINKS-1:0] ALL_LINKS = '1;

  // Cycles the block may take to react to a register write
  localparam longint unsigned GRACE = 4;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  // The reset falls at time zero, so asynchronous resets see an edge before
  // the first clock
  initial rst_n = 1'b0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic [LINKS-1:0][WORD_W-1:0] bfm_data;
  logic [LINKS-1:0]             bfm_ctrl;
  logic [LINKS-1:0]             bfm_valid;
  logic [LINKS-1:0][WORD_W-1:0] link_data;
  logic [LINKS-1:0]             link_ctrl;
  logic [LINKS-1:0]             link_valid;
  logic [LINKS-1:0]             link_xoff;

  // Words driven straight from the testbench, for the first cycle after a reset
  logic [LINKS-1:0]             direct_sel = '0;
  logic [LINKS-1:0][WORD_W-1:0] direct_data = '0;
  logic [LINKS-1:0]             direct_ctrl = '0;
  logic [LINKS-1:0]             direct_valid = '0;

  always_comb begin
    for (int k = 0; k < LINKS; k++) begin
      link_data[k]  = direct_sel[k] ? direct_data[k] : bfm_data[k];
      link_ctrl[k]  = direct_sel[k] ? direct_ctrl[k] : bfm_ctrl[k];
      link_valid[k] = direct_sel[k] ? direct_valid[k] : bfm_valid[k];
    end
  end

  logic                  dec_in_tvalid;
  logic                  dec_in_tready;
  logic [DEC_DATA_W-1:0] dec_in_tdata;
  logic                  dec_out_tvalid;
  logic                  dec_out_tready;
  logic [DEC_DATA_W-1:0] dec_out_tdata;

  logic                  rec_tvalid;
  logic                  rec_tready;
  logic [    BEAT_W-1:0] rec_tdata;
  logic [    KEEP_W-1:0] rec_tkeep;
  logic                  rec_tlast;
  logic [    NODE_W-1:0] rec_tdest;

  logic                  mon_tvalid;
  logic                  mon_tready;
  logic [    BEAT_W-1:0] mon_tdata;
  logic [    KEEP_W-1:0] mon_tkeep;
  logic                  mon_tlast;

  logic                  req_tvalid;
  logic                  req_tready;
  logic [    BEAT_W-1:0] req_tdata;
  logic                  req_tlast;
  logic [  SERVER_W-1:0] req_tdest;

  logic                  busy;

  logic                  bfm_psel;
  logic                  bfm_penable;
  logic                  bfm_pwrite;
  logic [APB_ADDR_W-1:0] bfm_paddr;
  logic [APB_DATA_W-1:0] bfm_pwdata;
  logic [           3:0] bfm_pstrb;
  logic [           2:0] bfm_pprot;

  // Access driven straight from the testbench
  logic                  direct_apb = 1'b0;
  logic                  direct_psel = 1'b0;
  logic                  direct_penable = 1'b0;
  logic                  direct_pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] direct_paddr = '0;
  logic [APB_DATA_W-1:0] direct_pwdata = '0;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;

  assign psel    = direct_apb ? direct_psel : bfm_psel;
  assign penable = direct_apb ? direct_penable : bfm_penable;
  assign pwrite  = direct_apb ? direct_pwrite : bfm_pwrite;
  assign paddr   = direct_apb ? direct_paddr : bfm_paddr;
  assign pwdata  = direct_apb ? direct_pwdata : bfm_pwdata;
  assign pstrb   = direct_apb ? 4'hF : bfm_pstrb;
  assign pprot   = direct_apb ? 3'd0 : bfm_pprot;

  // ==========================================================================
  // Design
  // ==========================================================================

  // Chip straps of a single chip unless a test sets them
  logic [lrb_pkg::CHIP_COUNT_W-1:0] chip_count = lrb_pkg::CHIP_COUNT_W'(1);
  logic [lrb_pkg::CHIP_INDEX_W-1:0] chip_index = '0;

  lrb_top #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .chip_count_i    (chip_count),
      .chip_index_i    (chip_index),
      .link_data_i     (link_data),
      .link_ctrl_i     (link_ctrl),
      .link_valid_i    (link_valid),
      .link_xoff_o     (link_xoff),
      .dec_in_tvalid_i (dec_in_tvalid),
      .dec_in_tready_o (dec_in_tready),
      .dec_in_tdata_i  (dec_in_tdata),
      .dec_out_tvalid_o(dec_out_tvalid),
      .dec_out_tready_i(dec_out_tready),
      .dec_out_tdata_o (dec_out_tdata),
      .rec_tvalid_o    (rec_tvalid),
      .rec_tready_i    (rec_tready),
      .rec_tdata_o     (rec_tdata),
      .rec_tkeep_o     (rec_tkeep),
      .rec_tlast_o     (rec_tlast),
      .rec_tdest_o     (rec_tdest),
      .mon_tvalid_o    (mon_tvalid),
      .mon_tready_i    (mon_tready),
      .mon_tdata_o     (mon_tdata),
      .mon_tkeep_o     (mon_tkeep),
      .mon_tlast_o     (mon_tlast),
      .req_tvalid_o    (req_tvalid),
      .req_tready_i    (req_tready),
      .req_tdata_o     (req_tdata),
      .req_tlast_o     (req_tlast),
      .req_tdest_o     (req_tdest),
      .busy_o          (busy),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (pprot),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr)
  );

  // ==========================================================================
  // Bus-functional models
  // ==========================================================================

  tb_link_job job_q[LINKS][$];
  bit link_active[LINKS];

  for (genvar k = 0; k < LINKS; k++) begin : g_link
    lrb_link_bfm #(
        .LINK(k)
    ) u_bfm (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .data_o (bfm_data[k]),
        .ctrl_o (bfm_ctrl[k]),
        .valid_o(bfm_valid[k]),
        .xoff_i (link_xoff[k])
    );

    initial begin
      link_active[k] = 1'b0;
      forever begin
        tb_link_job job;
        while (job_q[k].size() == 0) @(posedge clk);
        job = job_q[k][0];
        link_active[k] = 1'b1;
        if (job.kind inside {JOB_SEND, JOB_BAD_HEADER, JOB_TRUNCATED, JOB_OVERSIZE, JOB_NO_END,
                             JOB_GARBAGE, JOB_DUPLICATE} && u_bfm.silent()) begin
          job_silenced(k, job);
        end
        case (job.kind)
          JOB_SEND:       u_bfm.send(job.words);
          JOB_GAP:        u_bfm.gap(job.arg);
          JOB_BAD_HEADER: u_bfm.send_bad_header(job.words, job.arg, job.mask);
          JOB_TRUNCATED:  u_bfm.send_truncated(job.words, job.arg);
          JOB_OVERSIZE:   u_bfm.send_oversize(job.words, job.arg);
          JOB_NO_END:     u_bfm.send_no_end(job.words);
          JOB_GARBAGE:    u_bfm.send_garbage(job.arg);
          JOB_DUPLICATE:  u_bfm.send_duplicate(job.words);
          JOB_SILENT:     u_bfm.go_silent(job.arg);
          JOB_AT:         while (u_bfm.cycles < longint'(job.arg)) u_bfm.gap(1);
          default:        $fatal(1, "tb: link job kind %0d", job.kind);
        endcase
        if (job_q[k].size() > 0) void'(job_q[k].pop_front());
        link_active[k] = 1'b0;
      end
    end
  end

  lrb_apb_bfm u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (bfm_psel),
      .penable_o(bfm_penable),
      .pwrite_o (bfm_pwrite),
      .paddr_o  (bfm_paddr),
      .pwdata_o (bfm_pwdata),
      .pstrb_o  (bfm_pstrb),
      .pprot_o  (bfm_pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(NODE_W)
  ) u_rec_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(rec_tvalid),
      .tready_o(rec_tready),
      .tdata_i (rec_tdata),
      .tkeep_i (rec_tkeep),
      .tlast_i (rec_tlast),
      .tdest_i (rec_tdest)
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(NODE_W)
  ) u_mon_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(mon_tvalid),
      .tready_o(mon_tready),
      .tdata_i (mon_tdata),
      .tkeep_i (mon_tkeep),
      .tlast_i (mon_tlast),
      .tdest_i (NODE_W'(0))
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(SERVER_W)
  ) u_req_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(req_tvalid),
      .tready_o(req_tready),
      .tdata_i (req_tdata),
      .tkeep_i ({KEEP_W{1'b1}}),
      .tlast_i (req_tlast),
      .tdest_i (req_tdest)
  );

  lrb_axis_sink #(
      .DATA_W(DEC_DATA_W),
      .DEST_W(8)
  ) u_dec_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_i(dec_out_tvalid),
      .tready_o(dec_out_tready),
      .tdata_i (dec_out_tdata),
      .tkeep_i ({(DEC_DATA_W / 8) {1'b1}}),
      .tlast_i (1'b1),
      .tdest_i (8'd0)
  );

  lrb_node_farm #(
      .NODES(NODES)
  ) u_farm (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rec_fire_i  (rec_tvalid && rec_tready),
      .rec_tdata_i (rec_tdata),
      .rec_tdest_i (rec_tdest),
      .rec_tlast_i (rec_tlast),
      .dec_tvalid_o(dec_in_tvalid),
      .dec_tready_i(dec_in_tready),
      .dec_tdata_o (dec_in_tdata)
  );

  initial begin
    u_rec_sink.capture = 1'b0;
    u_mon_sink.capture = 1'b0;
    u_req_sink.capture = 1'b0;
    u_dec_sink.capture = 1'b0;
  end

  // ==========================================================================
  // Monitor
  // ==========================================================================

  lrb_model model;

  // Datapath reset tracking, pin or flush
  bit dp_wait = 1'b1;
  longint unsigned reset_cycles = 0;
  longint unsigned dp_release_cycle = 0;
  longint unsigned reset_release_cycle = 0;
  event dp_released;
  bit flush_active = 1'b0;
  bit flush_xoff_seen = 1'b0;
  longint unsigned flush_write_cycle = 0;
  longint unsigned flush_release_cycle = 0;
  int unsigned flushes = 0;
  event flush_released;

  // Stream state for the protocol checks
  beat_q_t rec_packet;
  bit rec_in_packet = 1'b0;
  bit rec_prev_valid = 1'b0;
  bit rec_prev_ready = 1'b0;
  logic [BEAT_W+KEEP_W+NODE_W:0] rec_prev_payload;
  bit dec_prev_valid = 1'b0;
  bit dec_prev_ready = 1'b0;
  logic [DEC_DATA_W-1:0] dec_prev_data;
  beat_q_t mon_packet;
  bit mon_prev_valid = 1'b0;
  bit mon_prev_ready = 1'b0;
  logic [BEAT_W+KEEP_W:0] mon_prev_payload;
  bit req_reported = 1'b0;
  longint unsigned rec_first_valid[logic [L1ID_W-1:0]];
  longint unsigned rec_beats = 0;
  longint unsigned rec_stalls = 0;
  longint unsigned apb_wait_max = 0;
  longint unsigned apb_setup_cycle = 0;
  bit apb_in_access = 1'b0;

  function automatic bit xoff_all(logic value);
    for (int k = 0; k < LINKS; k++) if (link_xoff[k] !== value) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void tb_check(bit ok, string text);
    model.check(ok, text);
  endfunction

  function automatic void monitor_reset();
    if (!model.in_reset) begin
      model.pin_reset();
      model.in_reset = 1'b1;
    end
    dp_wait = 1'b1;
    flush_active = 1'b0;
    rec_packet.delete();
    mon_packet.delete();
    mon_prev_valid = 1'b0;
    rec_in_packet  = 1'b0;
    rec_prev_valid = 1'b0;
    dec_prev_valid = 1'b0;
    apb_in_access  = 1'b0;
    reset_cycles++;

    // The pin reset is asynchronous, so outputs settle within a cycle
    if (reset_cycles > 2) begin
      if (rec_tvalid !== 1'b0 || mon_tvalid !== 1'b0 || req_tvalid !== 1'b0 ||
          dec_out_tvalid !== 1'b0) begin
        model.fail("an output stream has TVALID high in reset");
      end
      if (!xoff_all(1'b1)) model.fail("XOFF not asserted on every link in reset");
      if (dec_in_tready !== 1'b0) model.fail("decision input TREADY high in reset");
      if (busy !== 1'b1) model.fail("BUSY not asserted in reset");
    end
  endfunction

  // With the links held, the datapath's release is seen in STATUS and the
  // XOFF fall only follows RUN
  function automatic void monitor_release();
    if (dp_wait && xoff_all(1'b0)) begin
      if (model.in_reset) model.leave_reset(cycle);
      tb_check(!model.chip_held, $sformatf(
               "XOFF fell at %0d with the links held (N %0d written, %0d in effect)",
               cycle,
               model.written_count,
               model.chip_count
               ));
      dp_wait = 1'b0;
      dp_release_cycle = cycle;
      ->dp_released;
    end
    if (flush_active && !model.flush_pending) begin
      flush_active = 1'b0;
      flush_release_cycle = cycle;
      ->flush_released;
    end
    if (flush_active) begin
      if (!flush_xoff_seen) begin
        if (xoff_all(1'b1)) flush_xoff_seen = 1'b1;
        else if (cycle > flush_write_cycle + GRACE) begin
          model.fail(
              $sformatf(
              "XOFF not raised on every link %0d cycles after CTRL.FLUSH", cycle - flush_write_cycle
              ));
          flush_xoff_seen = 1'b1;
        end
      end else if (xoff_all(1'b0)) begin
        flush_active = 1'b0;
        flush_release_cycle = cycle;
        model.flush_done(cycle);
        tb_check(!model.chip_held, $sformatf(
                 "XOFF fell at the end of a flush with N %0d written", model.written_count));
        ->flush_released;
      end else if (dec_in_tready === 1'b1 && cycle > flush_write_cycle + GRACE &&
                   !model.hold_at_release(
              1'b1
          )) begin
        model.fail("decision input TREADY high during a flush");
      end
    end
  endfunction

  // Every link held and BUSY asserted from the release to RUN
  bit held_fault = 1'b0;
  longint unsigned held_cycles = 0;

  function automatic void monitor_held();
    if (!model.chip_held || model.in_reset || model.flush_pending) begin
      held_fault = 1'b0;
      return;
    end
    held_cycles++;
    if (held_fault) return;
    if (!xoff_all(1'b1) || busy !== 1'b1) begin
      model.fail($sformatf("links held at %0d with XOFF 0x%h, BUSY %b", cycle, link_xoff, busy));
      held_fault = 1'b1;
    end
  endfunction

  function automatic void monitor_apb();
    if (psel === 1'b1 && penable !== 1'b1) begin
      apb_setup_cycle = cycle;
      apb_in_access   = 1'b1;
    end
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
      if (apb_in_access && cycle - apb_setup_cycle - 1 > apb_wait_max) begin
        apb_wait_max = cycle - apb_setup_cycle - 1;
      end
      apb_in_access = 1'b0;
      model.apb_access(pwrite, paddr, pwdata, pstrb, prdata, pslverr === 1'b1, cycle);
      if (pwrite && paddr == REG_CTRL && pstrb[0] && pwdata[CTRL_FLUSH] && pslverr !== 1'b1 &&
          !flush_active) begin
        flush_active = 1'b1;
        flush_xoff_seen = 1'b0;
        flush_write_cycle = cycle;
        flushes++;
      end
    end
  endfunction

  function automatic void monitor_records();
    logic      [BEAT_W+KEEP_W+NODE_W:0] payload;
    rec_hdr0_t                          head;
    payload = {rec_tdata, rec_tkeep, rec_tdest, rec_tlast};
    head    = rec_hdr0_t'(rec_tdata);
    if (rec_prev_valid && !rec_prev_ready) begin
      tb_check(rec_tvalid === 1'b1, "record stream dropped TVALID before TREADY");
      tb_check(payload === rec_prev_payload, "record stream payload changed while stalled");
    end
    if (rec_tvalid === 1'b1 && !rec_in_packet && !(rec_prev_valid && !rec_prev_ready) &&
        head.kind == KIND_RECORD) begin
      rec_first_valid[head.l1id] = cycle;
    end
    if (rec_tvalid === 1'b1 && !rec_in_packet && !(rec_prev_valid && !rec_prev_ready) &&
        flush_active && cycle > flush_write_cycle + GRACE) begin
      model.fail($sformatf(
                 "record L1ID 0x%08h started %0d cycles after CTRL.FLUSH",
                 rec_tdata[31:0],
                 cycle - flush_write_cycle
                 ));
    end
    // Any record beat but an accepted notice can hide a pick from the model
    if (rec_tvalid === 1'b1 && rec_tready !== 1'b1) begin
      model.stream_stalled(cycle);
    end else if (rec_tvalid === 1'b1 && (rec_in_packet || head.kind != KIND_NOTICE)) begin
      model.view_activity(cycle);
    end
    if (rec_tvalid === 1'b1 && rec_tready === 1'b1) begin
      beat_t beat;
      beat.data  = rec_tdata;
      beat.keep  = rec_tkeep;
      beat.last  = rec_tlast;
      beat.dest  = rec_tdest;
      beat.cycle = cycle;
      if (rec_packet.size() == 0) model.record_header(beat, cycle);
      rec_packet.push_back(beat);
      rec_beats++;
      rec_in_packet = !rec_tlast;
      if (rec_tlast) begin
        model.check_record(rec_packet, cycle);
        rec_packet.delete();
      end else if (rec_packet.size() > 300) begin
        model.fail("record stream packet of more than 300 beats without TLAST");
        rec_packet.delete();
      end
    end else if (rec_tvalid === 1'b1) begin
      rec_stalls++;
    end
    rec_prev_valid   = rec_tvalid === 1'b1;
    rec_prev_ready   = rec_tready === 1'b1;
    rec_prev_payload = payload;
  endfunction

  function automatic void monitor_decisions();
    if (dec_prev_valid && !dec_prev_ready) begin
      tb_check(dec_out_tvalid === 1'b1 && dec_out_tdata === dec_prev_data,
               "decision output dropped TVALID or changed data before TREADY");
    end
    if (dec_out_tvalid === 1'b1 && !(dec_prev_valid && !dec_prev_ready) && flush_active &&
        cycle > flush_write_cycle + GRACE) begin
      model.fail($sformatf(
                 "decision 0x%016h presented %0d cycles after CTRL.FLUSH",
                 dec_out_tdata,
                 cycle - flush_write_cycle
                 ));
    end
    if (dec_out_tvalid === 1'b1 && dec_out_tready === 1'b1) begin
      model.decision_out(dec_out_tdata, cycle);
    end else if (dec_out_tvalid === 1'b1) begin
      model.view_activity(cycle);
      model.dec_held++;
    end
    dec_prev_valid = dec_out_tvalid === 1'b1;
    dec_prev_ready = dec_out_tready === 1'b1;
    dec_prev_data  = dec_out_tdata;
    if (dec_in_tvalid === 1'b1 && dec_in_tready === 1'b1) begin
      model.decision_in(dec_in_tdata, cycle);
    end
  endfunction

  // Copies go to the model, which matches them against the selected records
  function automatic void monitor_copies();
    logic [BEAT_W+KEEP_W:0] payload;
    payload = {mon_tdata, mon_tkeep, mon_tlast};
    model.mon_ready(u_mon_sink.ready_pct, cycle);
    if (mon_prev_valid && !mon_prev_ready) begin
      tb_check(mon_tvalid === 1'b1, "monitor stream dropped TVALID before TREADY");
      tb_check(payload === mon_prev_payload, "monitor stream payload changed while stalled");
    end
    if (mon_tvalid === 1'b1 && mon_tready === 1'b1) begin
      beat_t beat;
      beat.data  = mon_tdata;
      beat.keep  = mon_tkeep;
      beat.last  = mon_tlast;
      beat.dest  = '0;
      beat.cycle = cycle;
      mon_packet.push_back(beat);
      model.mon_received_beats++;
      if (mon_tlast) begin
        model.mon_copy(mon_packet, cycle);
        mon_packet.delete();
      end else if (mon_packet.size() > 300) begin
        model.fail("monitor stream packet of more than 300 beats without TLAST");
        mon_packet.delete();
      end
    end
    mon_prev_valid   = mon_tvalid === 1'b1;
    mon_prev_ready   = mon_tready === 1'b1;
    mon_prev_payload = payload;
  endfunction

`ifdef LRB_ROIB_R
  // Requests go to the request model, which owes them to checked records
  lrb_req_model req_model;
  bit req_prev_valid = 1'b0;
  bit req_prev_ready = 1'b0;
  logic [BEAT_W+SERVER_W:0] req_prev_payload;
  longint unsigned req_presented = 0;
  longint unsigned req_stalls = 0;
  bit req_after_reset = 1'b1;
  bit req_flush_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      req_after_reset = 1'b1;
      req_prev_valid  = 1'b0;
    end
  end

  function automatic void monitor_requests();
    logic [BEAT_W+SERVER_W:0] payload;
    bit held;
    if (req_after_reset) begin
      req_model.pin_released(cycle);
      req_after_reset = 1'b0;
    end
    if (flush_active && !req_flush_seen) req_model.flush_started(cycle);
    req_flush_seen = flush_active;

    payload = {req_tdata, req_tdest, req_tlast};
    held = req_prev_valid && !req_prev_ready;
    if (held) begin
      tb_check(req_tvalid === 1'b1, "request stream dropped TVALID before TREADY");
      tb_check(payload === req_prev_payload, "request stream payload changed while stalled");
    end
    if (req_tvalid === 1'b1 && !held) begin
      req_presented = cycle;
      if (flush_active && cycle > flush_write_cycle + GRACE) begin
        model.fail($sformatf(
                   "request for L1ID 0x%08h presented %0d cycles after CTRL.FLUSH",
                   req_tdata[31:0],
                   cycle - flush_write_cycle
                   ));
      end
    end
    if (req_tvalid === 1'b1 && req_tready !== 1'b1) model.stream_stalled(cycle);
    else if (req_tvalid === 1'b1) model.view_activity(cycle);
    if (req_tvalid === 1'b1 && req_tready === 1'b1) begin
      tb_req_t beat;
      tb_check(req_tlast === 1'b1, $sformatf(
               "request for L1ID 0x%08h without TLAST", req_tdata[31:0]));
      beat = request_beat('0, 0, 0, 0, 1'b0, '0);
      beat.data = req_tdata;
      beat.dest = req_tdest;
      req_model.request_in(beat, req_presented, cycle);
    end else if (req_tvalid === 1'b1) begin
      req_stalls++;
    end
    req_prev_valid   = req_tvalid === 1'b1;
    req_prev_ready   = req_tready === 1'b1;
    req_prev_payload = payload;
  endfunction
`else
  // RoIB-D has no request builder, so the request stream stays idle
  function automatic void monitor_requests();
    if (req_tvalid !== 1'b0 && !req_reported) begin
      model.fail("request stream presented a beat in RoIB-D");
      req_reported = 1'b1;
    end
  endfunction
`endif

  always @(posedge clk) begin
    if (model != null) begin
      if (rst_n !== 1'b1) begin
        monitor_reset();
      end else begin
        monitor_release();
        monitor_apb();
        monitor_held();
        for (int k = 0; k < LINKS; k++) begin
          if (link_valid[k] === 1'b1) model.link_word(k, link_data[k], link_ctrl[k], cycle);
        end
        monitor_decisions();
        monitor_records();
        monitor_copies();
        monitor_requests();
        if (link_xoff != '0) begin
          model.xoff_seen = 1'b1;
          model.last_xoff = cycle;
        end
        if (cycle % 8 == 0) model.tick(cycle);
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    u_apb.write_ok(addr, data);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    u_apb.read_ok(addr, data);
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value,
                            input logic [31:0] care = '1, input string what = "");
    logic [31:0] data;
    apb_read(addr, data);
    tb_check((data & care) === (value & care), $sformatf(
             "register 0x%04h %s reads 0x%08h, expected 0x%08h", addr, what, data, value));
  endtask

  // One access driven from the falling edge, so its setup phase is in the
  // cycle that the caller is in
  task automatic direct_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                               output logic [31:0] rdata, output bit err);
    int unsigned waited;
    direct_apb     = 1'b1;
    direct_psel    = 1'b1;
    direct_penable = 1'b0;
    direct_pwrite  = write;
    direct_paddr   = addr;
    direct_pwdata  = write ? data : '0;
    @(negedge clk);
    direct_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < 64);
    rdata = prdata;
    err   = pslverr === 1'b1 || pready !== 1'b1;
    @(negedge clk);
    direct_psel    = 1'b0;
    direct_penable = 1'b0;
    direct_apb     = 1'b0;
    tb_check(waited < 64, $sformatf("no PREADY for the access to 0x%04h", addr));
  endtask

  // ==========================================================================
  // Link traffic
  // ==========================================================================

  function automatic void push_job(int k, job_kind_e kind, link_word_t words[$], int arg = 0,
                                   logic [WORD_W-1:0] mask = '0);
    tb_link_job job;
    job       = new();
    job.kind  = kind;
    job.words = words;
    job.arg   = arg;
    job.mask  = mask;
    job_q[k].push_back(job);
  endfunction

  // Job that carries no words
  function automatic void push_plain(int k, job_kind_e kind, int arg);
    link_word_t none[$];
    push_job(k, kind, none, arg);
  endfunction

  function automatic void push_gap(int k, int n);
    if (n > 0) push_plain(k, JOB_GAP, n);
  endfunction

  function automatic lrb_frag new_frag(int k, logic [L1ID_W-1:0] l1id, logic [BCID_W-1:0] bcid,
                                       logic [TTYPE_W-1:0] ttype, int data_words, int status_words,
                                       bit data_first);
    lrb_frag frag;
    frag            = new(k, l1id);
    frag.bcid       = bcid;
    frag.ttype      = ttype;
    frag.evtype     = $urandom;
    frag.data_first = data_first;
    frag.src_id     = model.reg_value(REG_SRC_ID + 16'(4 * k));
    frag.start_word = model.reg_value(REG_START_WORD);
    frag.end_word   = model.reg_value(REG_END_WORD);
    frag.marker     = model.reg_value(REG_HDR_MARKER);
    frag.size       = model.reg_value(REG_HDR_SIZE);
    frag.version    = model.reg_value(REG_FMT_VERSION);
    frag.fill(data_words, status_words);
    return frag;
  endfunction

  // Settings of one event's fragments; a negative size is drawn per link
  typedef struct {
    int data_words;
    int status_words;
    int data_first;
    int max_data;
    int max_status;
    int skew;
    int status_error_pct;
  } event_opts_t;

  function automatic event_opts_t default_opts();
    event_opts_t opts;
    opts.data_words       = -1;
    opts.status_words     = -1;
    opts.data_first       = -1;
    opts.max_data         = 48;
    opts.max_status       = 4;
    opts.skew             = 0;
    opts.status_error_pct = 0;
    return opts;
  endfunction

  function automatic event_opts_t fixed_opts(int data_words, int status_words, int data_first);
    event_opts_t opts;
    opts              = default_opts();
    opts.data_words   = data_words;
    opts.status_words = status_words;
    opts.data_first   = data_first;
    return opts;
  endfunction

  function automatic lrb_frag event_frag(int k, logic [L1ID_W-1:0] l1id, logic [BCID_W-1:0] bcid,
                                         logic [TTYPE_W-1:0] ttype, event_opts_t opts);
    lrb_frag frag;
    int data_words;
    int status_words;
    bit data_first;
    data_words = opts.data_words >= 0 ? opts.data_words : $urandom_range(opts.max_data);
    status_words = opts.status_words >= 0 ? opts.status_words : $urandom_range(opts.max_status);
    data_first = opts.data_first >= 0 ? opts.data_first[0] : 1'($urandom);
    frag = new_frag(k, l1id, bcid, ttype, data_words, status_words, data_first);
    if (opts.status_error_pct > 0 && frag.status.size() > 0 && $urandom_range(
            99
        ) < opts.status_error_pct) begin
      frag.status[0][STATUS0_ERR_W-1:0] = STATUS0_ERR_W'($urandom);
      if (frag.status.size() > 1) frag.status[1][STATUS1_LRS_BIT] = 1'($urandom);
    end
    return frag;
  endfunction

  // One event on the links of mask
  function automatic void send_event(logic [L1ID_W-1:0] l1id, event_opts_t opts,
                                     logic [LINKS-1:0] mask = ALL_LINKS);
    logic [ BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    bcid  = BCID_W'($urandom);
    ttype = TTYPE_W'($urandom);
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      if (!mask[k]) continue;
      frag = event_frag(k, l1id, bcid, ttype, opts);
      if (opts.skew > 0) push_gap(k, $urandom_range(opts.skew));
      push_job(k, JOB_SEND, frag.build());
    end
  endfunction

  function automatic bit links_busy();
    for (int k = 0; k < LINKS; k++) begin
      if (job_q[k].size() > 0 || link_active[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int unsigned max_queue();
    int unsigned depth;
    depth = 0;
    for (int k = 0; k < LINKS; k++) if (job_q[k].size() > depth) depth = job_q[k].size();
    return depth;
  endfunction

  task automatic wait_links();
    while (links_busy()) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  task automatic wait_queue_below(int unsigned depth);
    while (max_queue() > depth) @(posedge clk);
  endtask

  function automatic void clear_jobs();
    for (int k = 0; k < LINKS; k++) begin
      while (job_q[k].size() > 1) void'(job_q[k].pop_back());
      if (!link_active[k]) job_q[k].delete();
    end
  endfunction

  // Whole event driven straight onto every link of mask, starting in the
  // current cycle's second half, so the first words are sampled at the next
  // edge
  task automatic direct_event(logic [L1ID_W-1:0] l1id, event_opts_t opts,
                              logic [LINKS-1:0] mask = ALL_LINKS);
    link_word_t words[LINKS][$];
    logic [BCID_W-1:0] bcid;
    logic [TTYPE_W-1:0] ttype;
    int unsigned longest;
    bcid    = BCID_W'($urandom);
    ttype   = TTYPE_W'($urandom);
    longest = 0;
    for (int k = 0; k < LINKS; k++) begin
      lrb_frag frag;
      if (!mask[k]) continue;
      frag = event_frag(k, l1id, bcid, ttype, opts);
      words[k] = frag.build();
      if (words[k].size() > longest) longest = words[k].size();
    end
    direct_sel = mask;
    for (int i = 0; i < longest; i++) begin
      for (int k = 0; k < LINKS; k++) begin
        if (i < words[k].size()) begin
          direct_data[k]  = words[k][i][WORD_W-1:0];
          direct_ctrl[k]  = words[k][i][WORD_W];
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

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task automatic reset_block(int unsigned cycles = 20);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    if (model.hold_at_release()) begin
      wait_held();
      run_chip();
    end else begin
      @(dp_released);
    end
    @(posedge clk);
  endtask

  // Straps change only in reset, and the caller's reset then goes on
  task automatic set_straps(int unsigned count, int unsigned index);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    chip_count = CHIP_COUNT_W'(count);
    chip_index = CHIP_INDEX_W'(index);
    model.set_straps(count, index);
  endtask

  // STATUS polled until the model has seen the datapath leave its reset or
  // flush with the links held
  task automatic wait_held(longint unsigned limit = 20000);
    logic [31:0] value;
    longint unsigned start;

    // Polls start once the registers are out of reset, to keep off the
    // transfer held over the register reset, and once the model has taken a
    // FLUSH write just made
    value = '0;
    repeat (4) @(posedge clk);
    start = cycle;
    while (model.in_reset || model.flush_pending) begin
      apb_read(REG_STATUS, value);
      if (cycle - start > limit) begin
        model.fail($sformatf("datapath not out of reset or flush after %0d cycles", limit));
        break;
      end
    end
    tb_check(model.chip_held && value[STATUS_HELD], $sformatf(
             "STATUS 0x%08h after the release, links not held", value));
  endtask

  task automatic run_chip(longint unsigned limit = 64);
    longint unsigned start;
    apb_write(REG_CTRL, 32'(1) << CTRL_RUN);
    start = cycle;
    while (!xoff_all(1'b0) && cycle - start < limit) @(posedge clk);
    tb_check(xoff_all(1'b0), $sformatf("XOFF still raised %0d cycles after RUN", limit));
  endtask

  // Flush with the barrier: held flushes end in STATUS
  task automatic flush_block(bit run = 1'b1);
    apb_write(REG_CTRL, 32'(1) << CTRL_FLUSH);
    if (model.hold_at_release(1'b1)) begin
      wait_held(200000);
      if (run) run_chip();
    end else begin
      @(flush_released);
    end
    @(posedge clk);
  endtask

  task automatic enable_nodes(int unsigned count, int unsigned credit = 3, int unsigned first = 0,
                              int unsigned weight = 1);
    for (int unsigned n = first; n < first + count && n < NODES; n++) begin
      apb_write(REG_NODE_CFG + 16'(4 * n), (32'd1 << 16) | (32'(weight) << 8) | 32'(credit));
    end
  endtask

  task automatic set_links(logic [LINKS-1:0] mask);
    apb_write(REG_LINK_EN, 32'(mask));
  endtask

  // Waits until every event has left and every decision is through
  task automatic drain(longint unsigned limit = 400000);
    longint unsigned start;
    wait_links();
    start = cycle;
    while (!(model.idle() && !model.holds_any() && model.dec_expect.size() == 0 &&
             u_farm.pending_count() == 0 && dec_in_tvalid !== 1'b1 && !rec_in_packet &&
             (mon_tvalid !== 1'b1 || u_mon_sink.ready_pct == 0))) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        model.fail($sformatf(
                   "drain: not quiet after %0d cycles (%0d events open, %0d decisions due, %0d answers pending)",
                   limit,
                   model.events.size(),
                   model.dec_expect.size(),
                   u_farm.pending_count()
                   ));
        break;
      end
    end
    repeat (64) @(posedge clk);
  endtask

  // Counters and datapath registers against the model, once quiet
  bit skip_counter[LINKS][LINK_COUNTERS];

  // FOREIGN is read by the tests of the chip split
  bit read_foreign = 1'b0;

  task automatic check_quiet_registers(bit all_nodes = 1'b1);
    logic [31:0] value;
    logic [31:0] want;
    logic [31:0] slack;
    string text;
    if (u_mon_sink.ready_pct > 0) begin
      while (mon_tvalid === 1'b1) @(posedge clk);
      model.mon_resolve(1'b1);
    end
    for (int k = 0; k < LINKS; k++) begin
      for (int c = 0; c < LINK_COUNTERS; c++) begin
        logic [15:0] addr;
        addr = REG_LINK_CNT + 16'(64 * k + 4 * c);
        if (skip_counter[k][c] || (c == LC_FOREIGN && !read_foreign)) continue;
        apb_read(addr, value);
        void'(model.predict_quiet(addr, want));
        slack = 32'(model.counter_slack(addr));
        text = $sformatf("link %0d counter %s reads %0d, model %0d", k, link_counter_name(c), value,
                         want);
        if (slack > 0) text = {text, $sformatf(" to %0d", want + slack)};
        tb_check(value >= want && value - want <= slack, text);
      end
    end
    // Open discards first, so that every counter after them is exact
    if (model.choices.size() > 0) begin
      logic [31:0] discards[4];
      apb_read(REG_BLOCK_CNT + 16'(4 * BC_DEC_UNKNOWN), discards[0]);
      apb_read(REG_BLOCK_CNT + 16'(4 * BC_DEC_STALE), discards[1]);
      apb_read(REG_BLOCK_CNT + 16'(4 * BC_DEC_DUPLICATE), discards[2]);
      apb_read(REG_BLOCK_CNT + 16'(4 * BC_DEC_WRONG_NODE), discards[3]);
      model.settle_by_counters(discards);
    end
    for (int c = 0; c < BLOCK_COUNTERS; c++) begin
      logic [15:0] addr;
      addr = REG_BLOCK_CNT + 16'(4 * c);
      apb_read(addr, value);
      void'(model.predict_quiet(addr, want));
      tb_check(value === want, $sformatf(
               "block counter %s reads %0d, model %0d", block_counter_name(c), value, want));
    end
    for (int i = 0; i < 3; i++) begin
      logic [15:0] addr;
      addr = (i == 0) ? REG_SLOTS_USED : (i == 1) ? REG_FREE_PAGES : REG_DEC_USED;
      apb_read(addr, value);
      void'(model.predict_quiet(addr, want));
      tb_check(value === want, $sformatf("register 0x%04h reads %0d, model %0d", addr, value, want
               ));
    end
    for (int n = 0; n < ((all_nodes || NODES < 32) ? NODES : 32); n++) begin
      logic [15:0] addr;
      addr = REG_NODE_STAT + 16'(4 * n);
      apb_read(addr, value);
      void'(model.predict_quiet(addr, want));
      tb_check(value[16:0] === want[16:0], $sformatf(
               "node %0d NODE_STAT reads 0x%08h, model 0x%08h", n, value, want));
    end
  endtask

  task automatic finish_test(string name);
`ifdef LRB_ROIB_R
    req_model.final_checks();
    $display("tb: %0d request cycles stalled", req_stalls);
`endif
    model.final_checks();
    $display("tb: %0d cycles, %0d records (%0d beats, %0d stalled cycles), %0d decisions in",
             cycle, model.emitted, rec_beats, rec_stalls, model.block_count[BC_DEC_IN]);
    $display("tb: longest APB wait %0d cycles, %0d flushes", apb_wait_max, flushes);
    $display(
        "tb: %0d discards open between two orders (%0d against a retry), %0d settled by the log, %0d by the counters, %0d forwards undone",
        model.choices_made, model.choices_retry, model.choices_by_log, model.choices_by_counters,
        model.forwards_undone);
    $display(
        "tb: %0d retry outcomes judged, %0d not judged, %0d records to nodes dead since their pick",
        model.views_judged, model.views_dropped, model.late_dead_records);
    $display("tb: %0d record nodes judged (%0d to the second node), %0d not judged",
             model.choices_judged, model.choices_second, model.choices_dropped);
    if (model.errors == 0) begin
      $display("LRB-TEST PASS %s checks=%0d", name, model.checks);
    end else begin
      $display("LRB-TEST FAIL %s errors=%0d checks=%0d", name, model.errors, model.checks);
    end
    $finish;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  `include "lrb_tb_tests.svh"
  `include "lrb_tb_robust.svh"
  `include "lrb_tb_corner_tests.svh"
  `include "lrb_tb_csr_tests.svh"
  `include "lrb_tb_hold_tests.svh"
  `include "lrb_tb_vote_tests.svh"
  `include "lrb_tb_sweep_tests.svh"
  `include "lrb_tb_logcode_tests.svh"
  `include "lrb_tb_logorder_tests.svh"
`ifdef LRB_ROIB_R
  `include "lrb_tb_req_tests.svh"
`endif
  `include "lrb_tb_fwd_tests.svh"
  `include "lrb_tb_regbound_tests.svh"
  `include "lrb_tb_decide_tests.svh"
  `include "lrb_tb_dispatch_tests.svh"
  `include "lrb_tb_chip_tests.svh"
  `include "lrb_tb_reset_tests.svh"
  `include "lrb_tb_xoff_tests.svh"
  `include "lrb_tb_order_tests.svh"
  `include "lrb_tb_seqfix_tests.svh"
  `include "lrb_tb_bound_tests.svh"
  `include "lrb_tb_timeout_tests.svh"
  `include "lrb_tb_behind_tests.svh"

  string test_name;
  longint unsigned max_cycles = 1_000_000;

  initial begin
    model = new(CFG, chip_count, chip_index);
    if (!$value$plusargs("test=%s", test_name)) begin
      if (!$value$plusargs("LRB_TEST=%s", test_name)) test_name = "top_single_event";
    end
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($test$plusargs("verbose")) model.verbose = 1'b1;
    $display("tb: test %s, %0d links, %0d slots, %0d pages, %0d handles, RoIB-%s", test_name,
             LINKS, CFG.slots, CFG.pages, CFG.handles, CFG.robreq ? "R" : "D");
`ifdef LRB_ROIB_R
    req_model = new(model, CFG);
    model.record_hook = req_model;
    if (is_xoff_test(test_name)) run_xoff_test(test_name);
    else if (is_order_test(test_name)) run_order_test(test_name);
    else if (is_req_test(test_name)) run_req_test(test_name);
    else if (is_regbound_test(test_name)) run_regbound_test(test_name);
    else if (is_csr_test(test_name)) run_csr_test(test_name);
    else if (is_corner_test(test_name)) run_corner_test(test_name);
    else if (is_hold_test(test_name)) run_hold_test(test_name);
    else if (is_fwd_test(test_name)) run_fwd_test(test_name);
    else if (is_chip_test(test_name)) run_chip_test(test_name);
    else if (is_reset_test(test_name)) run_reset_test(test_name);
    else if (is_seqfix_test(test_name)) run_seqfix_test(test_name);
    else if (is_bound_test(test_name)) run_bound_test(test_name);
    else if (is_timeout_test(test_name)) run_timeout_test(test_name);
    else if (is_behind_test(test_name)) run_behind_test(test_name);
    else run_test(test_name);
`else
    if (is_xoff_test(test_name)) run_xoff_test(test_name);
    else if (is_order_test(test_name)) run_order_test(test_name);
    else if (is_sweep_test(test_name)) run_sweep_test(test_name);
    else if (is_decide_test(test_name)) run_decide_test(test_name);
    else if (is_dispatch_test(test_name)) run_dispatch_test(test_name);
    else if (is_csr_test(test_name)) run_csr_test(test_name);
    else if (is_regbound_test(test_name)) run_regbound_test(test_name);
    else if (is_corner_test(test_name)) run_corner_test(test_name);
    else if (is_hold_test(test_name)) run_hold_test(test_name);
    else if (is_fwd_test(test_name)) run_fwd_test(test_name);
    else if (is_logcode_test(test_name)) run_logcode_test(test_name);
    else if (is_logorder_test(test_name)) run_logorder_test(test_name);
    else if (is_chip_test(test_name)) run_chip_test(test_name);
    else if (is_reset_test(test_name)) run_reset_test(test_name);
    else if (is_seqfix_test(test_name)) run_seqfix_test(test_name);
    else if (is_bound_test(test_name)) run_bound_test(test_name);
    else if (is_timeout_test(test_name)) run_timeout_test(test_name);
    else if (is_behind_test(test_name)) run_behind_test(test_name);
    else run_test(test_name);
`endif
    finish_test(test_name);
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cycle >= max_cycles) begin
        $fatal(1, "tb: watchdog, test %s still running after %0d cycles", test_name, cycle);
      end
    end
  end

endmodule

// ============================================================================
// lrb_sys_chip.sv
// One chip of the system testbench with its models
// ============================================================================

module lrb_sys_chip
  import lrb_pkg::*;
  import lrb_frag_pkg::*;
  import lrb_sys_pkg::*;
#(
    parameter cfg_t        CFG   = CFG_REDUCED,
    parameter int unsigned INDEX = 0
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [CHIP_COUNT_W-1:0]             chip_count_i,
    input  logic [CHIP_INDEX_W-1:0]             chip_index_i,
    input  logic [   CFG.links-1:0][WORD_W-1:0] link_data_i,
    input  logic [   CFG.links-1:0]             link_ctrl_i,
    input  logic [   CFG.links-1:0]             link_valid_i,
    output logic [   CFG.links-1:0]             link_xoff_o,
    output logic                                busy_o
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned NODES = CFG.nodes;

  lrb_sys_board                  board;
  lrb_sys_hook                   hook;

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic                          dec_in_tvalid;
  logic                          dec_in_tready;
  logic         [DEC_DATA_W-1:0] dec_in_tdata;
  logic                          dec_out_tvalid;
  logic                          dec_out_tready;
  logic         [DEC_DATA_W-1:0] dec_out_tdata;

  logic                          rec_tvalid;
  logic                          rec_tready;
  logic         [    BEAT_W-1:0] rec_tdata;
  logic         [    KEEP_W-1:0] rec_tkeep;
  logic                          rec_tlast;
  logic         [    NODE_W-1:0] rec_tdest;

  logic                          mon_tvalid;
  logic                          mon_tready;
  logic         [    BEAT_W-1:0] mon_tdata;
  logic         [    KEEP_W-1:0] mon_tkeep;
  logic                          mon_tlast;

  logic                          req_tvalid;
  logic                          req_tready;
  logic         [    BEAT_W-1:0] req_tdata;
  logic                          req_tlast;
  logic         [  SERVER_W-1:0] req_tdest;

  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic         [APB_ADDR_W-1:0] paddr;
  logic         [APB_DATA_W-1:0] pwdata;
  logic         [           3:0] pstrb;
  logic         [           2:0] pprot;
  logic         [APB_DATA_W-1:0] prdata;
  logic                          pready;
  logic                          pslverr;

  // ==========================================================================
  // Design
  // ==========================================================================

  lrb_top #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .chip_count_i    (chip_count_i),
      .chip_index_i    (chip_index_i),
      .link_data_i     (link_data_i),
      .link_ctrl_i     (link_ctrl_i),
      .link_valid_i    (link_valid_i),
      .link_xoff_o     (link_xoff_o),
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
      .busy_o          (busy_o),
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
  // Models
  // ==========================================================================

  lrb_apb_bfm u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .pstrb_o  (pstrb),
      .pprot_o  (pprot),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  lrb_axis_sink #(
      .DATA_W(BEAT_W),
      .DEST_W(NODE_W)
  ) u_rec_sink (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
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
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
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
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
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
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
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
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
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
  // Register access
  // ==========================================================================

  lrb_sys_apb_req apb_q[$];

  initial begin
    forever begin
      lrb_sys_apb_req req;
      while (apb_q.size() == 0) @(posedge clk_i);
      req = apb_q.pop_front();
      u_apb.transfer(req.write, req.addr, req.wdata, req.strb, req.rdata, req.err);
      req.done = 1'b1;
    end
  end

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  axis_packet_t packet;
  bit in_packet = 1'b0;
  bit in_reset = 1'b1;
  longint unsigned first_valid = 0;
  bit first_seen = 1'b0;
  longint unsigned reset_cycles = 0;
  longint unsigned held_cycles = 0;
  longint unsigned link_cycles = 0;
  longint unsigned xoff_link_cycles = 0;
  bit measuring = 1'b0;
  bit flush_active = 1'b0;
  bit flush_xoff_seen = 1'b0;
  bit dec_ready_low = 1'b0;
  bit dec_waiting = 1'b0;
  longint unsigned dec_presented = 0;

  rec_hdr0_t head;
  assign head = rec_hdr0_t'(rec_tdata[$bits(rec_hdr0_t)-1:0]);

  always @(posedge clk_i) begin
    if (board != null) begin
      if (rst_ni !== 1'b1) begin
        if (!in_reset) begin
          board.chip_disrupted(INDEX, 1'b0);
          if (hook != null) hook.pin_reset(board.now);
        end
        in_reset = 1'b1;
        flush_active = 1'b0;
        dec_waiting = 1'b0;
        dec_ready_low = 1'b1;
        in_packet = 1'b0;
        first_seen = 1'b0;
        packet.delete();
        reset_cycles++;
        if (reset_cycles > 2) begin
          board.check(
              link_xoff_o == '1 && busy_o === 1'b1 && rec_tvalid !== 1'b1 && dec_in_tready !== 1'b1,
              $sformatf("chip %0d: XOFF 0x%0h BUSY %0b in reset", INDEX, link_xoff_o, busy_o));
        end
      end else begin
        // TREADY of the decision input is low from a FLUSH write or the pin
        // reset until the datapath leaves its reset, and rises in the first
        // cycle after it. With the links held, no other port shows that edge.
        if (dec_in_tready !== 1'b1 && (in_reset || flush_active)) begin
          dec_ready_low = 1'b1;
        end else if (dec_in_tready === 1'b1 && dec_ready_low) begin
          dec_ready_low = 1'b0;
          if (hook != null) hook.datapath_running(board.now);
        end

        if (flush_active && link_xoff_o == '1) flush_xoff_seen = 1'b1;
        if ((in_reset || (flush_active && flush_xoff_seen)) && link_xoff_o == '0) begin
          if (hook != null) hook.released(board.now);
          in_reset = 1'b0;
          flush_active = 1'b0;
        end
        if (psel && penable && pready && pwrite && paddr == APB_ADDR_W'(SYS_REG_CTRL) &&
            pstrb[0] && pwdata[SYS_CTRL_FLUSH] && pslverr !== 1'b1 && !flush_active) begin
          board.chip_disrupted(INDEX, 1'b1);
          flush_active = 1'b1;
          flush_xoff_seen = 1'b0;
          dec_ready_low = 1'b0;
        end
        reset_cycles = 0;
        if (measuring) begin
          link_cycles += LINKS;
          xoff_link_cycles += $countones(link_xoff_o);
        end
        if (hook != null) begin
          for (int k = 0; k < LINKS; k++) begin
            if (link_valid_i[k] === 1'b1)
              hook.link_word(k, link_data_i[k], link_ctrl_i[k], board.now);
          end
          if (psel && penable && pready) begin
            hook.apb_access(pwrite, paddr, pwdata, pstrb, prdata, pslverr === 1'b1, board.now);
          end
          if (dec_in_tvalid && dec_in_tready) hook.decision_in(dec_in_tdata, board.now);
          hook.monitor_ready(u_mon_sink.ready_pct, board.now);

          // Stalls and moves of the outputs can hide a pick from the model
          if (rec_tvalid === 1'b1 && rec_tready !== 1'b1) begin
            hook.stream_stalled(board.now);
          end else if (rec_tvalid === 1'b1 && (in_packet || head.kind != KIND_NOTICE)) begin
            hook.stream_moved(board.now);
          end
          if (dec_out_tvalid === 1'b1 && dec_out_tready !== 1'b1) hook.decision_held(board.now);
          if (link_xoff_o != '0) hook.xoff(board.now);
          if (board.now % 8 == 0) hook.tick(board.now);
        end

        if (rec_tvalid === 1'b1 && !in_packet && !first_seen) begin
          first_valid = board.now;
          first_seen  = 1'b1;
        end
        if (rec_tvalid === 1'b1 && rec_tready === 1'b1) begin
          axis_beat_t beat;
          beat.tdata = rec_tdata;
          beat.tkeep = rec_tkeep;
          beat.tlast = rec_tlast;
          beat.tdest = rec_tdest;
          beat.cycle = board.now;
          if (packet.size() == 0 && hook != null) hook.record_start(beat, board.now);
          packet.push_back(beat);
          in_packet = !rec_tlast;
          if (rec_tlast) begin
            board.record_seen(INDEX, packet, first_valid);
            if (hook != null) hook.record(packet, board.now);
            packet.delete();
            first_seen = 1'b0;
          end else if (packet.size() > 300) begin
            board.fail($sformatf("chip %0d: record of more than 300 beats", INDEX));
            packet.delete();
          end
        end

        if (dec_out_tvalid === 1'b1 && !dec_waiting) dec_presented = board.now;
        dec_waiting = dec_out_tvalid === 1'b1 && dec_out_tready !== 1'b1;
        if (dec_out_tvalid === 1'b1 && dec_out_tready === 1'b1) begin
          board.decision_seen(INDEX, dec_out_tdata, dec_presented);
          if (hook != null) hook.decision_out(dec_out_tdata, board.now);
        end

        // The selector copies nothing and RoIB-D sends no request
        if (mon_tvalid === 1'b1 || req_tvalid === 1'b1) begin
          board.fail($sformatf("chip %0d: monitor or request stream presented a beat", INDEX));
        end
      end
    end
  end

endmodule

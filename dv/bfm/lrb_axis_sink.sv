// ============================================================================
// lrb_axis_sink.sv
// AXI4-Stream receiver with backpressure and protocol checks
// ============================================================================

module lrb_axis_sink
  import lrb_pkg::*;
  import lrb_frag_pkg::*;
#(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned DEST_W = 8
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                tvalid_i,
    output logic                tready_o,
    input  logic [  DATA_W-1:0] tdata_i,
    input  logic [DATA_W/8-1:0] tkeep_i,
    input  logic                tlast_i,
    input  logic [  DEST_W-1:0] tdest_i
);

  // ==========================================================================
  // Settings and capture
  // ==========================================================================

  int unsigned ready_pct = 100;
  bit capture = 1'b1;
  bit check_reset_idle = 1'b1;

  axis_beat_t beat_q[$];
  int unsigned packets = 0;
  int unsigned queued_packets = 0;
  longint unsigned beats = 0;
  longint unsigned cycles = 0;
  longint unsigned stall_cycles = 0;
  longint unsigned reset_valid_cycles = 0;

  logic in_packet = 1'b0;
  logic [DEST_W-1:0] packet_dest = '0;

  initial tready_o = 1'b0;

  always @(posedge clk_i) begin
    tready_o <= ($urandom_range(99) < ready_pct);
    if (!rst_ni) begin
      in_packet <= 1'b0;
      if (tvalid_i !== 1'b0 && check_reset_idle && cycles > 0) begin
        reset_valid_cycles <= reset_valid_cycles + 1;
        $error("lrb_axis_sink %m: TVALID not low in reset");
      end
    end else begin
      cycles <= cycles + 1;
      if (tvalid_i === 1'b1 && tready_o === 1'b1) begin
        axis_beat_t beat;
        beat.tdata = BEAT_W'(tdata_i);
        beat.tkeep = KEEP_W'(tkeep_i);
        beat.tlast = tlast_i;
        beat.tdest = NODE_W'(tdest_i);
        beat.cycle = cycles;
        beats <= beats + 1;
        if (capture) begin
          beat_q.push_back(beat);
          if (tlast_i) queued_packets++;
        end
        if (tlast_i) packets <= packets + 1;
        in_packet   <= !tlast_i;
        packet_dest <= tdest_i;
      end else if (tvalid_i === 1'b1) begin
        stall_cycles <= stall_cycles + 1;
      end
    end
  end

  // Waits for a whole packet at the head of the capture queue
  task automatic get_packet(output axis_packet_t packet);
    packet.delete();
    wait (queued_packets > 0);
    queued_packets--;
    forever begin
      axis_beat_t beat;
      beat = beat_q.pop_front();
      packet.push_back(beat);
      if (beat.tlast) break;
    end
  endtask

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    if (DATA_W > BEAT_W || DEST_W > NODE_W) begin
      $fatal(1, "lrb_axis_sink: stream wider than the captured beat");
    end
  end

  valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tvalid_i));

  payload_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i |-> !$isunknown(
      {tdata_i, tkeep_i, tlast_i, tdest_i}
  ));

  valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_o |=> tvalid_i)
  else $error("lrb_axis_sink %m: TVALID dropped before TREADY");

  payload_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_o |=> $stable(
      {tdata_i, tkeep_i, tlast_i, tdest_i}
  ))
  else $error("lrb_axis_sink %m: payload changed while stalled");

  dest_constant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_packet && tvalid_i |-> tdest_i == packet_dest)
  else $error("lrb_axis_sink %m: TDEST changed inside a packet");
`endif

endmodule

// ============================================================================
// lrb_page_read.sv
// Page chain reader
// ============================================================================

module lrb_page_read
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type cmd_t = lrb_pkg::rd_cmd_t,
    parameter type beat_t = lrb_pkg::rd_beat_t,
    localparam int unsigned IndexW = (CFG.pages > 1) ? $clog2(CFG.pages) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    input  logic cmd_valid_i,
    output logic cmd_ready_o,
    input  cmd_t cmd_i,

    output logic  beat_valid_o,
    input  logic  beat_ready_i,
    output beat_t beat_o,

    // Bank reads, one bank per cycle
    output logic [BEATS_PER_PAGE-1:0]             bank_re_o,
    output logic [        IndexW-1:0]             bank_raddr_o,
    input  logic [BEATS_PER_PAGE-1:0][BEAT_W-1:0] bank_rdata_i,

    // Next-pointer reads, ahead of the end of each page
    output logic              next_re_o,
    output logic [IndexW-1:0] next_raddr_o,
    input  logic [IndexW-1:0] next_rdata_i,

    // Page read out and returned to the free list
    output logic              free_o,
    output logic [IndexW-1:0] free_page_o
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OffsetW = $clog2(BEATS_PER_PAGE);
  localparam logic [OffsetW-1:0] LastOffset = OffsetW'(BEATS_PER_PAGE - 1);

  // ==========================================================================
  // Command state
  // ==========================================================================

  logic                    busy_q;
  logic [      IndexW-1:0] page_q;
  logic [FRAG_BEATS_W-1:0] beat_q;
  logic [FRAG_BEATS_W-1:0] beats_q;
  logic [      IndexW-1:0] next_q;
  logic                    next_arrive_q;

  logic                    issue;
  logic                    last;
  logic                    page_end;
  logic [     OffsetW-1:0] offset;
  logic                    room;
  logic                    need_next;
  logic [      IndexW-1:0] next_page;
  logic [   OutCountW-1:0] out_count;
  logic                    read_q;
  logic                    last_q;
  logic [     OffsetW-1:0] bank_q;

  assign offset = beat_q[OffsetW-1:0];
  assign last = (beat_q + 1'b1 == beats_q);
  assign page_end = (offset == LastOffset) || last;

  // The next pointer is read with the first beat of a page, three beats
  // before it is needed.
  assign need_next = (offset == '0) && (beat_q + FRAG_BEATS_W'(BEATS_PER_PAGE) < beats_q);
  assign next_page = next_arrive_q ? next_rdata_i : next_q;

  // Reads are issued only with room for their beat in the output FIFO.
  assign room = (32'(out_count) + 32'(read_q)) < OutDepth;
  assign issue = busy_q && room;

  assign cmd_ready_o = active_i && (!busy_q || (issue && last));

  assign bank_raddr_o = page_q;
  always_comb begin
    bank_re_o = '0;
    bank_re_o[offset] = issue;
  end

  assign next_re_o = issue && need_next;
  assign next_raddr_o = page_q;

  assign free_o = issue && page_end;
  assign free_page_o = page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= 1'b0;
      next_arrive_q <= 1'b0;
      read_q        <= 1'b0;
    end else begin
      next_arrive_q <= next_re_o;
      if (issue && last) begin
        busy_q <= 1'b0;
      end
      if (cmd_valid_i && cmd_ready_o) begin
        busy_q <= (cmd_i.beats != '0);
      end
      read_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (next_arrive_q) begin
      next_q <= next_rdata_i;
    end
    if (issue) begin
      beat_q <= beat_q + 1'b1;
      if (offset == LastOffset) begin
        page_q <= next_page;
      end
    end
    if (cmd_valid_i && cmd_ready_o) begin
      page_q  <= cmd_i.head[IndexW-1:0];
      beat_q  <= '0;
      beats_q <= cmd_i.beats;
    end
    if (issue) begin
      last_q <= last;
      bank_q <= offset;
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  beat_t out_beat;
  logic  out_push_ready;

  always_comb begin
    out_beat      = '0;
    out_beat.data = bank_rdata_i[bank_q];
    out_beat.last = last_q;
  end

  lrb_fifo #(
      .DEPTH (OutDepth),
      .data_t(beat_t)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(read_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_beat),
      .pop_valid_o (beat_valid_o),
      .pop_ready_i (beat_ready_i),
      .pop_data_o  (beat_o),
      .count_o     (out_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> out_push_ready)
  else $error("lrb_page_read: beat arrived with the output FIFO full");

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_o
  ))
  else $error("lrb_page_read: beat withdrawn or changed before ready");

  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("lrb_page_read: command withdrawn or changed before ready");

  a_cmd_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i |-> 32'(cmd_i.beats) <= FRAG_MAX_STORED / WORDS_PER_BEAT + 1)
  else $error("lrb_page_read: command of %0d beats", cmd_i.beats);

  // The next pointer of a page is read with its first beat, so it is always
  // back before the page's last beat and never needs a stall.
  logic next_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
    end else if (next_arrive_q) begin
      next_valid_q <= 1'b1;
    end else if ((issue && offset == LastOffset) || (cmd_valid_i && cmd_ready_o)) begin
      next_valid_q <= 1'b0;
    end
  end

  a_next_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && offset == LastOffset && !last |-> next_arrive_q || next_valid_q)
  else $error("lrb_page_read: next pointer late at a page end");

  a_beat_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q |-> beat_q < beats_q)
  else $error("lrb_page_read: beat %0d past the command length %0d", beat_q, beats_q);
`endif

endmodule

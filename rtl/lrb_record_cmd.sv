// ============================================================================
// lrb_record_cmd.sv
// Page read commands and fragment queue
// ============================================================================

module lrb_record_cmd
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned POS_W = 7,
    parameter type desc_t = lrb_pkg::desc_t,
    parameter type cmd_t = lrb_pkg::rd_cmd_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Record whose descriptors are read
    input  logic                  active_i,
    input  logic  [CFG.links-1:0] left_i,
    input  desc_t [CFG.links-1:0] desc_i,
    output logic  [    TAG_W-1:0] job_o,
    output logic                  load_o,
    output logic  [CFG.links-1:0] left_o,
    output logic                  done_o,

    // Page reads
    output logic rd_cmd_valid_o,
    input  logic rd_cmd_ready_i,
    output cmd_t rd_cmd_o,

    // Fragments in read order
    output logic                    frag_valid_o,
    input  logic                    frag_pop_i,
    output logic [      LINK_W-1:0] frag_link_o,
    output logic [FRAG_BEATS_W-1:0] frag_beats_o,
    output logic [             2:0] frag_last_words_o,
    output logic [       POS_W-1:0] frag_roi_lo_o,
    output logic [       POS_W-1:0] frag_roi_hi_o,
    output logic                    frag_last_o
);

  localparam int unsigned LINKS = CFG.links;

  typedef struct packed {
    logic [LINK_W-1:0]       link;
    logic [FRAG_BEATS_W-1:0] beats;
    logic [2:0]              last_words;
    logic [POS_W-1:0]        roi_lo;
    logic [POS_W-1:0]        roi_hi;
    logic                    last_frag;
  } frag_t;

  // ==========================================================================
  // Command issue
  // ==========================================================================

  logic               cmd_valid_q;
  cmd_t               cmd_q;
  logic  [ TAG_W-1:0] cmd_job_q;
  logic               cmd_load;
  logic               cmd_skip;
  logic               cmd_done;
  logic  [ LINKS-1:0] cmd_pick;
  logic  [ LINKS-1:0] cmd_left_next;
  logic  [LINK_W-1:0] cmd_link;
  desc_t              cmd_desc;
  frag_t              cmd_frag;
  logic               frag_push_ready;
  logic  [       7:0] data_words;

  // A record without fragment beats passes the issuer in one cycle.
  assign cmd_pick = left_i & (~left_i + 1'b1);
  assign cmd_left_next = left_i & ~cmd_pick;
  assign cmd_skip = active_i && (left_i == '0);
  assign cmd_load = active_i && (left_i != '0) && (!cmd_valid_q || rd_cmd_ready_i) &&
      frag_push_ready;
  assign cmd_done = cmd_skip || (cmd_load && (cmd_left_next == '0));

  assign job_o = cmd_job_q;
  assign load_o = cmd_load;
  assign left_o = cmd_left_next;
  assign done_o = cmd_done;

  always_comb begin
    cmd_link = '0;
    cmd_desc = '0;
    for (int k = 0; k < int'(LINKS); k++) begin
      cmd_link |= LINK_W'(k) & {LINK_W{cmd_pick[k]}};
      cmd_desc |= desc_i[k] & {$bits(desc_t) {cmd_pick[k]}};
    end
  end

  // RoI data words sit at stored positions 8 to 8+D-1 when data come first,
  // otherwise just after the status words. A damaged fragment can leave D
  // zero or negative, and then it has no RoI word.
  assign data_words = 8'(cmd_desc.words) - 8'(FRAG_HDR_WORDS + FRAG_TRL_WORDS) -
      8'(cmd_desc.status_count);

  always_comb begin
    cmd_frag            = '0;
    cmd_frag.link       = cmd_link;
    cmd_frag.beats      = FRAG_BEATS_W'((7'(cmd_desc.words) + 7'd3) >> 2);
    cmd_frag.last_words = (cmd_desc.words[1:0] == 2'b00) ? 3'd4 : {1'b0, cmd_desc.words[1:0]};
    cmd_frag.last_frag  = (cmd_left_next == '0);
    if (!data_words[7] && (data_words != '0)) begin
      cmd_frag.roi_lo = cmd_desc.data_first ? POS_W'(FRAG_HDR_WORDS) :
          POS_W'(FRAG_HDR_WORDS) + POS_W'(cmd_desc.status_count);
      cmd_frag.roi_hi = cmd_frag.roi_lo + POS_W'(data_words);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_job_q   <= '0;
    end else begin
      if (cmd_load) begin
        cmd_valid_q <= 1'b1;
      end else if (rd_cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (cmd_done) begin
        cmd_job_q <= cmd_job_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_load) begin
      cmd_q       <= '0;
      cmd_q.head  <= cmd_desc.head;
      cmd_q.beats <= cmd_frag.beats;
    end
  end

  assign rd_cmd_valid_o = cmd_valid_q;
  assign rd_cmd_o       = cmd_q;

  // ==========================================================================
  // Fragment queue
  // ==========================================================================

  // One entry per command in flight
  frag_t                         frag;
  logic  [$clog2(DEPTH + 1)-1:0] frag_count;

  lrb_fifo #(
      .DEPTH (DEPTH),
      .data_t(frag_t)
  ) u_frag_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_load),
      .push_ready_o(frag_push_ready),
      .push_data_i (cmd_frag),
      .pop_valid_o (frag_valid_o),
      .pop_ready_i (frag_pop_i),
      .pop_data_o  (frag),
      .count_o     (frag_count)
  );

  assign frag_link_o       = frag.link;
  assign frag_beats_o      = frag.beats;
  assign frag_last_words_o = frag.last_words;
  assign frag_roi_lo_o     = frag.roi_lo;
  assign frag_roi_hi_o     = frag.roi_hi;
  assign frag_last_o       = frag.last_frag;

  /* verilator lint_off UNUSED */
  // The queue fill is not needed
  logic unused;
  assign unused = ^frag_count;
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_cmd_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rd_cmd_valid_o && !rd_cmd_ready_i) |=> (rd_cmd_valid_o && $stable(
      rd_cmd_o
  )))
  else $error("lrb_record_cmd: page read command changed before it was taken");

`endif

endmodule

// ============================================================================
// lrb_record_mon.sv
// Monitor selector, prescale and copy FIFO
// ============================================================================

module lrb_record_mon
  import lrb_pkg::*;
#(
    parameter int unsigned DEPTH = 512
) (
    input logic clk_i,
    input logic rst_ni,

    input mon_sel_t mon_sel_i,
    input logic     quiesce_i,

    // Record starting, with its header beat 0
    input  logic                   start_i,
    input  logic [    TTYPE_W-1:0] ttype_i,
    input  logic                   err_i,
    input  logic [REC_BEATS_W-1:0] beats_i,
    output logic                   copy_o,
    output logic                   skip_o,

    // Beats pushed to the record stream
    input logic                      beat_valid_i,
    input logic                      beat_record_i,
    input logic [        BEAT_W-1:0] beat_data_i,
    input logic [WORDS_PER_BEAT-1:0] beat_keep_i,
    input logic                      beat_last_i,

    input  logic idle_i,
    output logic quiet_o,

    // Monitor stream
    output logic              mon_tvalid_o,
    input  logic              mon_tready_i,
    output logic [BEAT_W-1:0] mon_tdata_o,
    output logic [KEEP_W-1:0] mon_tkeep_o,
    output logic              mon_tlast_o
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [BEAT_W-1:0]         data;
    logic [WORDS_PER_BEAT-1:0] keep;
    logic                      last;
  } mon_beat_t;

  // ==========================================================================
  // Selection and space
  // ==========================================================================

  logic              match;
  logic              select;
  logic              room;
  logic              take;
  logic              skip;
  logic              copy_q;
  logic [CountW-1:0] free_q;
  logic [      15:0] prescale_count;
  logic [      15:0] prescale_count_q;
  logic              fire;

  // Selection, decided with the header beat
  assign match = mon_sel_i.enable &&
      ((((ttype_i ^ mon_sel_i.ttype_value) & mon_sel_i.ttype_mask) == '0) ||
       (mon_sel_i.errors && err_i));
  assign prescale_count = mon_sel_i.restart ? '0 : prescale_count_q;
  assign select = match && (prescale_count == '0);
  assign room = (CountW'(beats_i) <= free_q);
  assign take = start_i && select && room;
  assign skip = start_i && select && !room;

  assign copy_o = take;
  assign skip_o = skip;

  // Space is reserved for the whole record when the copy is taken, so every
  // later push finds room and the record stream never waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= '0;
      free_q           <= CountW'(DEPTH);
      copy_q           <= 1'b0;
    end else begin
      if (start_i && match) begin
        prescale_count_q <= ((prescale_count + 1'b1) >= mon_sel_i.prescale) ? '0 :
            prescale_count + 1'b1;
      end else begin
        prescale_count_q <= prescale_count;
      end
      free_q <= free_q - (take ? CountW'(beats_i) : '0) + CountW'(fire);
      if (take) begin
        copy_q <= 1'b1;
      end else if (beat_valid_i && beat_last_i) begin
        copy_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Copy FIFO
  // ==========================================================================

  logic                   push;
  logic                   push_ready;
  mon_beat_t              push_beat;
  logic                   head_valid;
  mon_beat_t              head;
  logic      [CountW-1:0] count;
  logic                   open_q;

  assign push = take || (copy_q && beat_valid_i);
  assign push_beat.data = beat_data_i;
  assign push_beat.keep = beat_keep_i;
  assign push_beat.last = beat_last_i;

  lrb_fifo #(
      .DEPTH (DEPTH),
      .data_t(mon_beat_t)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_beat),
      .pop_valid_o (head_valid),
      .pop_ready_i (fire),
      .pop_data_o  (head),
      .count_o     (count)
  );

  // A copy counts as started once its first beat is presented. Under
  // quiesce no copy starts, and one already started runs to TLAST.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (fire) begin
      open_q <= !head.last;
    end else if (mon_tvalid_o) begin
      open_q <= 1'b1;
    end
  end

  assign mon_tvalid_o = head_valid && (open_q || !quiesce_i);
  assign fire         = mon_tvalid_o && mon_tready_i;
  assign mon_tdata_o  = head.data;
  assign mon_tlast_o  = head.last;

  always_comb begin
    for (int i = 0; i < int'(WORDS_PER_BEAT); i++) begin
      mon_tkeep_o[4*i+:4] = {4{head.keep[i]}};
    end
  end

  // With the record builder idle, an open copy has all its beats queued and
  // holds TVALID, so the monitor stream needs no term of its own.
  assign quiet_o = idle_i && !mon_tvalid_o;

  /* verilator lint_off UNUSED */
  // The record flag and the FIFO fill are only checked
  logic unused;
  assign unused = beat_record_i ^ push_ready ^ (^count);
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_mon_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mon_tvalid_o && !mon_tready_i) |=> (mon_tvalid_o && $stable(
      mon_tdata_o
  ) && $stable(
      mon_tkeep_o
  ) && $stable(
      mon_tlast_o
  )))
  else $error("lrb_record_mon: monitor beat changed before TREADY");

  // Monitor space and packet length
  logic                        in_copy_q;
  logic      [REC_BEATS_W-1:0] left_q;
  logic      [REC_BEATS_W-1:0] copy_beats_q;
  logic      [REC_BEATS_W-1:0] copy_length_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the length of a copy's first beat is checked
  rec_hdr0_t                   head_hdr0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign head_hdr0 = rec_hdr0_t'(mon_tdata_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_copy_q <= 1'b0;
      left_q <= '0;
      copy_beats_q <= '0;
      copy_length_q <= '0;
    end else begin
      if (take) begin
        left_q <= beats_i - 1'b1;
      end else if (push) begin
        left_q <= left_q - 1'b1;
      end
      if (fire) begin
        in_copy_q <= !mon_tlast_o;
        if (!in_copy_q) begin
          copy_length_q <= head_hdr0.beats;
          copy_beats_q  <= REC_BEATS_W'(1);
        end else begin
          copy_beats_q <= copy_beats_q + 1'b1;
        end
      end
    end
  end

  a_mon_space :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (32'(free_q) + 32'(count) + 32'(left_q) == DEPTH))
  else $error("lrb_record_mon: monitor space lost");

  a_mon_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> push_ready)
  else $error("lrb_record_mon: monitor copy would stall the record stream");

  // The record stream FIFO checks that its own push finds room
  a_mon_from_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> (beat_valid_i && beat_record_i))
  else $error("lrb_record_mon: monitor beat without a record beat");

  a_mon_copy_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (push && !take) |-> (push_beat.last == (left_q == REC_BEATS_W'(1))))
  else $error("lrb_record_mon: monitor copy length disagrees with the record");

  a_mon_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fire && mon_tlast_o && in_copy_q) |-> (copy_beats_q + 1'b1 == copy_length_q))
  else $error("lrb_record_mon: monitor TLAST disagrees with the record length");

  a_mon_quiet_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiet_o |-> !open_q)
  else $error("lrb_record_mon: quiet with a monitor copy open");

  a_mon_one_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take && skip))
  else $error("lrb_record_mon: record both copied and skipped");
`endif

endmodule

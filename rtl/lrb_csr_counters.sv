// ============================================================================
// lrb_csr_counters.sv
// Per-link and block event counters
// ============================================================================

module lrb_csr_counters
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
) (
    input logic clk_i,
    input logic rst_ni,

    input rx_evt_t       [CFG.links-1:0] rx_evt_i,
    input asm_evt_t      [CFG.links-1:0] asm_evt_i,
    input rec_evt_t                      rec_evt_i,
    input rec_link_evt_t [CFG.links-1:0] rec_link_evt_i,
    input dec_evt_t                      dec_evt_i,

    // Read port, data one cycle after the selects
    input  logic [    LINK_W-1:0] link_sel_i,
    input  logic [           3:0] count_sel_i,
    output logic [APB_DATA_W-1:0] link_rdata_o,
    output logic [APB_DATA_W-1:0] block_rdata_o
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned LinkCounters = 13;
  localparam int unsigned BlockCounters = 13;
  localparam int unsigned CountW = 32;
  localparam int unsigned HalfW = CountW / 2;
  localparam logic [HalfW-1:0] LowNearMax = {{(HalfW - 1) {1'b1}}, 1'b0};

  // Link counter index
  localparam int unsigned LC_FRAGS = 0;
  localparam int unsigned LC_GARBAGE = 1;
  localparam int unsigned LC_SHORT = 2;
  localparam int unsigned LC_IDTE = 3;
  localparam int unsigned LC_DOFL = 4;
  localparam int unsigned LC_DUP = 5;
  localparam int unsigned LC_LATE = 6;
  localparam int unsigned LC_EVMM = 7;
  localparam int unsigned LC_BCMM = 8;
  localparam int unsigned LC_MISSING = 9;
  localparam int unsigned LC_WINDOW = 10;
  localparam int unsigned LC_FIFO_OVF = 11;
  localparam int unsigned LC_FOREIGN = 12;

  // Block counter index
  localparam int unsigned BC_RECORDS = 0;
  localparam int unsigned BC_TOUT_RECORDS = 1;
  localparam int unsigned BC_NOTICES = 2;
  localparam int unsigned BC_DEC_IN = 3;
  localparam int unsigned BC_DEC_FORWARDED = 4;
  localparam int unsigned BC_DEC_FORCED = 5;
  localparam int unsigned BC_DEC_REASSIGNED = 6;
  localparam int unsigned BC_DEC_UNKNOWN = 7;
  localparam int unsigned BC_DEC_STALE = 8;
  localparam int unsigned BC_DEC_DUPLICATE = 9;
  localparam int unsigned BC_DEC_WRONG_NODE = 10;
  localparam int unsigned BC_MON_COPIES = 11;
  localparam int unsigned BC_MON_SKIPS = 12;

  logic [        LINKS-1:0][LinkCounters-1:0] link_inc_q;
  logic [BlockCounters-1:0]                   block_inc_q;

  logic [       CountW-1:0]                   link_count_q  [        LINKS] [LinkCounters];
  logic [       CountW-1:0]                   block_count_q [BlockCounters];

  logic [   APB_DATA_W-1:0]                   link_rdata_q;
  logic [   APB_DATA_W-1:0]                   block_rdata_q;

  // --------------------------------------------------------------------------
  // Event registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_inc_q  <= '0;
      block_inc_q <= '0;
    end else begin
      for (int k = 0; k < int'(LINKS); k++) begin
        link_inc_q[k][LC_FRAGS]    <= asm_evt_i[k].frag;
        link_inc_q[k][LC_GARBAGE]  <= rx_evt_i[k].garbage;
        link_inc_q[k][LC_SHORT]    <= rx_evt_i[k].short_drop;
        link_inc_q[k][LC_IDTE]     <= asm_evt_i[k].idte;
        link_inc_q[k][LC_DOFL]     <= asm_evt_i[k].dofl;
        link_inc_q[k][LC_DUP]      <= asm_evt_i[k].dup;
        link_inc_q[k][LC_LATE]     <= asm_evt_i[k].late;
        link_inc_q[k][LC_EVMM]     <= asm_evt_i[k].evmm;
        link_inc_q[k][LC_BCMM]     <= rec_link_evt_i[k].bcmm;
        link_inc_q[k][LC_MISSING]  <= rec_link_evt_i[k].missing;
        link_inc_q[k][LC_WINDOW]   <= asm_evt_i[k].window_drop;
        link_inc_q[k][LC_FIFO_OVF] <= rx_evt_i[k].fifo_ovf;
        link_inc_q[k][LC_FOREIGN]  <= asm_evt_i[k].foreign;
      end
      block_inc_q[BC_RECORDS]        <= rec_evt_i.record;
      block_inc_q[BC_TOUT_RECORDS]   <= rec_evt_i.tout;
      block_inc_q[BC_NOTICES]        <= rec_evt_i.notice;
      block_inc_q[BC_DEC_IN]         <= dec_evt_i.dec_in;
      block_inc_q[BC_DEC_FORWARDED]  <= dec_evt_i.forwarded;
      block_inc_q[BC_DEC_FORCED]     <= dec_evt_i.forced;
      block_inc_q[BC_DEC_REASSIGNED] <= dec_evt_i.reassigned;
      block_inc_q[BC_DEC_UNKNOWN]    <= dec_evt_i.unknown;
      block_inc_q[BC_DEC_STALE]      <= dec_evt_i.stale;
      block_inc_q[BC_DEC_DUPLICATE]  <= dec_evt_i.duplicate;
      block_inc_q[BC_DEC_WRONG_NODE] <= dec_evt_i.wrong_node;
      block_inc_q[BC_MON_COPIES]     <= rec_evt_i.mon_copy;
      block_inc_q[BC_MON_SKIPS]      <= rec_evt_i.mon_skip;
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // Each counter increments its halves separately. The upper half steps on
  // a registered flag that the lower half is all ones, so no 32-bit carry
  // chain sits between two flops.
  logic [        LINKS-1:0][LinkCounters-1:0] link_low_max_q;
  logic [BlockCounters-1:0]                   block_low_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < int'(LINKS); k++) begin
        for (int c = 0; c < int'(LinkCounters); c++) begin
          link_count_q[k][c] <= '0;
        end
      end
      for (int c = 0; c < int'(BlockCounters); c++) begin
        block_count_q[c] <= '0;
      end
      link_low_max_q  <= '0;
      block_low_max_q <= '0;
    end else begin
      for (int k = 0; k < int'(LINKS); k++) begin
        for (int c = 0; c < int'(LinkCounters); c++) begin
          if (link_inc_q[k][c]) begin
            link_count_q[k][c][HalfW-1:0] <= link_count_q[k][c][HalfW-1:0] + 1'b1;
            link_low_max_q[k][c] <= (link_count_q[k][c][HalfW-1:0] == LowNearMax);
            if (link_low_max_q[k][c]) begin
              link_count_q[k][c][CountW-1:HalfW] <= link_count_q[k][c][CountW-1:HalfW] + 1'b1;
            end
          end
        end
      end
      for (int c = 0; c < int'(BlockCounters); c++) begin
        if (block_inc_q[c]) begin
          block_count_q[c][HalfW-1:0] <= block_count_q[c][HalfW-1:0] + 1'b1;
          block_low_max_q[c] <= (block_count_q[c][HalfW-1:0] == LowNearMax);
          if (block_low_max_q[c]) begin
            block_count_q[c][CountW-1:HalfW] <= block_count_q[c][CountW-1:HalfW] + 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------

  // The selects are decoded one-hot and the counters OR-ed, so the mux is a
  // balanced tree rather than a priority chain.
  logic [APB_DATA_W-1:0] link_rdata_d;
  logic [APB_DATA_W-1:0] block_rdata_d;

  always_comb begin
    link_rdata_d  = '0;
    block_rdata_d = '0;
    for (int k = 0; k < int'(LINKS); k++) begin
      for (int c = 0; c < int'(LinkCounters); c++) begin
        link_rdata_d |= link_count_q[k][c] & {CountW{(32'(link_sel_i) == k) && (32'(count_sel_i) == c)}};
      end
    end
    for (int c = 0; c < int'(BlockCounters); c++) begin
      block_rdata_d |= block_count_q[c] & {CountW{32'(count_sel_i) == c}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_rdata_q  <= '0;
      block_rdata_q <= '0;
    end else begin
      link_rdata_q  <= link_rdata_d;
      block_rdata_q <= block_rdata_d;
    end
  end

  assign link_rdata_o  = link_rdata_q;
  assign block_rdata_o = block_rdata_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [CountW-1:0] records_count;
  assign records_count = block_count_q[BC_RECORDS];

  a_records_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_inc_q[BC_RECORDS] |=> (records_count == $past(
      records_count
  ) + 1'b1))
  else $error("lrb_csr_counters: record counter missed an event");

  a_tout_is_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_evt_i.tout |-> rec_evt_i.record)
  else $error("lrb_csr_counters: timed-out record event without a record");
`endif

endmodule

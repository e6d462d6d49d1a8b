// ============================================================================
// lrb_errlog.sv
// Error log FIFO fed by the unit reports
// ============================================================================

module lrb_errlog
  import lrb_pkg::*;
#(
    parameter cfg_t        CFG         = CFG_FULL,
    parameter int unsigned DEPTH       = 256,
    parameter type         rx_rpt_t    = lrb_pkg::rx_rpt_t,
    parameter type         asm_rpt_t   = lrb_pkg::asm_rpt_t,
    parameter type         rec_rpt_t   = lrb_pkg::rec_rpt_t,
    parameter type         dec_rpt_t   = lrb_pkg::dec_rpt_t,
    parameter type         node_dead_t = lrb_pkg::node_dead_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Reports
    input rx_rpt_t    [CFG.links-1:0] rx_rpt_i,
    input asm_rpt_t                   asm_rpt_i,
    input rec_rpt_t                   rec_rpt_i,
    input dec_rpt_t                   dec_rpt_i,
    input node_dead_t                 dead_i,

    // Register words, a write pulse for every completed write
    input  logic [           2:0] sel_i,
    input  logic                  write_i,
    output logic [APB_DATA_W-1:0] rdata_o
);

  localparam int unsigned LINKS = CFG.links;
  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned SrcAsm = MAX_LINKS;
  localparam int unsigned SrcRec = MAX_LINKS + 1;
  localparam int unsigned SrcDec = MAX_LINKS + 2;
  localparam int unsigned SrcDead = MAX_LINKS + 3;
  localparam int unsigned Sources = MAX_LINKS + 4;
  localparam int unsigned SrcW = $clog2(Sources);
  localparam int unsigned CodeBits = 15;
  localparam int unsigned CodeW = 8;
  localparam int unsigned DetailW = 16;
  localparam int unsigned TimeW = 32;
  localparam int unsigned LostW = 32;
  localparam int unsigned LostSumW = 8;

  // Code of bit 0 of each source's code set
  localparam logic [CodeW-1:0] CODE_RX = 8'h01;
  localparam logic [CodeW-1:0] CODE_ASM = 8'h10;
  localparam logic [CodeW-1:0] CODE_REC = 8'h20;
  localparam logic [CodeW-1:0] CODE_DEC = 8'h30;
  localparam logic [CodeW-1:0] CODE_DEAD = 8'h38;

  // Bits of the assembler code set above the receive checks
  localparam int unsigned ASM_DOFL = $bits(rx_check_t);
  localparam int unsigned ASM_EVMM = ASM_DOFL + 1;
  localparam int unsigned ASM_DUP = ASM_DOFL + 2;
  localparam int unsigned ASM_LATE = ASM_DOFL + 3;
  localparam int unsigned ASM_WINDOW = ASM_DOFL + 4;
  localparam int unsigned ASM_DOFL_STATUS = ASM_DOFL + 5;

  // Register word index
  localparam logic [2:0] L_STATUS = 3'd0;
  localparam logic [2:0] L_LOST = 3'd1;
  localparam logic [2:0] L_TIME_NOW = 3'd2;
  localparam logic [2:0] L_L1ID = 3'd4;
  localparam logic [2:0] L_TIME = 3'd5;
  localparam logic [2:0] L_INFO = 3'd6;
  localparam logic [2:0] L_POP = 3'd7;

  // Bit of the decision code set whose detail carries the new node
  localparam logic [3:0] DEC_REASSIGNED = 4'd5;

  typedef struct packed {
    logic [L1ID_W-1:0]  l1id;
    logic [TimeW-1:0]   stamp;
    logic [CodeW-1:0]   code;
    logic [LINK_W-1:0]  link;
    logic [DetailW-1:0] detail;
  } entry_t;

  // One held report. Record reports carry a link and detail per code.
  typedef struct packed {
    logic [CodeBits-1:0] codes;
    logic [L1ID_W-1:0]   l1id;
    logic [TimeW-1:0]    stamp;
    logic [LINK_W-1:0]   link;
    logic [DetailW-1:0]  detail;
    logic [LINK_W-1:0]   link_alt;
    logic [DetailW-1:0]  detail_alt;
  } hold_t;

  function automatic logic [LINK_W-1:0] lowest_link(input logic [MAX_LINKS-1:0] links);
    lowest_link = '0;
    for (int k = MAX_LINKS - 1; k >= 0; k--) begin
      if (links[k]) begin
        lowest_link = LINK_W'(unsigned'(k));
      end
    end
  endfunction

  function automatic logic [CodeBits-1:0] lowest_bit(input logic [CodeBits-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [3:0] bit_index(input logic [CodeBits-1:0] one_hot);
    bit_index = '0;
    for (int b = 0; b < int'(CodeBits); b++) begin
      if (one_hot[b]) begin
        bit_index |= 4'(b);
      end
    end
  endfunction

  function automatic logic [3:0] count_bits(input logic [CodeBits-1:0] bits);
    count_bits = '0;
    for (int b = 0; b < int'(CodeBits); b++) begin
      count_bits += 4'(bits[b]);
    end
  endfunction

  // ==========================================================================
  // Time
  // ==========================================================================

  // A report is held one cycle after it was presented, so it takes the
  // time of the previous cycle.
  logic [TimeW-1:0] time_q;
  logic [TimeW-1:0] report_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q        <= '0;
      report_time_q <= '0;
    end else begin
      time_q        <= time_q + 1'b1;
      report_time_q <= time_q;
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================

  // Reports are registered, then turned into a code set per source
  hold_t [Sources-1:0] in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_q <= '0;
    end else begin
      in_q <= '0;

      for (int k = 0; k < int'(LINKS); k++) begin
        in_q[k].codes[0] <= rx_rpt_i[k].evt.garbage;
        in_q[k].codes[1] <= rx_rpt_i[k].evt.short_drop;
        in_q[k].codes[2] <= rx_rpt_i[k].evt.fifo_ovf;
        in_q[k].l1id     <= rx_rpt_i[k].l1id;
        in_q[k].link     <= LINK_W'(unsigned'(k));
      end

      if (asm_rpt_i.valid) begin
        in_q[SrcAsm].codes[$bits(rx_check_t)-1:0] <= asm_rpt_i.check;
        in_q[SrcAsm].codes[ASM_DOFL] <= asm_rpt_i.page_refused;
        in_q[SrcAsm].codes[ASM_EVMM] <= asm_rpt_i.evt.evmm;
        in_q[SrcAsm].codes[ASM_DUP] <= asm_rpt_i.evt.dup;
        in_q[SrcAsm].codes[ASM_LATE] <= asm_rpt_i.evt.late;
        in_q[SrcAsm].codes[ASM_WINDOW] <= asm_rpt_i.evt.window_drop;
        in_q[SrcAsm].codes[ASM_DOFL_STATUS] <= asm_rpt_i.evt.dofl && !asm_rpt_i.check.oversize &&
            !asm_rpt_i.check.fifo_ovf && !asm_rpt_i.page_refused;
      end
      in_q[SrcAsm].l1id <= asm_rpt_i.l1id;
      in_q[SrcAsm].link <= asm_rpt_i.link;

      if (rec_rpt_i.valid) begin
        in_q[SrcRec].codes[0] <= rec_rpt_i.tout;
        in_q[SrcRec].codes[1] <= (rec_rpt_i.bcmm != '0);
      end
      in_q[SrcRec].l1id       <= rec_rpt_i.l1id;
      in_q[SrcRec].link       <= lowest_link(rec_rpt_i.missing);
      in_q[SrcRec].detail     <= rec_rpt_i.missing;
      in_q[SrcRec].link_alt   <= lowest_link(rec_rpt_i.bcmm);
      in_q[SrcRec].detail_alt <= rec_rpt_i.bcmm;

      in_q[SrcDec].codes[0]   <= dec_rpt_i.evt.unknown;
      in_q[SrcDec].codes[1]   <= dec_rpt_i.evt.stale;
      in_q[SrcDec].codes[2]   <= dec_rpt_i.evt.duplicate;
      in_q[SrcDec].codes[3]   <= dec_rpt_i.evt.wrong_node;
      in_q[SrcDec].codes[4]   <= dec_rpt_i.evt.forced;
      in_q[SrcDec].codes[5]   <= dec_rpt_i.evt.reassigned;
      in_q[SrcDec].l1id       <= dec_rpt_i.l1id;
      in_q[SrcDec].detail     <= {dec_rpt_i.new_node, dec_rpt_i.node};

      in_q[SrcDead].codes[0]  <= dead_i.valid;
      in_q[SrcDead].detail    <= DetailW'(dead_i.node);
    end
  end

  // ==========================================================================
  // Holding stages and turn
  // ==========================================================================

  hold_t  [Sources-1:0] hold_q;
  entry_t [Sources-1:0] head;
  logic   [Sources-1:0] holding;
  logic   [Sources-1:0] final_code;
  logic   [Sources-1:0] upper;
  logic   [Sources-1:0] candidates;
  logic   [Sources-1:0] grant;
  logic   [   SrcW-1:0] grant_idx;
  logic                 grant_valid;
  logic   [   SrcW-1:0] turn_q;
  logic   [Sources-1:0] load;
  logic   [Sources-1:0] drop;

  // Entry each source would write next
  always_comb begin
    for (int s = 0; s < int'(Sources); s++) begin
      logic [CodeBits-1:0] first;
      logic [         3:0] index;
      first          = lowest_bit(hold_q[s].codes);
      index          = bit_index(first);
      holding[s]     = (hold_q[s].codes != '0);
      final_code[s]  = ((hold_q[s].codes & ~first) == '0);
      head[s].l1id   = hold_q[s].l1id;
      head[s].stamp  = hold_q[s].stamp;
      head[s].link   = hold_q[s].link;
      head[s].detail = hold_q[s].detail;
      if (s < int'(MAX_LINKS)) begin
        head[s].code = CODE_RX + CodeW'(index);
      end else if (s == int'(SrcAsm)) begin
        head[s].code = CODE_ASM + CodeW'(index);
      end else if (s == int'(SrcRec)) begin
        head[s].code = CODE_REC + CodeW'(index);
        if (index != '0) begin
          head[s].link   = hold_q[s].link_alt;
          head[s].detail = hold_q[s].detail_alt;
        end
      end else if (s == int'(SrcDec)) begin
        head[s].code = CODE_DEC + CodeW'(index);
        if (index != DEC_REASSIGNED) begin
          head[s].detail[DetailW-1:NODE_W] = '0;
        end
      end else begin
        head[s].code = CODE_DEAD;
      end
    end
  end

  // The turn stays on a source until the last entry of its report is written,
  // so one report's entries are contiguous in the log.
  always_comb begin
    for (int s = 0; s < int'(Sources); s++) begin
      upper[s] = (s >= int'(turn_q));
    end
  end

  assign candidates  = ((holding & upper) != '0) ? (holding & upper) : holding;
  assign grant_valid = (holding != '0);

  always_comb begin
    grant     = '0;
    grant_idx = '0;
    for (int s = int'(Sources) - 1; s >= 0; s--) begin
      if (candidates[s]) begin
        grant     = '0;
        grant[s]  = 1'b1;
        grant_idx = SrcW'(unsigned'(s));
      end
    end
  end

  always_comb begin
    for (int s = 0; s < int'(Sources); s++) begin
      load[s] = (in_q[s].codes != '0) && (!holding[s] || (grant[s] && final_code[s]));
      drop[s] = (in_q[s].codes != '0) && !load[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      turn_q <= '0;
    end else begin
      for (int s = 0; s < int'(Sources); s++) begin
        if (load[s]) begin
          hold_q[s]       <= in_q[s];
          hold_q[s].stamp <= report_time_q;
        end else if (grant[s]) begin
          hold_q[s].codes <= hold_q[s].codes & ~lowest_bit(hold_q[s].codes);
        end
      end
      if (grant_valid) begin
        if ((grant & final_code) == '0) begin
          turn_q <= grant_idx;
        end else if (32'(grant_idx) == Sources - 1) begin
          turn_q <= '0;
        end else begin
          turn_q <= grant_idx + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Log FIFO
  // ==========================================================================

  entry_t              granted;
  entry_t              entry_q;
  logic                entry_valid_q;
  logic                push_ready;
  logic                head_valid;
  entry_t              head_entry;
  logic   [CountW-1:0] count;

  always_comb begin
    granted = '0;
    for (int s = 0; s < int'(Sources); s++) begin
      granted |= head[s] & {$bits(entry_t) {grant[s]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
      entry_q       <= '0;
    end else begin
      entry_valid_q <= grant_valid;
      if (grant_valid) begin
        entry_q <= granted;
      end
    end
  end

  lrb_fifo #(
      .DEPTH (DEPTH),
      .data_t(entry_t)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(entry_valid_q),
      .push_ready_o(push_ready),
      .push_data_i (entry_q),
      .pop_valid_o (head_valid),
      .pop_ready_i (write_i && (sel_i == L_POP)),
      .pop_data_o  (head_entry),
      .count_o     (count)
  );

  // ==========================================================================
  // Lost entries
  // ==========================================================================

  // Losses are summed over two stages so the 32-bit add sees a registered
  // operand.
  logic [ Sources-1:0][CodeBits-1:0] drop_codes_q;
  logic                              full_drop_q;
  logic [LostSumW-1:0]               lost_sum_q;
  logic [   LostW-1:0]               lost_q;
  logic [LostSumW-1:0]               lost_sum;

  // At most 72 entries are lost in one cycle, so eight bits hold the sum
  always_comb begin
    lost_sum = LostSumW'(full_drop_q);
    for (int s = 0; s < int'(Sources); s++) begin
      lost_sum += LostSumW'(count_bits(drop_codes_q[s]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_codes_q <= '0;
      full_drop_q  <= 1'b0;
      lost_sum_q   <= '0;
      lost_q       <= '0;
    end else begin
      for (int s = 0; s < int'(Sources); s++) begin
        drop_codes_q[s] <= drop[s] ? in_q[s].codes : '0;
      end
      full_drop_q <= entry_valid_q && !push_ready;
      lost_sum_q  <= lost_sum;
      lost_q      <= lost_q + LostW'(lost_sum_q);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic [APB_DATA_W-1:0] head_info;

  assign head_info = {head_entry.detail, 4'b0, head_entry.link, head_entry.code};

  always_comb begin
    case (sel_i)
      L_STATUS:   rdata_o = APB_DATA_W'(count);
      L_LOST:     rdata_o = lost_q;
      L_TIME_NOW: rdata_o = time_q;
      L_L1ID:     rdata_o = head_valid ? head_entry.l1id : '0;
      L_TIME:     rdata_o = head_valid ? head_entry.stamp : '0;
      L_INFO:     rdata_o = head_valid ? head_info : '0;
      default:    rdata_o = '0;
    endcase
  end

  /* verilator lint_off UNUSED */
  // The record's node is for the per-node counters
  logic unused_node;
  assign unused_node = ^rec_rpt_i.node;
  /* verilator lint_on UNUSED */

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grant_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~holding) == '0)
  else $error("lrb_errlog: grant to a source holding nothing");

  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant))
  else $error("lrb_errlog: more than one source granted");

  a_turn_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (grant_valid && ((grant & final_code) == '0)) |=> (grant == $past(
      grant
  )))
  else $error("lrb_errlog: report interrupted by another source");

  if (LINKS < MAX_LINKS) begin : g_absent_links
    a_absent_links_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni) holding[MAX_LINKS-1:LINKS] == '0)
    else $error("lrb_errlog: report from a link beyond the link count");
  end

  a_head_valid_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_valid |-> (count != '0))
  else $error("lrb_errlog: head shown with an empty log");

  a_code_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid_q |-> (entry_q.code != '0))
  else $error("lrb_errlog: entry with code zero");
`endif

endmodule

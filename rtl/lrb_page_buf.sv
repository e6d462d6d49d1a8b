// ============================================================================
// lrb_page_buf.sv
// Shared page store with writer, reader and free list
// ============================================================================

module lrb_page_buf
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type entry_t = lrb_pkg::rx_entry_t,
    parameter type commit_t = lrb_pkg::frag_commit_t,
    parameter type chain_t = lrb_pkg::chain_t,
    parameter type cmd_t = lrb_pkg::rd_cmd_t,
    parameter type beat_t = lrb_pkg::rd_beat_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Chip count and index, one chip where none is given
    input chip_t chip_i = CHIP_SINGLE,

    // Link FIFOs
    input  logic   [CFG.links-1:0] entry_valid_i,
    output logic   [CFG.links-1:0] entry_ready_o,
    input  entry_t [CFG.links-1:0] entry_i,

    // Fragment commits to the assembler
    output logic                    commit_valid_o,
    input  logic                    commit_ready_i,
    output commit_t                 commit_o,
    input  logic    [CFG.links-1:0] commit_block_i,
    output logic    [CFG.links-1:0] commit_wait_o,
    // Links whose held fragment the assembler offered, low where none is present
    input  logic    [CFG.links-1:0] hold_due_i = '0,

    // Chains dropped by the assembler
    input  logic   free_valid_i,
    output logic   free_ready_o,
    input  chain_t free_i,

    // Chain reads for the record builder
    input  logic  rd_cmd_valid_i,
    output logic  rd_cmd_ready_o,
    input  cmd_t  rd_cmd_i,
    output logic  rd_valid_o,
    input  logic  rd_ready_i,
    output beat_t rd_beat_o,

    // Page reserve
    input reserve_t              reserve_i,
    input logic                  oldest_valid_i,
    input logic     [L1ID_W-1:0] oldest_l1id_i,

    output logic [PAGE_W:0] free_pages_o
);

  localparam int unsigned Pages = CFG.pages;
  localparam int unsigned IndexW = (Pages > 1) ? $clog2(Pages) : 1;
  localparam int unsigned Banks = BEATS_PER_PAGE;

  // Ports accept nothing until the cycle after reset ends.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Page data banks and next pointers
  // ==========================================================================

  logic [ Banks-1:0]             bank_we;
  logic [ Banks-1:0][IndexW-1:0] bank_waddr;
  logic [ Banks-1:0][BEAT_W-1:0] bank_wdata;
  logic [ Banks-1:0]             bank_re;
  logic [IndexW-1:0]             bank_raddr;
  logic [ Banks-1:0][BEAT_W-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    lrb_ram_1r1w #(
        .DEPTH(Pages),
        .WIDTH(BEAT_W)
    ) u_bank_ram (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(bank_waddr[b]),
        .wdata_i(bank_wdata[b]),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr),
        .rdata_o(bank_rdata[b])
    );
  end

  logic              next_we;
  logic [IndexW-1:0] next_waddr;
  logic [IndexW-1:0] next_wdata;
  logic              read_next_re;
  logic [IndexW-1:0] read_next_raddr;
  logic              walk_next_re;
  logic [IndexW-1:0] walk_next_raddr;
  logic [IndexW-1:0] next_rdata;

  // The reader has the read port first, and the chain walk waits.
  lrb_ram_1r1w #(
      .DEPTH(Pages),
      .WIDTH(IndexW)
  ) u_next_ram (
      .clk_i  (clk_i),
      .we_i   (next_we),
      .waddr_i(next_waddr),
      .wdata_i(next_wdata),
      .re_i   (read_next_re || walk_next_re),
      .raddr_i(read_next_re ? read_next_raddr : walk_next_raddr),
      .rdata_o(next_rdata)
  );

  // ==========================================================================
  // Reserve span
  // ==========================================================================

  // The reserve counts this chip's events, so it spans RESERVE_EVENTS x N
  // L1IDs. The product is registered, which keeps the multiply off the
  // window test.
  localparam int unsigned ReserveW = SLOT_W + 1 + CHIP_INDEX_W;

  logic [ReserveW-1:0] reserve_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_span_q <= '0;
    end else begin
      reserve_span_q <= ReserveW'(reserve_i.events * chip_i.count);
    end
  end

  // ==========================================================================
  // Writer
  // ==========================================================================

  logic              alloc_avail;
  logic [IndexW-1:0] alloc_page;
  logic              alloc_take;
  logic              none_free;
  logic              at_reserve;

  lrb_page_write #(
      .CFG     (CFG),
      .entry_t (entry_t),
      .commit_t(commit_t)
  ) u_write (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (active_q),
      .chip_i        (chip_i),
      .entry_valid_i (entry_valid_i),
      .entry_ready_o (entry_ready_o),
      .entry_i       (entry_i),
      .commit_valid_o(commit_valid_o),
      .commit_ready_i(commit_ready_i),
      .commit_o      (commit_o),
      .commit_block_i(commit_block_i),
      .commit_wait_o (commit_wait_o),
      .hold_due_i    (hold_due_i),
      .alloc_avail_i (alloc_avail),
      .alloc_page_i  (alloc_page),
      .alloc_take_o  (alloc_take),
      .none_free_i   (none_free),
      .at_reserve_i  (at_reserve),
      .reserve_span_i(reserve_span_q),
      .oldest_valid_i(oldest_valid_i),
      .oldest_l1id_i (oldest_l1id_i),
      .bank_we_o     (bank_we),
      .bank_waddr_o  (bank_waddr),
      .bank_wdata_o  (bank_wdata),
      .next_we_o     (next_we),
      .next_waddr_o  (next_waddr),
      .next_wdata_o  (next_wdata)
  );

  // ==========================================================================
  // Reader
  // ==========================================================================

  logic              read_free;
  logic [IndexW-1:0] read_free_page;

  lrb_page_read #(
      .CFG   (CFG),
      .cmd_t (cmd_t),
      .beat_t(beat_t)
  ) u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .active_i    (active_q),
      .cmd_valid_i (rd_cmd_valid_i),
      .cmd_ready_o (rd_cmd_ready_o),
      .cmd_i       (rd_cmd_i),
      .beat_valid_o(rd_valid_o),
      .beat_ready_i(rd_ready_i),
      .beat_o      (rd_beat_o),
      .bank_re_o   (bank_re),
      .bank_raddr_o(bank_raddr),
      .bank_rdata_i(bank_rdata),
      .next_re_o   (read_next_re),
      .next_raddr_o(read_next_raddr),
      .next_rdata_i(next_rdata),
      .free_o      (read_free),
      .free_page_o (read_free_page)
  );

  // ==========================================================================
  // Free list
  // ==========================================================================

  logic              freed;
  logic [IndexW-1:0] freed_page;

  lrb_page_free #(
      .CFG    (CFG),
      .chain_t(chain_t)
  ) u_free (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .alloc_avail_o   (alloc_avail),
      .alloc_page_o    (alloc_page),
      .alloc_take_i    (alloc_take),
      .read_free_i     (read_free),
      .read_free_page_i(read_free_page),
      .free_valid_i    (free_valid_i),
      .free_ready_o    (free_ready_o),
      .free_i          (free_i),
      .next_busy_i     (read_next_re),
      .walk_next_re_o  (walk_next_re),
      .walk_next_addr_o(walk_next_raddr),
      .next_rdata_i    (next_rdata),
      .free_pages_o    (free_pages_o),
      .reserve_pages_i (reserve_i.pages),
      .none_free_o     (none_free),
      .at_reserve_o    (at_reserve),
      .freed_o         (freed),
      .freed_page_o    (freed_page)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Every page is either free or held by exactly one owner. A page is taken
  // only while free and returned only while held.
  logic        [Pages-1:0] held_q;
  int unsigned             held_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      held_count_q <= 0;
    end else begin
      if (alloc_take) begin
        held_q[alloc_page] <= 1'b1;
      end
      if (freed) begin
        held_q[freed_page] <= 1'b0;
      end
      held_count_q <= held_count_q + 32'(alloc_take) - 32'(freed);
    end
  end

  a_take_free_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_take |-> !held_q[alloc_page] && !(freed && freed_page == alloc_page))
  else $error("lrb_page_buf: page %0d handed out while held", alloc_page);

  a_return_held_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freed |-> held_q[freed_page])
  else $error("lrb_page_buf: page %0d returned while free", freed_page);

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_pages_o) + held_count_q == Pages)
  else
    $error("lrb_page_buf: %0d free and %0d held pages of %0d", free_pages_o, held_count_q, Pages);

  a_read_held_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_re != '0) |-> held_q[bank_raddr])
  else $error("lrb_page_buf: read of free page %0d", bank_raddr);

  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    a_write_held_page :
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_we[b] |-> held_q[bank_waddr[b]])
    else $error("lrb_page_buf: bank %0d write to free page %0d", b, bank_waddr[b]);
  end

  a_one_port_each :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_next_re && walk_next_re))
  else $error("lrb_page_buf: two next-pointer reads in one cycle");
`endif

endmodule

// ============================================================================
// lrb_page_free.sv
// Page free list, fresh pages and chain return
// ============================================================================

module lrb_page_free
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type chain_t = lrb_pkg::chain_t,
    localparam int unsigned IndexW = (CFG.pages > 1) ? $clog2(CFG.pages) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Next page to hand out
    output logic              alloc_avail_o,
    output logic [IndexW-1:0] alloc_page_o,
    input  logic              alloc_take_i,

    // Pages returned by the reader, always taken
    input logic              read_free_i,
    input logic [IndexW-1:0] read_free_page_i,

    // Chains returned whole
    input  logic   free_valid_i,
    output logic   free_ready_o,
    input  chain_t free_i,

    // Next-pointer reads for the chain walk, when the reader leaves the port
    input  logic              next_busy_i,
    output logic              walk_next_re_o,
    output logic [IndexW-1:0] walk_next_addr_o,
    input  logic [IndexW-1:0] next_rdata_i,

    output logic [PAGE_W:0] free_pages_o,

    // Free pages at zero and at or below the reserve, registered
    input  logic [PAGE_W:0] reserve_pages_i,
    output logic            none_free_o,
    output logic            at_reserve_o,

    // Page freed this cycle, for the assertions of the page store
    output logic              freed_o,
    output logic [IndexW-1:0] freed_page_o
);

  localparam int unsigned Pages = CFG.pages;
  localparam int unsigned CountW = $clog2(Pages + 1);

  // The free-list ring wraps by overflow, so the page count is a power of two.
  if (Pages != (1 << IndexW)) begin : g_pages_check
    $error("lrb_page_free: %0d pages is not a power of two", Pages);
  end

  // ==========================================================================
  // Free-list ring
  // ==========================================================================

  logic [IndexW-1:0] ring_wr_q;
  logic [IndexW-1:0] ring_rd_q;
  logic [CountW-1:0] ring_count_q;
  logic              ring_we;
  logic [IndexW-1:0] ring_wdata;
  logic              ring_re;
  logic [IndexW-1:0] ring_rdata;

  lrb_ram_1r1w #(
      .DEPTH(Pages),
      .WIDTH(IndexW)
  ) u_free_ram (
      .clk_i  (clk_i),
      .we_i   (ring_we),
      .waddr_i(ring_wr_q),
      .wdata_i(ring_wdata),
      .re_i   (ring_re),
      .raddr_i(ring_rd_q),
      .rdata_o(ring_rdata)
  );

  // ==========================================================================
  // Chain walk
  // ==========================================================================

  logic                    walk_busy_q;
  logic [      IndexW-1:0] walk_page_q;
  logic [FRAG_PAGES_W-1:0] walk_left_q;
  logic                    walk_from_ram_q;
  logic [      IndexW-1:0] walk_page;
  logic                    walk_more;
  logic                    walk_step;

  // A page read back from the next-pointer RAM is used in the cycle it
  // arrives, or kept if the walk has to wait.
  assign walk_page = walk_from_ram_q ? next_rdata_i : walk_page_q;
  assign walk_more = (walk_left_q > FRAG_PAGES_W'(1));
  assign walk_step = walk_busy_q && !read_free_i && !(walk_more && next_busy_i);

  assign free_ready_o = active_i && !walk_busy_q;
  assign walk_next_re_o = walk_step && walk_more;
  assign walk_next_addr_o = walk_page;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q     <= 1'b0;
      walk_left_q     <= '0;
      walk_from_ram_q <= 1'b0;
    end else begin
      if (free_valid_i && free_ready_o) begin
        walk_busy_q     <= (free_i.pages != '0);
        walk_left_q     <= free_i.pages;
        walk_from_ram_q <= 1'b0;
      end else if (walk_step) begin
        walk_busy_q     <= walk_more;
        walk_left_q     <= walk_left_q - 1'b1;
        walk_from_ram_q <= walk_more;
      end else begin
        walk_from_ram_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (free_valid_i && free_ready_o) begin
      walk_page_q <= free_i.head[IndexW-1:0];
    end else if (!walk_step) begin
      walk_page_q <= walk_page;
    end
  end

  // ==========================================================================
  // Page returns
  // ==========================================================================

  // The reader has the write port first, and the walk waits a cycle.
  assign ring_we = read_free_i || walk_step;
  assign ring_wdata = read_free_i ? read_free_page_i : walk_page;
  assign freed_o = ring_we;
  assign freed_page_o = ring_wdata;

  // ==========================================================================
  // Fresh pages and prefetch
  // ==========================================================================

  // Pages below the fresh counter have been handed out at least once. Until
  // it reaches the page count, fresh pages go out ahead of recycled ones, so
  // nothing depends on the free-list RAM after reset.
  logic [CountW-1:0] fresh_q;
  logic [IndexW-1:0] ready_q          [2];
  logic [       1:0] ready_count_q;
  logic              ring_read_q;
  logic [       1:0] ready_after_take;
  logic              fresh_left;
  logic              refill;
  logic              take_fresh;
  logic              load;
  logic [IndexW-1:0] load_page;
  logic [CountW-1:0] free_count_q;

  assign ready_after_take = ready_count_q - 2'(alloc_take_i);
  assign fresh_left = (fresh_q != CountW'(Pages));
  assign refill = (ready_after_take + 2'(ring_read_q)) < 2'd2;
  assign take_fresh = refill && fresh_left;
  assign ring_re = refill && !fresh_left && (ring_count_q != '0);
  assign load = take_fresh || ring_read_q;
  assign load_page = ring_read_q ? ring_rdata : IndexW'(fresh_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q       <= '0;
      ready_count_q <= '0;
      ring_read_q   <= 1'b0;
      ring_wr_q     <= '0;
      ring_rd_q     <= '0;
      ring_count_q  <= '0;
      free_count_q  <= CountW'(Pages);
    end else begin
      if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      ready_count_q <= ready_after_take + 2'(load);
      ring_read_q   <= ring_re;
      if (ring_we) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      if (ring_re) begin
        ring_rd_q <= ring_rd_q + 1'b1;
      end
      if (ring_we != ring_re) begin
        ring_count_q <= ring_we ? ring_count_q + 1'b1 : ring_count_q - 1'b1;
      end
      if (ring_we != alloc_take_i) begin
        free_count_q <= ring_we ? free_count_q + 1'b1 : free_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take_i) begin
      ready_q[0] <= ready_q[1];
    end
    if (load) begin
      ready_q[ready_after_take[0]] <= load_page;
    end
  end

  // ==========================================================================
  // Count flags
  // ==========================================================================

  // The flags are registered from the count of the next cycle, so the writer
  // reads them without a compare. Each compare is made on the registered
  // count for the three possible steps, and the step only selects. A write
  // of the reserve register is seen one cycle late.
  logic [CountW-1:0] count_less;
  logic [  PAGE_W:0] count_wide;
  logic [  PAGE_W:0] less_wide;
  logic              count_up;
  logic              count_down;
  logic              none_next;
  logic              reserve_next;

  assign count_less = free_count_q - 1'b1;
  assign count_up   = ring_we && !alloc_take_i;
  assign count_down = alloc_take_i && !ring_we;

  always_comb begin
    count_wide = '0;
    less_wide = '0;
    count_wide[CountW-1:0] = free_count_q;
    less_wide[CountW-1:0] = count_less;
  end

  always_comb begin
    if (count_up) begin
      none_next    = 1'b0;
      reserve_next = count_wide < reserve_pages_i;
    end else if (count_down) begin
      none_next    = (free_count_q == CountW'(1));
      reserve_next = less_wide <= reserve_pages_i;
    end else begin
      none_next    = (free_count_q == '0);
      reserve_next = count_wide <= reserve_pages_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      none_free_o  <= 1'b0;
      at_reserve_o <= 1'b0;
    end else begin
      none_free_o  <= none_next;
      at_reserve_o <= reserve_next;
    end
  end

  assign alloc_avail_o = (ready_count_q != '0);
  assign alloc_page_o  = ready_q[0];
  always_comb begin
    free_pages_o = '0;
    free_pages_o[CountW-1:0] = free_count_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_take_i |-> alloc_avail_o)
  else $error("lrb_page_free: page taken with none ready");

  a_free_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_count_q) == Pages - 32'(fresh_q) + 32'(ring_count_q) + 32'(ring_read_q) +
      32'(ready_count_q))
  else
    $error(
        "lrb_page_free: free count %0d disagrees with fresh, ring and ready pages", free_count_q
    );

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_count_q) <= Pages && 32'(ring_count_q) <= Pages && ready_count_q <= 2'd2)
  else $error("lrb_page_free: count past its bound");

  a_none_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) none_free_o == (free_count_q == '0))
  else $error("lrb_page_free: none-free flag disagrees with the count %0d", free_count_q);

  a_at_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $stable(
      reserve_pages_i
  ) |-> at_reserve_o == (free_pages_o <= reserve_pages_i))
  else $error("lrb_page_free: reserve flag disagrees with the count %0d", free_count_q);

  a_ring_fresh_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_read_q |-> !fresh_left)
  else $error("lrb_page_free: recycled page read while fresh pages remain");

  a_walk_head_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i && free_ready_o && (free_i.pages != '0) |-> 32'(free_i.head) < Pages)
  else $error("lrb_page_free: chain head %0d past the page count", free_i.head);

  a_free_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_valid_i && !free_ready_o |=> free_valid_i && $stable(
      free_i
  ))
  else $error("lrb_page_free: chain free withdrawn or changed before ready");
`endif

endmodule

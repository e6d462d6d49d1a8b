// ============================================================================
// lrb_assemble_queue.sv
// Descriptor arrays, close queue and free queue
// ============================================================================

module lrb_assemble_queue
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL,
    parameter type chain_t = lrb_pkg::chain_t,
    parameter type close_t = lrb_pkg::close_t,
    parameter type desc_t = lrb_pkg::desc_t,
    parameter int unsigned FREE_DEPTH = 8,
    localparam int unsigned SlotBits = $clog2(CFG.slots),
    localparam int unsigned LinkBits = (CFG.links > 1) ? $clog2(CFG.links) : 1,
    localparam int unsigned FreeCountBits = $clog2(FREE_DEPTH + 1),
    localparam int unsigned CloseCountBits = $clog2(CFG.slots + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Results of the decision stage
    input logic                  placed_i,
    input logic   [LinkBits-1:0] link_i,
    input logic   [SlotBits-1:0] slot_i,
    input desc_t                 desc_i,
    input logic                  close_push_i,
    input close_t                close_i,
    input logic                  free_push_i,

    // Descriptors of a closed slot
    input  logic                  desc_rd_i,
    input  logic  [   SLOT_W-1:0] desc_slot_i,
    output desc_t [CFG.links-1:0] desc_o,

    output logic                        close_valid_o,
    input  logic                        close_ready_i,
    output close_t                      close_o,
    output logic   [CloseCountBits-1:0] close_count_o,

    output logic                       free_valid_o,
    input  logic                       free_ready_i,
    output chain_t                     free_o,
    output logic   [FreeCountBits-1:0] free_count_o
);

  localparam int unsigned Links = CFG.links;
  localparam int unsigned Slots = CFG.slots;

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [LinkBits-1:0] link_t;

  // ==========================================================================
  // Descriptors
  // ==========================================================================

  for (genvar k = 0; k < int'(Links); k++) begin : g_desc
    lrb_ram_1r1w #(
        .DEPTH(Slots),
        .WIDTH($bits(desc_t))
    ) u_desc (
        .clk_i  (clk_i),
        .we_i   (placed_i && (link_i == link_t'(k))),
        .waddr_i(slot_i),
        .wdata_i(desc_i),
        .re_i   (desc_rd_i),
        .raddr_i(slot_t'(desc_slot_i)),
        .rdata_o(desc_o[k])
    );
  end

  // ==========================================================================
  // Close and free queues
  // ==========================================================================

  logic close_push_ready;
  logic free_push_ready;

  // A slot is queued at most once until released, so the close queue never
  // fills.
  lrb_fifo #(
      .DEPTH (Slots),
      .data_t(close_t)
  ) u_close (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(close_push_i),
      .push_ready_o(close_push_ready),
      .push_data_i (close_i),
      .pop_valid_o (close_valid_o),
      .pop_ready_i (close_ready_i),
      .pop_data_o  (close_o),
      .count_o     (close_count_o)
  );

  chain_t free_chain;

  assign free_chain.head  = desc_i.head;
  assign free_chain.pages = desc_i.pages;

  lrb_fifo #(
      .DEPTH (FREE_DEPTH),
      .data_t(chain_t)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_push_i),
      .push_ready_o(free_push_ready),
      .push_data_i (free_chain),
      .pop_valid_o (free_valid_o),
      .pop_ready_i (free_ready_i),
      .pop_data_o  (free_o),
      .count_o     (free_count_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_close_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_push_i |-> close_push_ready)
  else $error("lrb_assemble_queue: close queue full");

  a_free_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_push_i |-> free_push_ready)
  else $error("lrb_assemble_queue: free queue full");

  a_close_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (close_valid_o && !close_ready_i && $past(
      rst_ni
  )) |=> (close_valid_o && $stable(
      close_o
  )))
  else $error("lrb_assemble_queue: close entry changed before it was taken");

  a_free_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (free_valid_o && !free_ready_i && $past(
      rst_ni
  )) |=> (free_valid_o && $stable(
      free_o
  )))
  else $error("lrb_assemble_queue: free entry changed before it was taken");

  a_desc_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_rd_i |-> (32'(desc_slot_i) < Slots))
  else $error("lrb_assemble_queue: descriptor read of slot %0d past %0d slots", desc_slot_i, Slots);
`endif

endmodule

// ============================================================================
// lrb_throttle.sv
// Water marks driving link XOFF and BUSY
// ============================================================================

module lrb_throttle
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FULL
) (
    input logic clk_i,
    input logic rst_ni,

    input marks_t                 marks_i,
    input logic   [CFG.links-1:0] skid_xoff_i,
    input logic                   quiesce_i,

    input logic [  SLOT_W:0] slots_used_i,
    input logic [  PAGE_W:0] free_pages_i,
    input logic [HANDLE_W:0] dec_used_i,
    input logic              credit_avail_i,

    output logic [CFG.links-1:0] link_xoff_o,
    output logic                 busy_o
);

  localparam int unsigned LINKS = CFG.links;

  logic             slot_high;
  logic             slot_low;
  logic             page_high;
  logic             page_low;
  logic             dec_high;
  logic             dec_low;

  logic             xoff_q;
  logic             xoff_d;
  logic             busy_q;
  logic             busy_d;
  logic [LINKS-1:0] link_xoff_q;

  // --------------------------------------------------------------------------
  // Mark crossings
  // --------------------------------------------------------------------------

  // "high" means the resource has crossed its rising mark, "low" that it is
  // back past its falling mark. Free pages count down, so their sense flips.
  assign slot_high = (slots_used_i >= marks_i.slot_hi);
  assign slot_low  = (slots_used_i < marks_i.slot_lo);
  assign page_high = (free_pages_i < marks_i.page_on);
  assign page_low  = (free_pages_i >= marks_i.page_off);
  assign dec_high  = (dec_used_i >= marks_i.dec_hi);
  assign dec_low   = (dec_used_i < marks_i.dec_lo);

  // --------------------------------------------------------------------------
  // Hysteresis
  // --------------------------------------------------------------------------

  always_comb begin
    xoff_d = xoff_q;
    if (slot_high || page_high) begin
      xoff_d = 1'b1;
    end else if (slot_low && page_low) begin
      xoff_d = 1'b0;
    end
  end

  always_comb begin
    busy_d = busy_q;
    if (slot_high || page_high || dec_high || !credit_avail_i) begin
      busy_d = 1'b1;
    end else if (slot_low && page_low && dec_low) begin
      busy_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q      <= 1'b0;
      busy_q      <= 1'b0;
      link_xoff_q <= '0;
    end else begin
      xoff_q      <= xoff_d;
      busy_q      <= busy_d;
      link_xoff_q <= skid_xoff_i | {LINKS{xoff_d | quiesce_i}};
    end
  end

  assign link_xoff_o = link_xoff_q;
  assign busy_o      = busy_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_quiesce_xoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) quiesce_i |=> (&link_xoff_o))
  else $error("lrb_throttle: quiesce without XOFF on every link");

  a_skid_xoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (skid_xoff_i != '0) |=> ((link_xoff_o & $past(
      skid_xoff_i
  )) == $past(
      skid_xoff_i
  )))
  else $error("lrb_throttle: skid margin XOFF lost");

  // The cycle in which reset is released still resets the flops, so the
  // attempt that starts there is skipped.
  a_busy_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && (slot_high || page_high || dec_high || !credit_avail_i) |=> busy_o)
  else $error("lrb_throttle: BUSY missed a high mark");

  a_busy_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && busy_o && !(slot_low && page_low && dec_low && credit_avail_i) |=> busy_o)
  else $error("lrb_throttle: BUSY fell before every resource was low");
`endif

endmodule

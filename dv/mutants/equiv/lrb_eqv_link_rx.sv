// =============================================================================
// lrb_eqv_link_rx.sv
// Stage allocation at a fragment end
// =============================================================================

// The fault changes only the branch that clears the stage allocation at a
// fragment end. Both versions load the same value unless that branch is taken
// with no held entry and the ownership still pending, where the receiver
// clears the flag and the mutant keeps it. The proof shows that the flag is
// already clear in every such state, so both versions step through the same
// states and drive the same outputs.
module lrb_eqv_link_rx
  import lrb_pkg::*;
#(
    parameter cfg_t CFG = CFG_FORMAL
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input chip_t                chip_i,
    input logic    [WORD_W-1:0] link_data_i,
    input logic                 link_ctrl_i,
    input logic                 link_valid_i,
    input rx_cfg_t              cfg_i,
    input logic    [WORD_W-1:0] src_id_i,
    input logic                 link_en_i,
    input logic                 entry_ready_i
);

  logic      skid_xoff;
  logic      entry_valid;
  rx_entry_t entry;
  rx_evt_t   evt;
  rx_rpt_t   rpt;

  lrb_link_rx #(
      .CFG(CFG)
  ) u_rx (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .chip_i       (chip_i),
      .link_data_i  (link_data_i),
      .link_ctrl_i  (link_ctrl_i),
      .link_valid_i (link_valid_i),
      .cfg_i        (cfg_i),
      .src_id_i     (src_id_i),
      .link_en_i    (link_en_i),
      .skid_xoff_o  (skid_xoff),
      .entry_valid_o(entry_valid),
      .entry_ready_i(entry_ready_i),
      .entry_o      (entry),
      .evt_o        (evt),
      .rpt_o        (rpt)
  );

  logic start_q = 1'b1;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  // Fragment end outside the hold branch
  logic end_clear;

  assign end_clear = u_rx.finish &&
      !(!u_rx.frag_short && (u_rx.kept_q == WCNT_W'(FRAG_MIN_STORED) || u_rx.stage_end_held));

  always_comb begin
    if (rst_ni && end_clear && !u_rx.stage_hold_q && !u_rx.own_ready) begin
      assert (!u_rx.stage_alloc_q);
    end
  end

  // Reach of the changed branch
  always_comb begin
    if (rst_ni) begin
      cover (end_clear && !u_rx.stage_hold_q && !u_rx.own_ready);
      cover (end_clear && u_rx.stage_alloc_q);
    end
  end

endmodule

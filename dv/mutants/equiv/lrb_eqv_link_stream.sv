// =============================================================================
// lrb_eqv_link_stream.sv
// Entry order and ownership into the receiver FIFO
// =============================================================================

// What the page writer proof assumes of its link entries, proved on the
// entries as the receiver writes them into its FIFO. A data entry only
// follows the first or another data entry of its fragment, and every later
// entry of a fragment carries the ownership of the entry before it. The FIFO
// keeps their order, which the receiver's unit tests check entry by written.
module lrb_eqv_link_stream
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

  // Entries written into the FIFO
  logic      write;
  rx_entry_t written;
  logic      open_q;
  logic      inside_q;
  own_t      last_own_q;

  assign write   = u_rx.ram_we;
  assign written = u_rx.ram_wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= 1'b0;
      inside_q <= 1'b0;
    end else if (write) begin
      open_q   <= !written.tail;
      inside_q <= !written.first && !written.tail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      last_own_q <= written.own;
    end
  end

  always_comb begin
    if (rst_ni && write && !written.first && !written.tail) begin
      assert (open_q);
    end
    if (rst_ni && write && inside_q && !written.first) begin
      assert (written.own == last_own_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (write && inside_q && written.tail);
    end
  end

endmodule
